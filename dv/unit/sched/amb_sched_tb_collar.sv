// Behavioural collar for the scheduler testbench: element pacing on credits, done, fail, stall, rerun and abort.
module amb_sched_tb_collar
  import amb_pkg::*;
#(
    parameter int unsigned ID = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  int unsigned                     now,
    input  amb_cmd_t                        cmd,
    output amb_rsp_t                        rsp,
    // Behaviour, set by the test before a run
    input  int unsigned                     depth,
    input  int                              fail_elem,
    input  int                              hang_elem,
    input  int                              stall_elem,
    input  int unsigned                     stall_cycles,
    input  int                              rerun_elem,
    input  amb_elem_t      [PROG_ELEMS-1:0] exp_prog,
    input  int unsigned                     exp_last,
    // Observations
    output int unsigned                     errors,
    output int unsigned                     start_count,
    output int unsigned                     abort_count,
    output int unsigned                     elem_count,
    output int unsigned                     rerun_count,
    output int unsigned                     max_gap,
    output int unsigned                     max_credit_latency,
    output int unsigned                     start_time,
    output int unsigned                     first_elem_time,
    output int unsigned                     done_time,
    output amb_mode_e                       start_mode,
    output logic                            start_diag,
    output amb_run_param_t                  start_param
);

  // MODEL STATE
  bit started;
  bit done;
  bit fail;
  bit stalled;
  bit taken_pulse;
  bit rerun_pulse;
  bit next_valid;
  amb_elem_t next_elem;
  bit next_last;
  int unsigned next_index;
  bit cur_valid;
  bit cur_last;
  int unsigned cur_index;
  int unsigned cur_left;
  int unsigned expect_index;
  int unsigned stall_left;
  bit stall_used;
  bit rerun_used;
  int unsigned abort_delay;
  bit aborting;
  bit any_elem_done;
  int unsigned idle_run;
  bit credit_owed;
  int unsigned taken_time;

  task automatic complain(input string what);
    errors++;
    $display("ERROR collar %0d at %0d: %s", ID, now, what);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started = 0;
      done = 0;
      fail = 0;
      stalled = 0;
      next_valid = 0;
      cur_valid = 0;
      aborting = 0;
      credit_owed = 0;
      errors = 0;
      start_count = 0;
      abort_count = 0;
      elem_count = 0;
      rerun_count = 0;
      max_gap = 0;
      max_credit_latency = 0;
      start_time = 0;
      first_elem_time = 0;
      done_time = 0;
      start_mode = MODE_FUNC;
      start_diag = 0;
      start_param = '0;
      rsp <= '0;
    end else begin
      bit next_was_valid;
      taken_pulse = 0;
      rerun_pulse = 0;

      // Start
      if (cmd.start) begin
        if (cmd.mode == MODE_FUNC) complain("start in functional mode");
        if (cmd.elem_valid) complain("element in the start cycle");
        started = 1;
        done = 0;
        fail = 0;
        stalled = 0;
        next_valid = 0;
        cur_valid = 0;
        aborting = 0;
        expect_index = 0;
        stall_left = 0;
        stall_used = 0;
        rerun_used = 0;
        any_elem_done = 0;
        idle_run = 0;
        credit_owed = 0;
        elem_count = 0;
        max_gap = 0;
        max_credit_latency = 0;
        start_count++;
        start_time  = now;
        start_mode  = cmd.mode;
        start_diag  = cmd.diag;
        start_param = cmd.param;
      end

      // Commands in a run
      if (started && !cmd.start && (cmd.mode != start_mode || cmd.diag != start_diag
                                    || cmd.param != start_param) && !done) begin
        complain("mode, diag or parameters changed during the run");
      end

      if (cmd.abort_run) begin
        abort_count++;
        if (!started) complain("abort before any start");
        aborting = 1;
        abort_delay = 2;
      end

      next_was_valid = next_valid;
      if (cmd.elem_valid && !cmd.start) begin
        if (!started) complain("element before start");
        else if (aborting || done) complain("element after abort or done");
        else if (next_valid) complain("element without a credit (next register full)");
        else begin
          if (expect_index > exp_last)
            complain($sformatf("element %0d past the end", expect_index));
          else if (cmd.elem != exp_prog[expect_index]) begin
            complain($sformatf(
                     "element %0d descriptor %h, expected %h",
                     expect_index,
                     cmd.elem,
                     exp_prog[expect_index]
                     ));
          end
          if (cmd.elem_last != (expect_index == exp_last)) complain("elem_last wrong");
          if (elem_count == 0 || expect_index == 0) first_elem_time = now;
          if (credit_owed && now - taken_time > max_credit_latency) begin
            max_credit_latency = now - taken_time;
          end
          credit_owed = 0;
          next_valid  = 1;
          next_elem   = cmd.elem;
          next_last   = cmd.elem_last;
          next_index  = expect_index;
          expect_index++;
          elem_count++;
        end
      end

      // Abort ends at an operation boundary a little later
      if (aborting && !done) begin
        if (abort_delay == 0) begin
          cur_valid = 0;
          next_valid = 0;
          next_was_valid = 0;
          done = 1;
          stalled = 0;
          done_time = now;
        end else begin
          abort_delay--;
        end
      end

      // Execute the current element
      if (started && !done && !aborting && cur_valid) begin
        if (stall_left != 0) begin
          stall_left--;
          stalled = (stall_left != 0);
        end else if (int'(cur_index) == stall_elem && !stall_used && stall_cycles != 0) begin
          stall_used = 1;
          stall_left = stall_cycles;
          stalled = 1;
        end else if (int'(cur_index) == hang_elem) begin
          // never ends
        end else begin
          cur_left--;
          if (cur_left == 0) begin
            cur_valid = 0;
            any_elem_done = 1;
            if (cur_last) begin
              done = 1;
              done_time = now;
            end
          end
        end
      end

      // Diagnostic rerun, only with no element in flight
      if (started && !done && !aborting && cur_valid && !rerun_used && rerun_elem >= 0
          && int'(cur_index) == rerun_elem && (next_was_valid || cur_last) && stall_left == 0) begin
        rerun_used  = 1;
        rerun_pulse = 1;
        rerun_count++;
        cur_valid = 0;
        next_valid = 0;
        next_was_valid = 0;
        expect_index = 0;
        any_elem_done = 0;
        credit_owed = 0;
      end

      // Next descriptor moves to current
      if (started && !done && !aborting && !cur_valid && next_was_valid) begin
        if (any_elem_done && idle_run > max_gap) max_gap = idle_run;
        idle_run = 0;
        cur_valid = 1;
        cur_index = next_index;
        cur_last = next_last;
        cur_left = depth * (int'(next_elem.last_op) + 1);
        next_valid = 0;
        taken_pulse = 1;
        credit_owed = 1;
        taken_time = now;
        if (int'(cur_index) == fail_elem) fail = 1;
      end else if (started && !done && !aborting && !cur_valid && any_elem_done) begin
        idle_run++;
      end

      rsp <= '0;
      rsp.elem_taken <= taken_pulse;
      rsp.done <= done;
      rsp.fail <= fail;
      rsp.busy <= started && !done;
      rsp.stalled <= stalled;
      rsp.rerun <= rerun_pulse;
      rsp.ready_for_start <= !started || done;
    end
  end

endmodule
