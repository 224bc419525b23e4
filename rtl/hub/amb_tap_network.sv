// Segmented TAP access network with the REG_ACCESS, STATUS and collar result registers.
module amb_tap_network
  import amb_pkg::*;
#(
    parameter int unsigned NUM_COLLARS = 1,
    parameter int unsigned ACCESS_W = NET_ACCESS_W,
    parameter int unsigned STATUS_W = NET_STATUS_W
) (
    input logic tck,
    input logic trst_n,
    input logic tap_reset,
    input logic dr_capture,
    input logic dr_shift,
    input logic dr_update,
    input logic tdi,
    output logic tdo,
    output logic access_capture,
    output logic access_start,
    output logic access_key_error,
    output logic [ACCESS_W-1:0] access_shift,
    input logic [ACCESS_W-1:0] access_capture_value,
    input logic [STATUS_W-1:0] status_capture_value,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result,  // bits past the build unused
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NET_ROOT_SIBS+NET_MAX_BANKS+MAX_COLLARS-1:0] sib_open
);

  localparam int unsigned Banks = net_banks(NUM_COLLARS);
  localparam int unsigned SyncStages = 2;
  localparam int unsigned ResultBits = NUM_COLLARS * NET_RESULT_W;
  localparam int unsigned BankOpenLsb = NET_ROOT_SIBS;
  localparam int unsigned CollarOpenLsb = NET_ROOT_SIBS + NET_MAX_BANKS;

  // Root SIBs
  logic access_sib_out;
  logic access_open;
  logic access_sib_on_path;
  logic status_sib_out;
  logic status_open;
  logic status_sib_on_path;
  logic collar_root_out;
  logic collar_root_open;
  logic collar_root_on_path;

  // Root segments
  logic access_on_path;
  logic [NET_KEY_W-1:0] access_key;
  logic status_on_path;
  logic [STATUS_W-1:0] status_shift;

  // Bank and collar SIBs
  logic [Banks-1:0] bank_in;
  logic [Banks-1:0] bank_out;
  logic [Banks-1:0] bank_open;
  logic [Banks-1:0] bank_on_path;
  logic [NUM_COLLARS-1:0] collar_in;
  logic [NUM_COLLARS-1:0] collar_out;
  logic [NUM_COLLARS-1:0] collar_parent_open;
  logic [NUM_COLLARS-1:0] collar_sib_open;
  logic [NUM_COLLARS-1:0] collar_sib_on_path;

  // Collar results
  logic [NUM_COLLARS-1:0][NET_RESULT_W-1:0] result_core;
  logic [NUM_COLLARS-1:0][NET_RESULT_W-1:0] result_tck;
  logic [NUM_COLLARS-1:0][NET_RESULT_W-1:0] result_previous;
  logic [NUM_COLLARS-1:0][NET_RESULT_W-1:0] result_stable;
  logic [NUM_COLLARS-1:0] result_parent_open;
  logic [NUM_COLLARS-1:0] result_on_path;
  logic [NUM_COLLARS-1:0][NET_RESULT_W-1:0] result_shift;

  // ACCESS SEGMENT
  amb_sib u_access_sib (
      .tck        (tck),
      .trst_n     (trst_n),
      .tap_reset  (tap_reset),
      .dr_capture (dr_capture),
      .dr_shift   (dr_shift),
      .dr_update  (dr_update),
      .parent_open(1'b1),
      .scan_in    (tdi),
      .segment_out(access_shift[0]),
      .scan_out   (access_sib_out),
      .open       (access_open),
      .on_path    (access_sib_on_path)
  );

  assign access_capture = dr_capture && access_open;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_on_path <= 1'b0;
    end else if (tap_reset) begin
      access_on_path <= 1'b0;
    end else if (dr_capture) begin
      access_on_path <= access_open;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_shift <= '0;
    end else if (access_capture) begin
      access_shift <= access_capture_value;
    end else if (dr_shift && access_on_path) begin
      access_shift <= {tdi, access_shift[ACCESS_W-1:1]};
    end
  end

  // The start is taken from the flag latched at Capture-DR, so a scan that closes the access SIB
  // still performs its own update, and bits left in the register off the path start nothing.
  assign access_key = access_shift[NET_IN_KEY_LSB+:NET_KEY_W];
  assign access_start = dr_update && access_on_path && access_shift[NET_IN_START]
      && (access_key == NET_ACCESS_KEY);
  assign access_key_error = dr_update && access_on_path && access_shift[NET_IN_START]
      && (access_key != NET_ACCESS_KEY);

  // STATUS SEGMENT
  amb_sib u_status_sib (
      .tck        (tck),
      .trst_n     (trst_n),
      .tap_reset  (tap_reset),
      .dr_capture (dr_capture),
      .dr_shift   (dr_shift),
      .dr_update  (dr_update),
      .parent_open(1'b1),
      .scan_in    (access_sib_out),
      .segment_out(status_shift[0]),
      .scan_out   (status_sib_out),
      .open       (status_open),
      .on_path    (status_sib_on_path)
  );

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_on_path <= 1'b0;
    end else if (tap_reset) begin
      status_on_path <= 1'b0;
    end else if (dr_capture) begin
      status_on_path <= status_open;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_shift <= '0;
    end else if (dr_capture && status_open) begin
      status_shift <= status_capture_value;
    end else if (dr_shift && status_on_path) begin
      status_shift <= {access_sib_out, status_shift[STATUS_W-1:1]};
    end
  end

  // COLLAR SEGMENT
  amb_sib u_collar_sib (
      .tck        (tck),
      .trst_n     (trst_n),
      .tap_reset  (tap_reset),
      .dr_capture (dr_capture),
      .dr_shift   (dr_shift),
      .dr_update  (dr_update),
      .parent_open(1'b1),
      .scan_in    (status_sib_out),
      .segment_out(bank_out[0]),
      .scan_out   (collar_root_out),
      .open       (collar_root_open),
      .on_path    (collar_root_on_path)
  );

  assign tdo = collar_root_out;

  // Banks in collar order from the TDO side, each with its collars in ascending order
  for (genvar b = 0; b < int'(Banks); b++) begin : g_bank
    localparam int unsigned First = b * NET_BANK_SIZE;

    if (b == int'(Banks) - 1) begin : g_last
      assign bank_in[b] = status_sib_out;
    end else begin : g_inner
      assign bank_in[b] = bank_out[b+1];
    end

    amb_sib u_bank_sib (
        .tck        (tck),
        .trst_n     (trst_n),
        .tap_reset  (tap_reset),
        .dr_capture (dr_capture),
        .dr_shift   (dr_shift),
        .dr_update  (dr_update),
        .parent_open(collar_root_open),
        .scan_in    (bank_in[b]),
        .segment_out(collar_out[First]),
        .scan_out   (bank_out[b]),
        .open       (bank_open[b]),
        .on_path    (bank_on_path[b])
    );
  end

  for (genvar c = 0; c < int'(NUM_COLLARS); c++) begin : g_collar
    localparam int unsigned Bank = c / NET_BANK_SIZE;

    if ((c % NET_BANK_SIZE == NET_BANK_SIZE - 1) || (c == int'(NUM_COLLARS) - 1)) begin : g_last
      assign collar_in[c] = bank_in[Bank];
    end else begin : g_inner
      assign collar_in[c] = collar_out[c+1];
    end

    assign collar_parent_open[c] = collar_root_open && bank_open[Bank];
    assign result_parent_open[c] = collar_parent_open[c] && collar_sib_open[c];

    amb_sib u_collar_sib (
        .tck        (tck),
        .trst_n     (trst_n),
        .tap_reset  (tap_reset),
        .dr_capture (dr_capture),
        .dr_shift   (dr_shift),
        .dr_update  (dr_update),
        .parent_open(collar_parent_open[c]),
        .scan_in    (collar_in[c]),
        .segment_out(result_shift[c][0]),
        .scan_out   (collar_out[c]),
        .open       (collar_sib_open[c]),
        .on_path    (collar_sib_on_path[c])
    );
  end

  // COLLAR RESULTS
  // The four bits of a collar cross one by one, so they are taken only when two samples agree,
  // to avoid a capture that mixes an old and a new result.
  assign result_core = collar_result[NUM_COLLARS-1:0];

  amb_sync #(
      .WIDTH (ResultBits),
      .STAGES(SyncStages)
  ) u_result_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (result_core),
      .q    (result_tck)
  );

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      result_previous <= '0;
      result_stable   <= '0;
    end else begin
      result_previous <= result_tck;
      for (int c = 0; c < int'(NUM_COLLARS); c++) begin
        if (result_tck[c] == result_previous[c]) result_stable[c] <= result_tck[c];
      end
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      result_on_path <= '0;
    end else if (tap_reset) begin
      result_on_path <= '0;
    end else if (dr_capture) begin
      result_on_path <= result_parent_open;
    end
  end

  // What is shifted into a result register is discarded at the next capture.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      result_shift <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_COLLARS); c++) begin
        if (dr_capture && result_parent_open[c]) begin
          result_shift[c] <= result_stable[c];
        end else if (dr_shift && result_on_path[c]) begin
          result_shift[c] <= {collar_in[c], result_shift[c][NET_RESULT_W-1:1]};
        end
      end
    end
  end

  // PATH CONFIGURATION
  always_comb begin
    sib_open = '0;
    sib_open[0] = collar_root_open;
    sib_open[1] = status_open;
    sib_open[2] = access_open;
    for (int b = 0; b < int'(Banks); b++) sib_open[BankOpenLsb+b] = bank_open[b];
    for (int c = 0; c < int'(NUM_COLLARS); c++) sib_open[CollarOpenLsb+c] = collar_sib_open[c];
  end

  // ASSERTIONS
  initial begin
    assert (NUM_COLLARS >= 1 && NUM_COLLARS <= MAX_COLLARS)
    else $fatal(1, "amb_tap_network: 1 to %0d collars", MAX_COLLARS);
    assert (ACCESS_W >= NET_IN_WRITE + 1)
    else $fatal(1, "amb_tap_network: REG_ACCESS holds at least start, key and write");
    assert (STATUS_W >= 1)
    else $fatal(1, "amb_tap_network: STATUS holds at least one bit");
  end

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
  a_path_changes_at_update :
  assert property (@(negedge tck) disable iff (!trst_n) !$stable(
      sib_open
  ) |-> $past(
      dr_update
  ) || $past(
      tap_reset
  ) || reset_seen_fall);

  a_closed_after_tap_reset :
  assert property (@(negedge tck) disable iff (!trst_n) $past(tap_reset) |-> sib_open == '0);

  a_flags_clear_after_tap_reset :
  assert property (@(posedge tck) disable iff (!trst_n) $past(
      tap_reset
  ) |-> !access_on_path && !status_on_path && (result_on_path == '0));

  a_start_on_path_with_key :
  assert property (@(posedge tck) disable iff (!trst_n)
      access_start |-> dr_update && access_on_path && (access_key == NET_ACCESS_KEY));

  a_key_error_on_path :
  assert property (@(posedge tck) disable iff (!trst_n)
      access_key_error |-> dr_update && access_on_path && (access_key != NET_ACCESS_KEY));

  a_start_or_key_error :
  assert property (@(posedge tck) disable iff (!trst_n) !(access_start && access_key_error));

  a_access_capture_on_path :
  assert property (@(posedge tck) disable iff (!trst_n) access_capture |-> access_open);

  a_access_held_off_path :
  assert property (@(posedge tck) disable iff (!trst_n) !$stable(
      access_shift
  ) |-> $past(
      access_capture
  ) || $past(
      dr_shift && access_on_path
  ) || reset_seen_rise);

  a_status_held_off_path :
  assert property (@(posedge tck) disable iff (!trst_n) !$stable(
      status_shift
  ) |-> $past(
      dr_capture && status_open
  ) || $past(
      dr_shift && status_on_path
  ) || reset_seen_rise);

  a_root_flags_agree :
  assert property (@(posedge tck) disable iff (!trst_n)
      (access_sib_on_path == status_sib_on_path) && (status_sib_on_path == collar_root_on_path));

  a_access_flag_below_sib :
  assert property (@(posedge tck) disable iff (!trst_n) access_on_path |-> access_sib_on_path);

  a_status_flag_below_sib :
  assert property (@(posedge tck) disable iff (!trst_n) status_on_path |-> status_sib_on_path);

  for (genvar b = 0; b < int'(Banks); b++) begin : g_bank_check
    a_bank_flag_below_root :
    assert property (@(posedge tck) disable iff (!trst_n) bank_on_path[b] |-> collar_root_on_path);
  end

  for (genvar c = 0; c < int'(NUM_COLLARS); c++) begin : g_result_check
    a_collar_flag_below_bank :
    assert property (@(posedge tck) disable iff (!trst_n)
        collar_sib_on_path[c] |-> bank_on_path[c/NET_BANK_SIZE]);

    a_result_flag_below_collar :
    assert property (@(posedge tck) disable iff (!trst_n)
        result_on_path[c] |-> collar_sib_on_path[c]);

    a_result_held_off_path :
    assert property (@(posedge tck) disable iff (!trst_n) !$stable(
        result_shift[c]
    ) |-> $past(
        dr_capture && result_parent_open[c]
    ) || $past(
        dr_shift && result_on_path[c]
    ) || reset_seen_rise);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
