// Checker that the failure FIFO never loses, duplicates or alters a tracked record and that its counts balance.
module amb_fail_fifo_check
  import amb_pkg::*;
#(
    parameter int unsigned NUM_COLLARS = 3,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned RESPONSE = 16,  // cycles from acceptance to pop once pops keep up
    localparam int unsigned N = NUM_COLLARS,
    // Radix-4 tree of two-entry skid buffers between the collars and the FIFO
    localparam int unsigned TreeLevels = (N <= 4) ? 1 : (N <= 16) ? 2 : 3,
    localparam int unsigned TreeNodes = ((4 ** TreeLevels) - 1) / 3,
    // Idle cycles after which the tree has drained and every drop is counted
    localparam int unsigned QUIET = 2 * TreeNodes + TreeLevels + 2,
    localparam int unsigned IdW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned BalanceW = $clog2(DEPTH + 4 * N + 8) + 1
) (
    input  logic                clk,
    input  logic                rst_n,
    // FIFO ports
    input  logic      [  N-1:0] fail_valid,
    input  logic      [  N-1:0] fail_ready,
    input  amb_fail_t [  N-1:0] fail,
    input  logic      [  N-1:0] diag_mask,
    input  logic      [  N-1:0] local_drop,
    input  logic                fifo_pop,
    input  logic                fifo_clear,
    input  amb_fail_t           fifo_head,
    input  logic                fifo_head_valid,
    input  logic      [    7:0] fifo_count,
    input  logic      [   31:0] fifo_overflow,
    // Tracked record: the only one sent with fail_bits[0] set
    input  logic      [IdW-1:0] track_collar,
    input  amb_fail_t           track_record,
    output logic                track_taken,
    output logic                track_popped,
    output logic                track_diag,
    output logic                track_missed,
    output logic                track_cleared,
    output logic                count_valid,
    output logic                balance_checked
);

  // EVENTS
  logic      [N-1:0] accept;
  logic              track_in;
  logic              pop_taken;
  logic              missed_pop;
  logic              head_tagged;
  amb_fail_t         track_expected;

  assign accept = fail_valid & fail_ready;
  assign track_in = accept[track_collar] && fail[track_collar].fail_bits[0];
  assign pop_taken = fifo_pop && fifo_head_valid && !fifo_clear;
  assign missed_pop = fifo_head_valid && !fifo_pop;
  assign head_tagged = fifo_head_valid && fifo_head.fail_bits[0];

  // The FIFO numbers a record by the port it came in on.
  always_comb begin
    track_expected = track_record;
    track_expected.collar = COLLAR_ID_W'(track_collar);
  end

  // TRACKED RECORD
  localparam int unsigned AgeW = $clog2(RESPONSE + 2);
  logic [AgeW-1:0] track_age;  // cycles since acceptance or the last missed pop

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_taken   <= 1'b0;
      track_popped  <= 1'b0;
      track_diag    <= 1'b0;
      track_missed  <= 1'b0;
      track_cleared <= 1'b0;
      track_age     <= '0;
    end else begin
      if (track_in) begin
        track_taken <= 1'b1;
        track_diag  <= diag_mask[track_collar];
      end
      if (pop_taken && head_tagged) track_popped <= 1'b1;
      if ((track_in || track_taken) && missed_pop) track_missed <= 1'b1;
      if ((track_in || track_taken) && fifo_clear) track_cleared <= 1'b1;
      if (track_in || missed_pop) begin
        track_age <= '0;
      end else if (track_age <= AgeW'(RESPONSE)) begin
        track_age <= track_age + 1'b1;
      end
    end
  end

  // RECORD BALANCE
  // Records accepted, less records popped and drops counted, is what the FIFO holds once nothing
  // has moved for QUIET cycles with pops keeping up, because the tree has drained by then (one
  // record a cycle from at most two per node) and every drop has reached the overflow count.
  localparam int unsigned QuietW = $clog2(QUIET + 2);
  logic [BalanceW-1:0] balance;
  logic [BalanceW-1:0] balance_next;
  logic [  QuietW-1:0] quiet;
  logic [        31:0] overflow_q;
  logic                clear_q;
  logic [        32:0] overflow_delta;
  logic                settled;

  assign overflow_delta = clear_q ? '0 : 33'(fifo_overflow) - 33'(overflow_q);
  assign settled = quiet >= QuietW'(QUIET);

  always_comb begin
    balance_next = balance + BalanceW'($countones(accept)) + BalanceW'($countones(local_drop)) -
        BalanceW'(pop_taken) - BalanceW'(overflow_delta);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance     <= '0;
      quiet       <= '0;
      overflow_q  <= '0;
      clear_q     <= 1'b0;
      count_valid <= 1'b1;
    end else begin
      overflow_q <= fifo_overflow;
      clear_q    <= fifo_clear;
      if (fifo_clear) begin
        // A clear while records may still be in the tree leaves the balance unknown.
        balance <= '0;
        if (!settled || accept != '0 || local_drop != '0) count_valid <= 1'b0;
      end else begin
        balance <= balance_next;
      end
      if (accept != '0 || local_drop != '0 || missed_pop || fifo_clear) begin
        quiet <= '0;
      end else if (!settled) begin
        quiet <= quiet + 1'b1;
      end
    end
  end

  assign balance_checked = count_valid && settled;

  // DIAGNOSTIC RECORDS ONLY
  logic production_seen;  // a production record or a local drop since reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      production_seen <= 1'b0;
    end else if ((accept & ~diag_mask) != '0 || local_drop != '0) begin
      production_seen <= 1'b1;
    end
  end

  // PROPERTIES
  // Each property is an immediate assertion for the proof and the same rule as concurrent SVA for
  // simulation.
`ifdef FORMAL
  // p_tag_known: a tagged head is the tracked record, accepted and not yet popped
  // p_tag_intact: it arrives unaltered, numbered by its collar
  // p_delivered: once pops keep up, it leaves within RESPONSE cycles unless cleared; a production
  //   record only if pops kept up since its acceptance, since it may be dropped before that
  // p_diag_no_drop: with only diagnostic records the overflow count stays 0
  // p_balance: records in equal records out plus drops plus the records held
  // p_count_bound: the FIFO never holds more than its depth, and the head is valid exactly then
  logic p_tag_known;
  logic p_tag_intact;
  logic p_delivered;
  logic p_diag_no_drop;
  logic p_balance;
  logic p_count_bound;

  assign p_tag_known = !head_tagged || (track_taken && !track_popped);
  assign p_tag_intact = !head_tagged || fifo_head == track_expected;
  assign p_delivered = !(track_taken && !track_popped && !track_cleared
      && (track_diag || !track_missed) && track_age > AgeW'(RESPONSE));
  assign p_diag_no_drop = production_seen || fifo_overflow == '0;
  assign p_balance = !balance_checked || 8'(balance) == fifo_count;
  assign p_count_bound = fifo_count <= 8'(DEPTH) && fifo_head_valid == (fifo_count != '0);

  // One group per proof keeps each cone small and names each result.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_TAG
      assert (p_tag_known);
`elsif CHECK_INTACT
      assert (p_tag_intact);
`elsif CHECK_DELIVERED
      assert (p_delivered);
`elsif CHECK_DIAG
      assert (p_diag_no_drop);
`elsif CHECK_BALANCE
      assert (p_balance);
`elsif CHECK_COUNT
      assert (p_count_bound);
`elsif CHECK_COVER
      // Reachability of the cases the assertions are about
      cover (pop_taken && head_tagged && track_diag && track_missed);
      cover (pop_taken && head_tagged && !track_diag);
      cover (track_taken && !track_popped && !track_diag && fifo_overflow != '0
             && fifo_count == '0 && balance_checked);
      cover (balance_checked && fifo_count != '0 && track_taken && !track_popped);
      cover (balance_checked && fifo_overflow >= 32'd2 && fifo_count != '0);
`else
      assert (p_tag_known);
      assert (p_tag_intact);
      assert (p_delivered);
      assert (p_diag_no_drop);
      assert (p_balance);
      assert (p_count_bound);
`endif
    end
  end
`else
  // ASSERTIONS
  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_tagged |-> track_taken && !track_popped);
  a_tag_intact :
  assert property (@(posedge clk) disable iff (!rst_n) head_tagged |-> fifo_head == track_expected);
  a_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_taken && !track_popped && !track_cleared && (track_diag || !track_missed)
    |-> track_age <= AgeW'(RESPONSE));
  a_diag_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !production_seen |-> fifo_overflow == '0);
  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance_checked |-> 8'(balance) == fifo_count);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count <= 8'(DEPTH) && fifo_head_valid == (fifo_count != '0));
`endif

endmodule
