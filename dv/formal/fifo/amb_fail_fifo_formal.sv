// Formal harness of the failure FIFO with free collar streams, pops, clears and local drops.
module amb_fail_fifo_formal
  import amb_pkg::*;
#(
    parameter  int unsigned NUM_COLLARS = 3,
    parameter  int unsigned DEPTH       = 4,
    localparam int unsigned N           = NUM_COLLARS,
    localparam int unsigned IdW         = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic      [  N-1:0] fail_valid,
    input amb_fail_t [  N-1:0] fail,
    input logic      [  N-1:0] diag_mask,
    input logic      [  N-1:0] local_drop,
    input logic                fifo_pop,
    input logic                fifo_clear,
    input logic      [IdW-1:0] track_collar,
    input amb_fail_t           track_record
);

  // DESIGN UNDER PROOF
  logic      [N-1:0] fail_ready;
  amb_fail_t         fifo_head;
  logic              fifo_head_valid;
  logic      [  7:0] fifo_count;
  logic      [ 31:0] fifo_overflow;
  logic              evt_overflow;

  amb_fail_fifo dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .fail           (fail),
      .diag_mask      (diag_mask),
      .local_drop     (local_drop),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .fifo_head      (fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count     (fifo_count),
      .fifo_overflow  (fifo_overflow),
      .evt_overflow   (evt_overflow)
  );

  // PROPERTIES
  logic track_taken;
  logic track_popped;
  logic track_diag;
  logic track_missed;
  logic track_cleared;
  logic count_valid;
  logic balance_checked;

  amb_fail_fifo_check #(
      .NUM_COLLARS(N),
      .DEPTH      (DEPTH)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .fail           (fail),
      .diag_mask      (diag_mask),
      .local_drop     (local_drop),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .fifo_head      (fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count     (fifo_count),
      .fifo_overflow  (fifo_overflow),
      .track_collar   (track_collar),
      .track_record   (track_record),
      .track_taken    (track_taken),
      .track_popped   (track_popped),
      .track_diag     (track_diag),
      .track_missed   (track_missed),
      .track_cleared  (track_cleared),
      .count_valid    (count_valid),
      .balance_checked(balance_checked)
  );

  // ENVIRONMENT
  // Reset in the first cycle only. The tracked collar and record are chosen freely and then held.
  // A collar holds a record until it is taken, as its link's skid buffer does, and only the tracked
  // collar sends a record with fail_bits[0] set, once, with the tracked contents.
  logic                started = 1'b0;
  logic      [  N-1:0] held_valid;
  amb_fail_t [  N-1:0] held_fail;
  logic      [IdW-1:0] track_collar_q;
  amb_fail_t           track_record_q;

  always @(posedge clk) begin
    started        <= 1'b1;
    held_valid     <= fail_valid & ~fail_ready;
    held_fail      <= fail;
    track_collar_q <= track_collar;
    track_record_q <= track_record;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (track_collar == track_collar_q);
      assume (track_record == track_record_q);
    end
    assume (32'(track_collar) < N);
    assume (track_record.fail_bits[0]);
    for (int c = 0; c < int'(N); c++) begin
      if (started && rst_n && held_valid[c]) begin
        assume (fail_valid[c]);
        assume (fail[c] == held_fail[c]);
      end
`ifdef CHECK_INTACT
      // The FIFO never looks at record contents, so every other record is the tracked one's
      // complement. A record torn from two records, or the wrong record, then differs from it.
      if (fail_valid[c] && !fail[c].fail_bits[0]) begin
        assume (fail[c].elem == ~track_record.elem);
        assume (fail[c].op == ~track_record.op);
        assume (fail[c].addr == ~track_record.addr);
        assume (fail[c].first_repeat == ~track_record.first_repeat);
        assume (fail[c].fail_bits[MAX_IO_W-1:1] == ~track_record.fail_bits[MAX_IO_W-1:1]);
      end
`endif
      if (fail_valid[c] && fail[c].fail_bits[0]) begin
        assume (c == int'(track_collar));
        assume (!track_taken);
        assume (fail[c] == track_record);
      end
    end
  end

endmodule
