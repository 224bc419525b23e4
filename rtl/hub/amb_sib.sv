// Segment insertion bit of the TAP access network.
module amb_sib (
    input  logic tck,
    input  logic trst_n,
    input  logic tap_reset,
    input  logic dr_capture,
    input  logic dr_shift,
    input  logic dr_update,
    input  logic parent_open,  // every SIB above this one open
    input  logic scan_in,      // bit from the TDI side
    input  logic segment_out,  // TDO end of the hosted segment
    output logic scan_out,
    output logic open,
    output logic on_path
);

  logic capture;
  logic update;

  assign capture = dr_capture && parent_open;
  assign update  = dr_update && on_path;

  // ON-PATH FLAG
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      on_path <= 1'b0;
    end else if (tap_reset) begin
      on_path <= 1'b0;
    end else if (dr_capture) begin
      on_path <= parent_open;
    end
  end

  // SHIFT STAGE
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      scan_out <= 1'b0;
    end else if (tap_reset) begin
      scan_out <= 1'b0;
    end else if (capture) begin
      scan_out <= open;
    end else if (dr_shift && on_path) begin
      scan_out <= open ? segment_out : scan_in;
    end
  end

  // UPDATE STAGE
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      open <= 1'b0;
    end else if (tap_reset) begin
      open <= 1'b0;
    end else if (update) begin
      open <= scan_out;
    end
  end

  // ASSERTIONS
  // A trst_n pulse between two TCK edges is invisible to disable iff, so these flops record it.
  logic reset_seen_rise;
  logic reset_seen_fall;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      reset_seen_rise <= 1'b1;
    end else begin
      reset_seen_rise <= 1'b0;
    end
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      reset_seen_fall <= 1'b1;
    end else begin
      reset_seen_fall <= 1'b0;
    end
  end

  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_opens_only_at_update :
  assert property (@(negedge tck) disable iff (!trst_n) $rose(open) |-> $past(update));

  a_closes_at_update_or_reset :
  assert property (@(negedge tck) disable iff (!trst_n) $fell(
      open
  ) |-> $past(
      update
  ) || $past(
      tap_reset
  ) || reset_seen_fall);

  a_closed_after_reset :
  assert property (@(negedge tck) disable iff (!trst_n) $past(tap_reset) |-> !open);

  a_shift_stage_on_path :
  assert property (@(posedge tck) disable iff (!trst_n) !$stable(
      scan_out
  ) |-> $past(
      capture
  ) || $past(
      dr_shift && on_path
  ) || $past(
      tap_reset
  ) || reset_seen_rise);

  a_flag_only_at_capture :
  assert property (@(posedge tck) disable iff (!trst_n) $rose(
      on_path
  ) |-> $past(
      dr_capture && parent_open
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
