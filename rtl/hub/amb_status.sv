// Status roll-up, write-one-to-clear interrupt and error status, and the level interrupt.
module amb_status
  import amb_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Scheduler, FIFO, fuse and online state and events
    input  logic                               sched_busy,
    input  logic                               run_start,
    input  logic                               keyon_start,
    input  logic                               run_done,
    input  logic                               run_pass,
    input  logic                               keyon_active,
    input  logic                               keyon_done,
    input  logic                               keyon_pass,
    input  logic                               evt_timeout,
    input  logic                               evt_overflow,
    input  logic                               evt_over_budget,
    input  amb_fuse_state_e                    fuse_state,
    input  logic                               fuse_busy,
    input  logic                               online_active,
    input  logic                               evt_online_err,
    input  logic                               evt_fuse_err,
    input  logic                               evt_ecc_ue,
    input  logic                               evt_ecc_ce,
    // Register writes
    input  logic            [       INT_W-1:0] int_clear,
    input  logic                               int_enable_write,
    input  logic            [       INT_W-1:0] int_enable_data,
    input  logic            [       ERR_W-1:0] err_set,
    input  logic            [       ERR_W-1:0] err_clear,
    // Register values
    output logic            [            15:0] status,
    output logic            [       INT_W-1:0] int_status,
    output logic            [       INT_W-1:0] int_enable,
    output logic            [       ERR_W-1:0] err_status,
    output logic            [NET_STATUS_W-1:0] status_word,
    output logic                               irq
);

  logic run_finished;
  logic core_alive;
  logic [INT_W-1:0] int_set;
  logic [15:0] status_next;
  logic [ERR_W-1:0] err_event;

  // RUN RESULT
  // The done pulse marks the end cycle, in which run_pass is already valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_finished <= 1'b0;
      core_alive   <= 1'b0;
    end else begin
      if (run_start) begin
        run_finished <= 1'b0;
      end else if (run_done) begin
        run_finished <= 1'b1;
      end
      core_alive <= 1'b1;
    end
  end

  // INTERRUPT EVENTS
  always_comb begin
    int_set = '0;
    int_set[INT_DONE] = run_done;
    int_set[INT_FAIL] = run_done && !run_pass;
    int_set[INT_TIMEOUT] = evt_timeout;
    int_set[INT_ONLINE_ERR] = evt_online_err;
    int_set[INT_FUSE_ERR] = evt_fuse_err;
    int_set[INT_OVERFLOW] = evt_overflow;
    int_set[INT_ECC_UE] = evt_ecc_ue;
    int_set[INT_ECC_CE] = evt_ecc_ce;
    err_event = '0;
    err_event[ERR_OVER_BUDGET] = evt_over_budget;
  end

  // An event in the cycle of a clearing write wins, so that it is never lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_enable <= '0;
      err_status <= '0;
      irq <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      if (int_enable_write) int_enable <= int_enable_data;
      err_status <= (err_status & ~err_clear) | err_set | err_event;
      irq <= |(int_status & int_enable);
    end
  end

  // STATUS ROLL-UP
  always_comb begin
    status_next = '0;
    // The scheduler's flags change in the cycle after its start, so the start pulse itself sets
    // BUSY and KEYON_ACTIVE and clears the old result, also for a key-on test from the strap.
    status_next[ST_BUSY] = sched_busy || run_start;
    status_next[ST_DONE] = run_finished && !run_start;
    status_next[ST_PASS] = run_finished && run_pass && !run_start;
    status_next[ST_KEYON_ACTIVE] = keyon_active || keyon_start;
    status_next[ST_KEYON_DONE] = keyon_done && !keyon_start;
    status_next[ST_KEYON_PASS] = keyon_pass && !keyon_start;
    status_next[ST_ONLINE_ACTIVE] = online_active;
    status_next[ST_FUSE_STATE+:2] = fuse_state;
    status_next[ST_FUSE_BUSY] = fuse_busy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      status_word <= '0;
    end else begin
      status <= status_next;
      status_word <= '0;
      status_word[15:0] <= status;
      status_word[16+:INT_W] <= int_status;
      status_word[NET_STATUS_W-1] <= core_alive;
    end
  end

  // ASSERTIONS
  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_irq_follows_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(int_status & int_enable)
  ) || $past(
      !rst_n
  ));

  a_busy_without_result :
  assert property (@(posedge clk) disable iff (!rst_n) status[ST_BUSY] |-> !status[ST_DONE]
      && !status[ST_PASS]);

  a_keyon_active_busy :
  assert property (@(posedge clk) disable iff (!rst_n) status[ST_KEYON_ACTIVE] |-> status[ST_BUSY]
      && !status[ST_KEYON_DONE] && !status[ST_KEYON_PASS]);

  a_fail_implies_done :
  assert property (@(posedge clk) disable iff (!rst_n) int_set[INT_FAIL] |-> int_set[INT_DONE]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
