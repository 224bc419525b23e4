// Test scheduler: group widths, first-fit slot allocation under the toggle budget, timeouts and key-on.
module amb_scheduler
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(0),
    localparam int unsigned N = int'(CFG.num_collars)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            fuse_done,
    input  logic                                            keyon_req,
    // Commands and configuration
    input  amb_run_cfg_t                                    run_cfg,
    input  logic                                            cmd_run,
    input  logic                                            cmd_abort,
    input  logic                                            cmd_keyon,
    input  logic         [ USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base,
    input  logic         [ USER_PROGS-1:0][ ELEM_IDX_W-1:0] prog_last,
    input  logic                                            prog_wr_en,
    input  logic         [STORE_IDX_W-1:0]                  prog_wr_idx,
    input  logic                                            prog_wr_hi,
    input  logic         [           31:0]                  prog_wr_data,
    input  logic         [STORE_IDX_W-1:0]                  prog_rd_idx,
    output logic         [           31:0]                  prog_rd_lo,
    output logic         [           31:0]                  prog_rd_hi,
    // Status
    output logic                                            sched_busy,
    output logic                                            run_start,
    output logic                                            keyon_start,
    output amb_gstate_e  [ MAX_GROUPS-1:0]                  group_state,
    output logic         [ MAX_GROUPS-1:0][           31:0] group_cycles,
    output logic                                            run_done,
    output logic                                            run_pass,
    output logic         [MAX_COLLARS-1:0]                  collar_done,
    output logic         [MAX_COLLARS-1:0]                  collar_fail,
    output logic                                            keyon_active,
    output logic                                            keyon_done,
    output logic                                            keyon_pass,
    output logic         [           31:0]                  run_cycles,
    output logic         [           31:0]                  keyon_cycles,
    output logic                                            evt_timeout,
    output logic                                            evt_over_budget,
    output logic         [ MAX_GROUPS-1:0][   BUDGET_W-1:0] group_width,
    output logic                                            group_width_busy,
    // Collar links
    output amb_cmd_t     [          N-1:0]                  sched_cmd,
    input  amb_rsp_t     [          N-1:0]                  sched_rsp
);

  localparam int unsigned Slots = int'(CFG.num_slots);
  localparam int unsigned Groups = int'(CFG.num_groups);
  localparam int unsigned LinkStages = int'(CFG.link_stages);
  localparam amb_run_param_t KeyonParam = '{
      hammer_count: 16'd16,
      pause_cycles: 24'd1024,
      walk_base: '0
  };

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_WIDTH = 2'd1,
    PHASE_CHECK = 2'd2,
    PHASE_SCHED = 2'd3
  } phase_e;

  // STATE
  phase_e                                           phase_q;
  logic                                             keyon_run_q;
  logic                                             abort_q;
  logic                                             fuse_seen_q;
  logic                                             keyon_pending_q;
  logic                                             keyon_active_q;
  logic                                             keyon_done_q;
  logic                                             keyon_pass_q;
  logic                                             func_en_q;
  logic                                             run_done_q;
  logic                                             run_pass_q;
  logic           [           31:0]                 run_count_q;
  logic           [           31:0]                 run_cycles_q;
  logic           [           31:0]                 keyon_cycles_q;
  logic           [   BUDGET_W-1:0]                 budget_q;
  logic           [          N-1:0][ SLOT_ID_W-1:0] collar_slot_q;
  amb_mode_e      [          N-1:0]                 collar_mode_q;
  logic           [          N-1:0]                 collar_diag_q;
  logic           [MAX_COLLARS-1:0]                 collar_done_q;
  logic           [MAX_COLLARS-1:0]                 collar_fail_q;

  // SLOT SIGNALS
  logic           [      Slots-1:0]                 seq_launch;
  logic           [      Slots-1:0]                 seq_abort;
  logic           [      Slots-1:0]                 seq_release;
  logic           [  MAX_SLOTS-1:0]                 seq_running;
  logic           [  MAX_SLOTS-1:0]                 seq_finished;
  logic           [  MAX_SLOTS-1:0]                 seq_aborted;
  logic           [  MAX_SLOTS-1:0]                 seq_fail;
  logic           [  MAX_SLOTS-1:0]                 seq_stalled;
  logic           [  MAX_SLOTS-1:0][         N-1:0] seq_member;
  logic           [  MAX_SLOTS-1:0]                 seq_start;
  logic           [  MAX_SLOTS-1:0]                 seq_abort_run;
  logic           [  MAX_SLOTS-1:0][         N-1:0] seq_elem_valid;
  logic           [  MAX_SLOTS-1:0]                 seq_elem_last;
  amb_elem_t      [  MAX_SLOTS-1:0]                 seq_elem;
  logic           [      Slots-1:0]                 fetch_req;
  logic           [      Slots-1:0][ PROG_ID_W-1:0] fetch_prog;
  logic           [      Slots-1:0][ELEM_IDX_W-1:0] fetch_elem;
  logic           [      Slots-1:0]                 fetch_gnt;
  logic           [      Slots-1:0]                 fetch_valid;
  amb_elem_t                                        fetch_data;
  logic           [ ELEM_IDX_W-1:0]                 launch_last;
  logic           [          N-1:0]                 launch_member;

  // ACTIVE CONFIGURATION
  // A key-on run uses the default group of every collar and March C- in repaired mode.
  amb_group_cfg_t [ MAX_GROUPS-1:0]                 group_cfg;
  logic           [MAX_COLLARS-1:0][GROUP_ID_W-1:0] collar_group;
  amb_run_param_t                                   run_param;

  always_comb begin
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (keyon_run_q) begin
        group_cfg[g].enable = (g < Groups);
        group_cfg[g].prog = PROG_MARCH_CM;
        group_cfg[g].mode = MODE_REPAIRED;
        group_cfg[g].diag = 1'b0;
        group_cfg[g].timeout = '0;
      end else begin
        group_cfg[g] = run_cfg.group[g];
      end
    end
    collar_group = '0;
    for (int c = 0; c < N; c++) begin
      collar_group[c] = keyon_run_q ? CFG.shape[c].group : run_cfg.collar_group[c];
    end
    run_param = keyon_run_q ? KeyonParam : run_cfg.param;
  end

  // RUN START
  logic strap_hit;
  logic keyon_want;
  logic start_run;
  logic start_keyon;
  logic start_any;
  logic keyon_pending_next;
  logic keyon_active_next;
  logic abort_now;
  logic finish_now;
  logic [MAX_GROUPS-1:0] start_enable;

  assign strap_hit = fuse_done && !fuse_seen_q && keyon_req;
  assign keyon_want = keyon_pending_q || strap_hit;
  assign start_run = (phase_q == PHASE_IDLE) && !run_done_q && cmd_run;
  assign start_keyon = (phase_q == PHASE_IDLE) && !run_done_q && !cmd_run
      && (cmd_keyon || (fuse_done && keyon_want));
  assign start_any = start_run || start_keyon;
  assign keyon_pending_next = keyon_want && !start_keyon;
  assign keyon_active_next = start_keyon || (keyon_active_q && !(run_done_q && keyon_run_q));
  assign abort_now = (phase_q != PHASE_IDLE) && (cmd_abort || abort_q);

  always_comb begin
    for (int g = 0; g < MAX_GROUPS; g++) begin
      start_enable[g] = start_keyon ? (g < Groups) : run_cfg.group[g].enable;
    end
  end

  // GROUP TABLE AND SLOTS
  logic any_pending;
  logic run_clean;
  logic widths_done;
  logic choice_valid;
  logic launch_fire;
  logic [GROUP_ID_W-1:0] launch_group;
  logic [SLOT_ID_W-1:0] launch_slot;
  logic retire_any;
  logic [SLOT_ID_W-1:0] retire_slot;
  logic [GROUP_ID_W-1:0] retire_group;
  amb_gstate_e retire_state;
  logic [31:0] retire_cycles;
  logic [MAX_SLOTS-1:0] slot_busy;
  logic [MAX_SLOTS-1:0][GROUP_ID_W-1:0] slot_group;
  logic [MAX_GROUPS-1:0][TIMEOUT_W-1:0] group_timeout;

  amb_sched_groups #(
      .CFG(CFG)
  ) u_groups (
      .clk(clk),
      .rst_n(rst_n),
      .start_any(start_any),
      .start_enable(start_enable),
      .width_phase(phase_q == PHASE_WIDTH),
      .check_phase(phase_q == PHASE_CHECK),
      .abort_now(abort_now),
      .budget(budget_q),
      .collar_group(collar_group),
      .widths_done(widths_done),
      .any_pending(any_pending),
      .run_clean(run_clean),
      .evt_over_budget(evt_over_budget),
      .launch_fire(launch_fire),
      .launch_group(launch_group),
      .launch_slot(launch_slot),
      .retire_any(retire_any),
      .retire_group(retire_group),
      .retire_state(retire_state),
      .retire_cycles(retire_cycles),
      .slot_busy(slot_busy),
      .slot_group(slot_group),
      .group_state(group_state),
      .group_width(group_width),
      .group_cycles(group_cycles)
  );

  // FIRST-FIT START, RETIRE AND TIMEOUT
  always_comb begin
    for (int g = 0; g < MAX_GROUPS; g++) group_timeout[g] = group_cfg[g].timeout;
  end

  amb_sched_start #(
      .CFG(CFG)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .start_any(start_any),
      .start_budget(start_keyon ? CFG.toggle_budget : run_cfg.toggle_budget),
      .budget(budget_q),
      .sched_phase(phase_q == PHASE_SCHED),
      .abort_now(abort_now),
      .cmd_abort(cmd_abort),
      .group_state(group_state),
      .group_width(group_width),
      .group_timeout(group_timeout),
      .choice_valid(choice_valid),
      .launch_fire(launch_fire),
      .launch_group(launch_group),
      .launch_slot(launch_slot),
      .retire_any(retire_any),
      .retire_slot(retire_slot),
      .retire_group(retire_group),
      .retire_state(retire_state),
      .retire_cycles(retire_cycles),
      .slot_busy(slot_busy),
      .slot_group(slot_group),
      .evt_timeout(evt_timeout),
      .seq_launch(seq_launch),
      .seq_release(seq_release),
      .seq_abort(seq_abort),
      .seq_running(seq_running),
      .seq_finished(seq_finished),
      .seq_aborted(seq_aborted),
      .seq_fail(seq_fail),
      .seq_stalled(seq_stalled)
  );

  // Members of the group being started
  always_comb begin
    for (int c = 0; c < N; c++) launch_member[c] = (collar_group[c] == launch_group);
  end

  // RUN END
  assign finish_now = (phase_q == PHASE_SCHED) && !any_pending && !(|slot_busy) && !choice_valid;

  // RUN CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      keyon_run_q <= 1'b0;
      abort_q <= 1'b0;
      fuse_seen_q <= 1'b0;
      keyon_pending_q <= 1'b0;
      keyon_active_q <= 1'b0;
      keyon_done_q <= 1'b0;
      keyon_pass_q <= 1'b0;
      func_en_q <= 1'b0;
      run_done_q <= 1'b0;
      run_pass_q <= 1'b0;
      run_count_q <= '0;
      run_cycles_q <= '0;
      keyon_cycles_q <= '0;
      budget_q <= '0;
    end else begin
      fuse_seen_q <= fuse_seen_q || fuse_done;
      keyon_pending_q <= keyon_pending_next;
      keyon_active_q <= keyon_active_next;
      func_en_q <= fuse_done && !keyon_pending_next && !keyon_active_next;
      run_done_q <= 1'b0;
      if (phase_q != PHASE_IDLE) run_count_q <= run_count_q + 1'b1;
      if (abort_now) abort_q <= 1'b1;

      case (phase_q)
        PHASE_IDLE: begin
          if (start_any) begin
            phase_q <= PHASE_WIDTH;
            keyon_run_q <= start_keyon;
            abort_q <= 1'b0;
            run_count_q <= 32'd1;
            budget_q <= start_keyon ? CFG.toggle_budget : run_cfg.toggle_budget;
            if (start_keyon) begin
              keyon_done_q <= 1'b0;
              keyon_pass_q <= 1'b0;
            end
          end
        end
        PHASE_WIDTH: if (widths_done) phase_q <= PHASE_CHECK;
        PHASE_CHECK: phase_q <= PHASE_SCHED;
        default: begin
          if (finish_now) begin
            phase_q <= PHASE_IDLE;
            run_done_q <= 1'b1;
            run_pass_q <= run_clean;
          end
        end
      endcase

      // Every result of the run is set in the cycle of the done pulse
      if (run_done_q) begin
        if (keyon_run_q) begin
          keyon_done_q   <= 1'b1;
          keyon_pass_q   <= run_pass_q;
          keyon_cycles_q <= run_count_q + 1'b1;
        end else begin
          run_cycles_q <= run_count_q + 1'b1;
        end
      end
    end
  end

  // COLLAR ROUTING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_slot_q <= '0;
      collar_mode_q <= {N{MODE_FUNC}};
      collar_diag_q <= '0;
      collar_done_q <= '0;
      collar_fail_q <= '0;
    end else begin
      if (start_any) begin
        collar_done_q <= '0;
        collar_fail_q <= '0;
      end
      for (int c = 0; c < N; c++) begin
        if (retire_any && seq_member[retire_slot][c]) begin
          collar_mode_q[c] <= MODE_FUNC;
          collar_diag_q[c] <= 1'b0;
          collar_done_q[c] <= sched_rsp[c].done;
          collar_fail_q[c] <= sched_rsp[c].fail;
        end
        if (launch_fire && launch_member[c]) begin
          collar_slot_q[c] <= launch_slot;
          collar_mode_q[c] <= group_cfg[launch_group].mode;
          collar_diag_q[c] <= group_cfg[launch_group].diag;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N; c++) begin
      sched_cmd[c] = '0;
      sched_cmd[c].mode = collar_mode_q[c];
      sched_cmd[c].func_en = func_en_q;
      sched_cmd[c].diag = collar_diag_q[c];
      sched_cmd[c].start = seq_start[collar_slot_q[c]] && seq_member[collar_slot_q[c]][c];
      sched_cmd[c].abort_run = seq_abort_run[collar_slot_q[c]] && seq_member[collar_slot_q[c]][c];
      sched_cmd[c].elem_valid = seq_elem_valid[collar_slot_q[c]][c];
      sched_cmd[c].elem_last = seq_elem_last[collar_slot_q[c]];
      sched_cmd[c].elem = seq_elem[collar_slot_q[c]];
      sched_cmd[c].param = run_param;
    end
  end

  // SEQUENCER SLOTS
  for (genvar s = 0; s < MAX_SLOTS; s++) begin : g_slot
    if (s < Slots) begin : g_used
      amb_march_seq #(
          .NUM_COLLARS(N),
          .LINK_STAGES(LinkStages)
      ) u_seq (
          .clk(clk),
          .rst_n(rst_n),
          .launch(seq_launch[s]),
          .launch_member(launch_member),
          .launch_prog(group_cfg[launch_group].prog),
          .launch_last(launch_last),
          .abort_group(seq_abort[s]),
          .release_slot(seq_release[s]),
          .running(seq_running[s]),
          .finished(seq_finished[s]),
          .aborted(seq_aborted[s]),
          .group_fail(seq_fail[s]),
          .any_stalled(seq_stalled[s]),
          .member(seq_member[s]),
          .cmd_start(seq_start[s]),
          .cmd_abort(seq_abort_run[s]),
          .cmd_elem_valid(seq_elem_valid[s]),
          .cmd_elem_last(seq_elem_last[s]),
          .cmd_elem(seq_elem[s]),
          .rsp(sched_rsp),
          .fetch_req(fetch_req[s]),
          .fetch_prog(fetch_prog[s]),
          .fetch_elem(fetch_elem[s]),
          .fetch_gnt(fetch_gnt[s]),
          .fetch_valid(fetch_valid[s]),
          .fetch_data(fetch_data)
      );
    end else begin : g_unused
      assign seq_running[s] = 1'b0;
      assign seq_finished[s] = 1'b0;
      assign seq_aborted[s] = 1'b0;
      assign seq_fail[s] = 1'b0;
      assign seq_stalled[s] = 1'b0;
      assign seq_member[s] = '0;
      assign seq_start[s] = 1'b0;
      assign seq_abort_run[s] = 1'b0;
      assign seq_elem_valid[s] = '0;
      assign seq_elem_last[s] = 1'b0;
      assign seq_elem[s] = '0;
    end
  end

  // PROGRAM STORE
  amb_prog_store #(
      .NUM_SLOTS(Slots)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .prog_wr_en(prog_wr_en),
      .prog_wr_idx(prog_wr_idx),
      .prog_wr_hi(prog_wr_hi),
      .prog_wr_data(prog_wr_data),
      .prog_rd_idx(prog_rd_idx),
      .prog_rd_lo(prog_rd_lo),
      .prog_rd_hi(prog_rd_hi),
      .prog_base(prog_base),
      .prog_last(prog_last),
      .info_prog(group_cfg[launch_group].prog),
      .info_last(launch_last),
      .fetch_req(fetch_req),
      .fetch_prog(fetch_prog),
      .fetch_elem(fetch_elem),
      .fetch_gnt(fetch_gnt),
      .fetch_valid(fetch_valid),
      .fetch_data(fetch_data)
  );

  // OUTPUTS
  // A key-on test that waits behind a RUN keeps the command path busy between the two
  assign sched_busy = (phase_q != PHASE_IDLE) || run_done_q || keyon_pending_q;
  assign run_start = start_any;
  assign keyon_start = start_keyon;
  assign run_done = run_done_q;
  assign run_pass = run_pass_q;
  assign collar_done = collar_done_q;
  assign collar_fail = collar_fail_q;
  assign keyon_active = keyon_active_q;
  assign keyon_done = keyon_done_q;
  assign keyon_pass = keyon_pass_q;
  assign run_cycles = run_cycles_q;
  assign keyon_cycles = keyon_cycles_q;

  // The widths are partial from the start until the last chunk is added
  assign group_width_busy = start_any || (phase_q == PHASE_WIDTH);

  // ASSERTIONS
  initial begin
    assert (cfg_ok(CFG))
    else $fatal(1, "amb_scheduler: configuration out of range");
  end

  assert property (@(posedge clk) disable iff (!rst_n) sched_busy |-> !cmd_run && !cmd_keyon)
  else $error("amb_scheduler: command accepted while busy");

  assert property (@(posedge clk) disable iff (!rst_n) keyon_active_q |-> !func_en_q)
  else $error("amb_scheduler: functional traffic enabled during key-on");

  assert property (@(posedge clk) disable iff (!rst_n) !fuse_done |=> !func_en_q)
  else $error("amb_scheduler: functional traffic enabled during a fuse load");

endmodule
