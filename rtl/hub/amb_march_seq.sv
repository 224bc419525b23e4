// Sequencer slot: paces a group's March elements to each collar on its own credit.
module amb_march_seq
  import amb_pkg::*;
#(
    parameter int unsigned NUM_COLLARS = 16,
    parameter int unsigned LINK_STAGES = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Scheduler control
    input  logic                        launch,
    input  logic      [NUM_COLLARS-1:0] launch_member,
    input  logic      [  PROG_ID_W-1:0] launch_prog,
    input  logic      [ ELEM_IDX_W-1:0] launch_last,
    input  logic                        abort_group,
    input  logic                        release_slot,
    output logic                        running,
    output logic                        finished,
    output logic                        aborted,
    output logic                        group_fail,
    output logic                        any_stalled,
    output logic      [NUM_COLLARS-1:0] member,
    // Collar commands and responses
    output logic                        cmd_start,
    output logic                        cmd_abort,
    output logic      [NUM_COLLARS-1:0] cmd_elem_valid,
    output logic                        cmd_elem_last,
    output amb_elem_t                   cmd_elem,
    input  amb_rsp_t  [NUM_COLLARS-1:0] rsp,
    // Program store
    output logic                        fetch_req,
    output logic      [  PROG_ID_W-1:0] fetch_prog,
    output logic      [ ELEM_IDX_W-1:0] fetch_elem,
    input  logic                        fetch_gnt,
    input  logic                        fetch_valid,
    input  amb_elem_t                   fetch_data
);

  localparam int unsigned IndexW = ELEM_IDX_W + 1;  // counts to 32, one past the last element

  // Two descriptors are held ahead, so two collars of different depth both find their next
  // element waiting when their credits return.
  localparam int unsigned Ahead = 2;
  localparam int unsigned AheadW = 1;

  // A collar's done level may still belong to the previous run until abort has reached it, so
  // it is ignored for this many cycles after the abort leaves the slot.
  localparam int unsigned SettleCycles = 2 * LINK_STAGES + 4;

  // An aborted collar ends at an operation boundary, and a hammer can repeat 65,536 times; a
  // collar that is still not done after this wait is released without it.
  localparam int unsigned DrainW = 18;
  localparam logic [DrainW-1:0] DrainLimit = DrainW'(1 << 17);

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_DRAIN = 2'd2,
    SEQ_DONE  = 2'd3
  } seq_state_e;

  seq_state_e                                    state_q;
  logic       [NUM_COLLARS-1:0]                  member_q;
  logic       [  PROG_ID_W-1:0]                  prog_q;
  logic       [ ELEM_IDX_W-1:0]                  last_q;
  logic       [NUM_COLLARS-1:0]                  credit_q;
  logic       [NUM_COLLARS-1:0][     IndexW-1:0] index_q;
  logic       [NUM_COLLARS-1:0]                  taken_seen_q;
  logic       [      Ahead-1:0]                  ahead_valid_q;
  logic       [      Ahead-1:0][ ELEM_IDX_W-1:0] ahead_index_q;
  amb_elem_t  [      Ahead-1:0]                  ahead_q;
  logic       [     AheadW-1:0]                  victim_q;
  logic                                          want_valid_q;
  logic       [ ELEM_IDX_W-1:0]                  want_index_q;
  logic                                          inflight_q;
  logic                                          returned_q;
  logic       [ ELEM_IDX_W-1:0]                  inflight_index_q;
  logic                                          start_q;
  logic                                          abort_q;
  logic       [NUM_COLLARS-1:0]                  elem_valid_q;
  logic                                          elem_last_q;
  amb_elem_t                                     elem_q;
  logic                                          aborted_q;
  logic                                          fail_q;
  logic                                          stalled_q;
  logic       [     DrainW-1:0]                  drain_q;

  // PER-COLLAR VIEW
  logic       [NUM_COLLARS-1:0]                  taken;
  logic       [NUM_COLLARS-1:0]                  rerun;
  logic       [NUM_COLLARS-1:0]                  credit;
  logic       [NUM_COLLARS-1:0]                  need;
  logic       [NUM_COLLARS-1:0]                  miss;
  logic       [NUM_COLLARS-1:0]                  send;
  logic       [NUM_COLLARS-1:0]                  finish;
  logic       [NUM_COLLARS-1:0]                  collar_done;
  logic       [NUM_COLLARS-1:0]                  collar_fail;
  logic       [NUM_COLLARS-1:0]                  collar_stalled;
  logic       [      Ahead-1:0][NUM_COLLARS-1:0] hit;
  logic       [NUM_COLLARS-1:0]                  inflight_hit;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar
    assign taken[c] = member_q[c] && rsp[c].elem_taken;
    assign rerun[c] = member_q[c] && rsp[c].rerun && (state_q == SEQ_RUN);
    assign credit[c] = credit_q[c] || taken[c];
    assign need[c] = member_q[c] && (index_q[c] <= IndexW'(last_q));
    assign collar_done[c] = member_q[c] && rsp[c].done;
    assign collar_fail[c] = member_q[c] && rsp[c].fail;
    assign collar_stalled[c] = member_q[c] && rsp[c].stalled;
    assign finish[c] = !member_q[c] || (!need[c] && taken_seen_q[c] && rsp[c].done);
  end

  // AHEAD BUFFER LOOKUP
  logic [Ahead-1:0] needed;
  logic [Ahead-1:0] serve;
  logic present_any;
  logic [AheadW-1:0] present;
  logic [AheadW-1:0] victim;

  always_comb begin
    for (int k = 0; k < Ahead; k++) begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        hit[k][c] = ahead_valid_q[k] && (index_q[c][ELEM_IDX_W-1:0] == ahead_index_q[k]);
      end
      needed[k] = |(hit[k] & need);
      serve[k]  = |(hit[k] & need & credit);
    end
    for (int c = 0; c < NUM_COLLARS; c++) begin
      inflight_hit[c] = inflight_q && (index_q[c][ELEM_IDX_W-1:0] == inflight_index_q);
    end
    present_any = |serve;
    present = '0;
    for (int k = Ahead - 1; k >= 0; k--) if (serve[k]) present = AheadW'(k);
    victim = victim_q;
    for (int k = Ahead - 1; k >= 0; k--) begin
      if (!ahead_valid_q[k] || !needed[k]) victim = AheadW'(k);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_COLLARS; c++) begin
      send[c] = (state_q == SEQ_RUN) && !abort_group && present_any && need[c] && credit[c]
          && hit[present][c] && !rerun[c];
      miss[c] = need[c] && !inflight_hit[c];
      for (int k = 0; k < Ahead; k++) if (hit[k][c]) miss[c] = 1'b0;
    end
  end

  // FETCH CHOICE
  // A collar holding a credit is served first; otherwise the slot prefetches for the
  // lowest-numbered collar whose next element is not already ahead.
  logic want_valid;
  logic [ELEM_IDX_W-1:0] want_index;

  always_comb begin
    logic [NUM_COLLARS-1:0] urgent;
    logic found;
    urgent = miss & credit;
    want_valid = 1'b0;
    want_index = '0;
    found = 1'b0;
    for (int c = 0; c < NUM_COLLARS; c++) begin
      if (!found && urgent[c]) begin
        found = 1'b1;
        want_index = index_q[c][ELEM_IDX_W-1:0];
      end
    end
    for (int c = 0; c < NUM_COLLARS; c++) begin
      if (!found && miss[c]) begin
        found = 1'b1;
        want_index = index_q[c][ELEM_IDX_W-1:0];
      end
    end
    want_valid = found && (state_q == SEQ_RUN);
  end

  // The choice registered in the cycle of a fetch return predates that descriptor, so no
  // request is made in the cycle after a return.
  assign fetch_req  = want_valid_q && !inflight_q && !returned_q && (state_q == SEQ_RUN);
  assign fetch_prog = prog_q;
  assign fetch_elem = want_index_q;

  // CONTROL
  logic all_finished;
  logic all_done;
  logic drain_over;

  assign all_finished = &finish;
  assign all_done = &(~member_q | collar_done);
  assign drain_over = (drain_q >= DrainW'(SettleCycles) && all_done) || (drain_q == DrainLimit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      member_q <= '0;
      prog_q <= '0;
      last_q <= '0;
      aborted_q <= 1'b0;
      fail_q <= 1'b0;
      stalled_q <= 1'b0;
      drain_q <= '0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q   <= 1'b0;
      abort_q   <= 1'b0;
      stalled_q <= (state_q == SEQ_RUN) && (|collar_stalled);
      case (state_q)
        SEQ_IDLE: begin
          if (launch) begin
            state_q <= SEQ_RUN;
            member_q <= launch_member;
            prog_q <= launch_prog;
            last_q <= launch_last;
            aborted_q <= 1'b0;
            fail_q <= 1'b0;
            start_q <= 1'b1;
          end
        end
        SEQ_RUN: begin
          if (abort_group) begin
            state_q   <= SEQ_DRAIN;
            aborted_q <= 1'b1;
            abort_q   <= 1'b1;
            drain_q   <= '0;
          end else if (all_finished) begin
            state_q <= SEQ_DONE;
            fail_q  <= |collar_fail;
          end
        end
        SEQ_DRAIN: begin
          if (drain_over) begin
            state_q <= SEQ_DONE;
            fail_q  <= |collar_fail;
          end else begin
            drain_q <= drain_q + 1'b1;
          end
        end
        default: begin
          if (release_slot) begin
            state_q  <= SEQ_IDLE;
            member_q <= '0;
          end
        end
      endcase
    end
  end

  // CREDITS AND ELEMENT INDICES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      index_q <= '0;
      taken_seen_q <= '0;
    end else if (state_q == SEQ_IDLE) begin
      if (launch) begin
        credit_q <= launch_member;
        index_q <= '0;
        taken_seen_q <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_COLLARS; c++) begin
        if (taken[c]) taken_seen_q[c] <= 1'b1;
        if (rerun[c]) begin
          credit_q[c] <= 1'b1;
          index_q[c]  <= '0;
        end else if (send[c]) begin
          credit_q[c] <= 1'b0;
          index_q[c]  <= index_q[c] + 1'b1;
        end else begin
          credit_q[c] <= credit[c];
        end
      end
    end
  end

  // PREFETCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_valid_q <= 1'b0;
      want_index_q <= '0;
      inflight_q <= 1'b0;
      returned_q <= 1'b0;
      inflight_index_q <= '0;
      ahead_valid_q <= '0;
      ahead_index_q <= '0;
      ahead_q <= '0;
      victim_q <= '0;
    end else begin
      want_valid_q <= want_valid;
      returned_q   <= fetch_valid;
      want_index_q <= want_index;
      if (fetch_req && fetch_gnt) begin
        inflight_q <= 1'b1;
        inflight_index_q <= want_index_q;
      end else if (fetch_valid) begin
        inflight_q <= 1'b0;
      end
      if (state_q == SEQ_IDLE) begin
        ahead_valid_q <= '0;
      end else if (fetch_valid) begin
        ahead_valid_q[victim] <= 1'b1;
        ahead_index_q[victim] <= inflight_index_q;
        ahead_q[victim] <= fetch_data;
        if (ahead_valid_q[victim] && needed[victim]) victim_q <= victim_q + 1'b1;
      end
    end
  end

  // ELEMENT OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_valid_q <= '0;
      elem_last_q <= 1'b0;
      elem_q <= '0;
    end else begin
      elem_valid_q <= send;
      if (|send) begin
        elem_last_q <= (ahead_index_q[present] == last_q);
        elem_q <= ahead_q[present];
      end
    end
  end

  assign running = (state_q == SEQ_RUN);
  assign finished = (state_q == SEQ_DONE);
  assign aborted = aborted_q;
  assign group_fail = fail_q;
  assign any_stalled = stalled_q;
  assign member = member_q;
  assign cmd_start = start_q;
  assign cmd_abort = abort_q;
  assign cmd_elem_valid = elem_valid_q;
  assign cmd_elem_last = elem_last_q;
  assign cmd_elem = elem_q;

  // ASSERTIONS
  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar_check
    assert property (@(posedge clk) disable iff (!rst_n) taken[c] |-> !credit_q[c])
    else $error("amb_march_seq: collar %0d returned a credit it did not owe", c);

    assert property (@(posedge clk) disable iff (!rst_n) send[c] |-> credit[c] && member_q[c])
    else $error("amb_march_seq: element sent to collar %0d without a credit", c);

    assert property (@(posedge clk) disable iff (!rst_n) elem_valid_q[c] |-> member_q[c])
    else $error("amb_march_seq: element driven to collar %0d outside the group", c);

    assert property (@(posedge clk) disable iff (!rst_n) send[c] |-> index_q[c] <= IndexW'(last_q))
    else $error("amb_march_seq: element past the program end to collar %0d", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> $past(
      launch && state_q == SEQ_IDLE
  ))
  else $error("amb_march_seq: start without a launch");

  assert property (@(posedge clk) disable iff (!rst_n) launch |-> state_q == SEQ_IDLE)
  else $error("amb_march_seq: launch into a busy slot");

  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> !(|elem_valid_q))
  else $error("amb_march_seq: element in the start cycle");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> inflight_q)
  else $error("amb_march_seq: fetch response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !inflight_q)
  else $error("amb_march_seq: launch with a fetch of the previous group in flight");

  assert property (@(posedge clk) disable iff (!rst_n) (state_q != SEQ_RUN) |-> !(|send))
  else $error("amb_march_seq: element sent outside a run");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({running, finished}))
  else $error("amb_march_seq: running and finished together");

endmodule
