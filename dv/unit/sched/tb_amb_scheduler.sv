// Unit testbench of the scheduler, the March sequencer slots and the program store.
module tb_amb_scheduler;
  import amb_pkg::*;

  // BUILD 99 is the testbench's own twelve-collar configuration, and BUILD 98 the same with
  // four link stages.
  parameter int unsigned BUILD = 99;

  function automatic amb_cfg_t tb_cfg();
    amb_cfg_t c;
    c = cfg_base(12);
    c.num_slots = 4'd3;
    c.num_groups = 4'd6;
    c.shape[0] = make_shape(256, 32, PORT_SP, 4, 1, 0, 0, 0, BIRA_NONE, 0);
    c.shape[1] = make_shape(64, 32, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
    c.shape[2] = make_shape(512, 62, PORT_SP, 4, 2, 2, 2, 0, BIRA_ESP, 1);
    c.shape[3] = make_shape(128, 16, PORT_1R1W, 2, 1, 0, 0, 0, BIRA_NONE, 1);
    c.shape[4] = make_shape(256, 40, PORT_SP, 4, 1, 0, 0, 0, BIRA_NONE, 2);
    c.shape[5] = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 2);
    c.shape[6] = make_shape(128, 72, PORT_SP, 2, 2, 1, 4, 0, BIRA_RM, 3);
    c.shape[7] = make_shape(64, 24, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 3);
    c.shape[8] = make_shape(256, 48, PORT_SP, 4, 1, 0, 0, 0, BIRA_NONE, 4);
    c.shape[9] = make_shape(64, 16, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 4);
    c.shape[10] = make_shape(128, 32, PORT_SP, 2, 1, 0, 0, 0, BIRA_NONE, 5);
    c.shape[11] = make_shape(64, 56, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 5);
    c.toggle_budget = 16'd200;
    return c;
  endfunction

  function automatic amb_cfg_t tb_cfg_long_link();
    amb_cfg_t c;
    c = tb_cfg();
    c.link_stages = 3'd4;
    return c;
  endfunction

  localparam amb_cfg_t CFG = (BUILD == 99) ? tb_cfg() : (BUILD == 98) ? tb_cfg_long_link()
      : amb_build(
      BUILD
  );
  localparam bit OwnCfg = (BUILD == 98) || (BUILD == 99);
  localparam int unsigned N = int'(CFG.num_collars);
  localparam int unsigned LS = int'(CFG.link_stages);
  localparam int unsigned SLOTS = int'(CFG.num_slots);

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int unsigned now;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  task automatic complain(input string what);
    errors++;
    $display("ERROR at %0d: %s", now, what);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  // CYCLE WATCHDOG
  // A whole pass takes well under 400,000 cycles on every configuration, while the summed
  // wait limits of the tests come to about five million. A run that still goes at the limit
  // has stopped making progress, so it fails here rather than on a wall-clock limit.
  localparam int unsigned WatchdogCycles = 2_000_000;
  int unsigned total_cycles = 0;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles == WatchdogCycles) begin
      $display("ERROR: watchdog, %0d cycles without reaching the end", WatchdogCycles);
      $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // DEVICE UNDER TEST
  logic fuse_done;
  logic keyon_req;
  amb_run_cfg_t run_cfg;
  logic cmd_run;
  logic cmd_abort;
  logic cmd_keyon;
  logic [USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base;
  logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] prog_last;
  logic prog_wr_en;
  logic [STORE_IDX_W-1:0] prog_wr_idx;
  logic prog_wr_hi;
  logic [31:0] prog_wr_data;
  logic [STORE_IDX_W-1:0] prog_rd_idx;
  logic [31:0] prog_rd_lo;
  logic [31:0] prog_rd_hi;
  logic sched_busy;
  amb_gstate_e [MAX_GROUPS-1:0] group_state;
  logic [MAX_GROUPS-1:0][31:0] group_cycles;
  logic run_done;
  logic run_pass;
  logic [MAX_COLLARS-1:0] collar_done;
  logic [MAX_COLLARS-1:0] collar_fail;
  logic keyon_active;
  logic keyon_done;
  logic keyon_pass;
  logic [31:0] run_cycles;
  logic [31:0] keyon_cycles;
  logic evt_timeout;
  logic evt_over_budget;
  amb_cmd_t [N-1:0] sched_cmd;
  amb_rsp_t [N-1:0] sched_rsp;

  amb_scheduler #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fuse_done(fuse_done),
      .keyon_req(keyon_req),
      .run_cfg(run_cfg),
      .cmd_run(cmd_run),
      .cmd_abort(cmd_abort),
      .cmd_keyon(cmd_keyon),
      .prog_base(prog_base),
      .prog_last(prog_last),
      .prog_wr_en(prog_wr_en),
      .prog_wr_idx(prog_wr_idx),
      .prog_wr_hi(prog_wr_hi),
      .prog_wr_data(prog_wr_data),
      .prog_rd_idx(prog_rd_idx),
      .prog_rd_lo(prog_rd_lo),
      .prog_rd_hi(prog_rd_hi),
      .sched_busy(sched_busy),
      .group_state(group_state),
      .group_cycles(group_cycles),
      .run_done(run_done),
      .run_pass(run_pass),
      .collar_done(collar_done),
      .collar_fail(collar_fail),
      .keyon_active(keyon_active),
      .keyon_done(keyon_done),
      .keyon_pass(keyon_pass),
      .run_cycles(run_cycles),
      .keyon_cycles(keyon_cycles),
      .evt_timeout(evt_timeout),
      .evt_over_budget(evt_over_budget),
      .sched_cmd(sched_cmd),
      .sched_rsp(sched_rsp)
  );

  // LINK STAGES
  amb_cmd_t [N-1:0] cmd_pipe[LS+1];
  amb_rsp_t [N-1:0] rsp_pipe[LS+1];
  amb_cmd_t [N-1:0] collar_cmd;
  amb_rsp_t [N-1:0] collar_rsp;

  assign cmd_pipe[0] = sched_cmd;
  assign collar_cmd  = cmd_pipe[LS];
  assign rsp_pipe[0] = collar_rsp;
  assign sched_rsp   = rsp_pipe[LS];

  for (genvar s = 0; s < LS; s++) begin : g_link
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_pipe[s+1] <= '0;
        rsp_pipe[s+1] <= '0;
      end else begin
        cmd_pipe[s+1] <= cmd_pipe[s];
        rsp_pipe[s+1] <= rsp_pipe[s];
      end
    end
  end

  // COLLAR MODELS
  int unsigned depth[N];
  int fail_elem[N];
  int hang_elem[N];
  int stall_elem[N];
  int unsigned stall_cycles[N];
  int rerun_elem[N];
  amb_elem_t [PROG_ELEMS-1:0] exp_prog[N];
  int unsigned exp_last[N];
  int unsigned m_errors[N];
  int unsigned m_starts[N];
  int unsigned m_aborts[N];
  int unsigned m_elems[N];
  int unsigned m_reruns[N];
  int unsigned m_gap[N];
  int unsigned m_credit[N];
  int unsigned m_start_time[N];
  int unsigned m_first_time[N];
  int unsigned m_done_time[N];
  amb_mode_e m_mode[N];
  logic m_diag[N];
  amb_run_param_t m_param[N];

  for (genvar c = 0; c < N; c++) begin : g_collar
    amb_sched_tb_collar #(
        .ID(c)
    ) u_model (
        .clk(clk),
        .rst_n(rst_n),
        .now(now),
        .cmd(collar_cmd[c]),
        .rsp(collar_rsp[c]),
        .depth(depth[c]),
        .fail_elem(fail_elem[c]),
        .hang_elem(hang_elem[c]),
        .stall_elem(stall_elem[c]),
        .stall_cycles(stall_cycles[c]),
        .rerun_elem(rerun_elem[c]),
        .exp_prog(exp_prog[c]),
        .exp_last(exp_last[c]),
        .errors(m_errors[c]),
        .start_count(m_starts[c]),
        .abort_count(m_aborts[c]),
        .elem_count(m_elems[c]),
        .rerun_count(m_reruns[c]),
        .max_gap(m_gap[c]),
        .max_credit_latency(m_credit[c]),
        .start_time(m_start_time[c]),
        .first_elem_time(m_first_time[c]),
        .done_time(m_done_time[c]),
        .start_mode(m_mode[c]),
        .start_diag(m_diag[c]),
        .start_param(m_param[c])
    );
  end

  // REFERENCE PROGRAMS
  // Written from the program definitions, independently of the store's tables.
  function automatic amb_elem_t ref_elem(input amb_order_e order, input amb_bg_e bg,
                                         input string ops);
    amb_elem_t e;
    e = '0;
    e.order = order;
    e.bg = bg;
    e.amode = AMODE_BINARY;
    e.last_op = OP_IDX_W'(ops.len() / 2 - 1);
    for (int k = 0; k < ops.len() / 2; k++) begin
      e.ops[k].kind = (ops[2*k] == "r") ? OP_READ : OP_WRITE;
      e.ops[k].pol  = (ops[2*k+1] == "1");
    end
    return e;
  endfunction

  // Testbench copy of the loadable store, as written through the register port
  logic [31:0] store_lo[STORE_ELEMS];
  logic [31:0] store_hi[STORE_ELEMS];

  task automatic ref_program(input int prog, output amb_elem_t [PROG_ELEMS-1:0] p,
                             output int unsigned last);
    p = '0;
    case (prog)
      1: begin
        p[0] = ref_elem(ORDER_EITHER, BG_SOLID, "w0");
        p[1] = ref_elem(ORDER_UP, BG_SOLID, "r0w1r1");
        p[2] = ref_elem(ORDER_UP, BG_SOLID, "r1w0r0");
        p[3] = ref_elem(ORDER_DOWN, BG_SOLID, "r0w1r1");
        p[4] = ref_elem(ORDER_DOWN, BG_SOLID, "r1w0r0");
        p[5] = ref_elem(ORDER_EITHER, BG_SOLID, "r0");
        last = 5;
      end
      2: begin
        p[0] = ref_elem(ORDER_EITHER, BG_CHECKER, "w0");
        p[1] = ref_elem(ORDER_EITHER, BG_CHECKER, "r0");
        p[2] = ref_elem(ORDER_EITHER, BG_CHECKER, "w1");
        p[3] = ref_elem(ORDER_EITHER, BG_CHECKER, "r1");
        last = 3;
      end
      8, 9, 10, 11: begin
        for (int e = 0; e <= int'(prog_last[prog-8]); e++) begin
          int unsigned entry;
          entry = (int'(prog_base[prog-8]) + e) % STORE_ELEMS;
          p[e]  = elem_from_regs(store_lo[entry], store_hi[entry]);
        end
        last = prog_last[prog-8];
      end
      default: begin
        p[0] = ref_elem(ORDER_EITHER, BG_SOLID, "w0");
        p[1] = ref_elem(ORDER_UP, BG_SOLID, "r0w1");
        p[2] = ref_elem(ORDER_UP, BG_SOLID, "r1w0");
        p[3] = ref_elem(ORDER_DOWN, BG_SOLID, "r0w1");
        p[4] = ref_elem(ORDER_DOWN, BG_SOLID, "r1w0");
        p[5] = ref_elem(ORDER_EITHER, BG_SOLID, "r0");
        last = 5;
      end
    endcase
  endtask

  // GROUP WIDTHS
  int unsigned io_w[N];
  int unsigned tb_width[MAX_GROUPS];
  int unsigned tb_budget;
  int tb_group_of[N];

  initial begin
    for (int c = 0; c < N; c++)
    io_w[c] = int'(CFG.shape[c].data_bits) + int'(CFG.shape[c].spare_cols);
  end

  function automatic void compute_widths();
    for (int g = 0; g < MAX_GROUPS; g++) tb_width[g] = 0;
    for (int c = 0; c < N; c++) tb_width[tb_group_of[c]] += io_w[c];
  endfunction

  // FIRST-FIT MONITOR
  // A launch is wrong if a lower-numbered pending group fitted the free budget of each of the
  // last three cycles. A free slot and a fitting pending group may not coexist for long.
  amb_gstate_e prev_state[MAX_GROUPS];
  int unsigned used_hist[3];
  int launch_order[$];
  int unsigned idle_fit_run;
  int unsigned max_used;
  bit monitor_on;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      int unsigned used;
      int unsigned running;
      int unsigned worst_used;
      bit fit_waiting;
      bit launched;
      launched = 0;
      used = 0;
      running = 0;
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (group_state[g] == GSTATE_RUNNING) begin
          used += tb_width[g];
          running++;
        end
      end
      if (used > tb_budget)
        complain($sformatf("running width %0d over budget %0d", used, tb_budget));
      if (used > max_used) max_used = used;
      if (running > SLOTS) complain("more running groups than slots");
      worst_used = used_hist[0];
      if (used_hist[1] > worst_used) worst_used = used_hist[1];
      if (used_hist[2] > worst_used) worst_used = used_hist[2];
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (prev_state[g] == GSTATE_PENDING && group_state[g] == GSTATE_RUNNING) begin
          launch_order.push_back(g);
          launched = 1;
          for (int h = 0; h < g; h++) begin
            if (group_state[h] == GSTATE_PENDING && tb_width[h] + worst_used <= tb_budget) begin
              complain($sformatf("group %0d started while group %0d fitted", g, h));
            end
          end
        end
        if (prev_state[g] != GSTATE_SKIPPED && group_state[g] == GSTATE_SKIPPED
            && tb_width[g] <= tb_budget) begin
          complain($sformatf("group %0d skipped though it fits the budget", g));
        end
      end
      fit_waiting = 0;
      if (running < SLOTS) begin
        for (int g = 0; g < MAX_GROUPS; g++) begin
          if (group_state[g] == GSTATE_PENDING && tb_width[g] + used <= tb_budget
              && tb_width[g] != 0) begin
            fit_waiting = 1;
          end
        end
      end
      idle_fit_run = (fit_waiting && !launched) ? idle_fit_run + 1 : 0;
      if (idle_fit_run == 12) complain("a slot stayed free while a pending group fitted");
      used_hist[2] = used_hist[1];
      used_hist[1] = used_hist[0];
      used_hist[0] = used;
    end
    for (int g = 0; g < MAX_GROUPS; g++) prev_state[g] = group_state[g];
  end

  // EVENT COUNTERS AND FUNCTIONAL ENABLE
  int unsigned timeout_events;
  int unsigned over_budget_events;
  int unsigned run_done_events;
  int unsigned run_done_time;
  bit func_en_expect_low;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_timeout) timeout_events++;
      if (evt_over_budget) over_budget_events++;
      if (run_done) run_done_events++;
      for (int c = 0; c < N; c++) begin
        if (func_en_expect_low && sched_cmd[c].func_en)
          complain($sformatf("func_en high on collar %0d", c));
      end
    end
  end

  // STIMULUS HELPERS
  task automatic clear_behaviour();
    for (int c = 0; c < N; c++) begin
      depth[c] = int'(CFG.shape[c].words);
      fail_elem[c] = -1;
      hang_elem[c] = -1;
      stall_elem[c] = -1;
      stall_cycles[c] = 0;
      rerun_elem[c] = -1;
    end
  endtask

  task automatic default_run_cfg(input int unsigned budget);
    run_cfg = '0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      run_cfg.group[g].enable = (g < int'(CFG.num_groups));
      run_cfg.group[g].prog = PROG_MARCH_CM;
      run_cfg.group[g].mode = MODE_REPAIRED;
      run_cfg.group[g].diag = 1'b0;
      run_cfg.group[g].timeout = '0;
    end
    for (int c = 0; c < N; c++) run_cfg.collar_group[c] = CFG.shape[c].group;
    run_cfg.toggle_budget = BUDGET_W'(budget);
    run_cfg.param.hammer_count = 16'd16;
    run_cfg.param.pause_cycles = 24'd1024;
    run_cfg.param.walk_base = '0;
  endtask

  task automatic load_expectations(input bit keyon);
    for (int c = 0; c < N; c++) begin
      int g;
      g = keyon ? int'(CFG.shape[c].group) : int'(run_cfg.collar_group[c]);
      tb_group_of[c] = g;
      ref_program(keyon ? 0 : int'(run_cfg.group[g].prog), exp_prog[c], exp_last[c]);
    end
    compute_widths();
    tb_budget = keyon ? int'(CFG.toggle_budget) : int'(run_cfg.toggle_budget);
    launch_order = {};
    used_hist = '{0, 0, 0};
    idle_fit_run = 0;
    max_used = 0;
  endtask

  int unsigned starts_before  [N];
  int unsigned aborts_before  [N];
  int unsigned run_start_time;

  task automatic issue_run();
    load_expectations(0);
    for (int c = 0; c < N; c++) begin
      starts_before[c] = m_starts[c];
      aborts_before[c] = m_aborts[c];
    end
    @(negedge clk);
    if (sched_busy) complain("run issued while busy");
    cmd_run = 1'b1;
    run_start_time = now;
    @(negedge clk);
    cmd_run = 1'b0;
  endtask

  task automatic wait_run_done(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!run_done && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!run_done) complain("run did not finish");
    run_done_time = now;
    // The results and the cycle counts are set in the cycle of the done pulse
    @(negedge clk);
  endtask

  // Expected group state from the specification: skipped if wider than the budget, timeout
  // if a collar hangs under a timeout, fail if a collar fails, idle if empty or disabled.
  function automatic amb_gstate_e expected_state(input int g, input bit keyon);
    bit enabled;
    bit any_collar;
    bit any_fail;
    bit any_hang;
    enabled = keyon ? (g < int'(CFG.num_groups)) : bit'(run_cfg.group[g].enable);
    any_collar = 0;
    any_fail = 0;
    any_hang = 0;
    for (int c = 0; c < N; c++) begin
      if (tb_group_of[c] == g) begin
        any_collar = 1;
        if (fail_elem[c] >= 0 && fail_elem[c] <= int'(exp_last[c])) any_fail = 1;
        if (hang_elem[c] >= 0 && hang_elem[c] <= int'(exp_last[c])) any_hang = 1;
      end
    end
    if (!enabled || !any_collar) return GSTATE_IDLE;
    if (tb_width[g] > tb_budget) return GSTATE_SKIPPED;
    if (any_hang) return GSTATE_TIMEOUT;
    if (any_fail) return GSTATE_FAIL;
    return GSTATE_PASS;
  endfunction

  task automatic check_run_result(input string name, input bit keyon);
    bit pass_expect;
    pass_expect = 1;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      amb_gstate_e want;
      want = expected_state(g, keyon);
      if (want inside {GSTATE_SKIPPED, GSTATE_TIMEOUT, GSTATE_FAIL}) pass_expect = 0;
      if (group_state[g] != want) begin
        complain($sformatf(
                 "%s: group %0d state %s, expected %s", name, g, group_state[g].name(), want.name()
                 ));
      end
    end
    if (run_pass != pass_expect) complain($sformatf("%s: run_pass %0b", name, run_pass));
    for (int c = 0; c < N; c++) begin
      amb_gstate_e gs;
      bit ran;
      gs  = expected_state(tb_group_of[c], keyon);
      ran = gs inside {GSTATE_PASS, GSTATE_FAIL, GSTATE_TIMEOUT};
      if (m_starts[c] != starts_before[c] + (ran ? 1 : 0)) begin
        complain($sformatf(
                 "%s: collar %0d started %0d times", name, c, m_starts[c] - starts_before[c]));
      end
      if (collar_done[c] != ran)
        complain($sformatf("%s: collar_done[%0d] = %0b", name, c, collar_done[c]));
      if (collar_fail[c] != (ran && fail_elem[c] >= 0 && gs != GSTATE_TIMEOUT)) begin
        complain($sformatf("%s: collar_fail[%0d] = %0b", name, c, collar_fail[c]));
      end
      if (ran && gs != GSTATE_TIMEOUT && m_gap[c] > 6) begin
        complain($sformatf("%s: collar %0d idled %0d cycles between elements", name, c, m_gap[c]));
      end
      if (ran && !keyon && m_mode[c] != run_cfg.group[tb_group_of[c]].mode)
        complain("mode at start");
      if (ran && !keyon && m_diag[c] != run_cfg.group[tb_group_of[c]].diag)
        complain("diag at start");
      if (ran && !keyon && m_param[c] != run_cfg.param) complain("parameters at start");
      if (sched_cmd[c].mode != MODE_FUNC)
        complain($sformatf("%s: collar %0d left in test mode", name, c));
    end
    $display("%s: order %p, widest in use %0d of %0d, %0d cycles", name, launch_order, max_used,
             tb_budget, run_cycles);
  endtask

  task automatic fresh_run_counters();
    for (int c = 0; c < N; c++) begin
      starts_before[c] = m_starts[c];
    end
  endtask

  // TESTS
  task automatic test_budgets();
    int unsigned budgets[6] = '{200, 100, 90, 64, 300, 120};
    for (int i = 0; i < 6; i++) begin
      clear_behaviour();
      default_run_cfg(budgets[i]);
      issue_run();
      wait_run_done(200000);
      check_run_result($sformatf("budget %0d", budgets[i]), 0);
      if (i == 0 && launch_order.size() >= 3) begin
        if (launch_order[0] != 0 || launch_order[1] != 1 || launch_order[2] != 2) begin
          complain("budget 200: first launches not 0, 1, 2");
        end
      end
      if (budgets[i] == 100 && launch_order.size() > 0 && launch_order[0] != 0) begin
        complain("budget 100: group 0 not first");
      end
    end
  endtask

  task automatic test_over_budget();
    int unsigned events_before;
    clear_behaviour();
    default_run_cfg(90);
    events_before = over_budget_events;
    issue_run();
    wait_run_done(200000);
    check_run_result("over budget", 0);
    if (group_state[3] != GSTATE_SKIPPED) complain("group 3 (width 100) not skipped at budget 90");
    if (over_budget_events == events_before) complain("no over-budget event");
  endtask

  task automatic test_programs();
    clear_behaviour();
    default_run_cfg(150);
    run_cfg.group[0].prog = PROG_MARCH_CP;
    run_cfg.group[1].prog = PROG_CHECKER;
    run_cfg.group[2].prog = PROG_USER0;
    run_cfg.group[3].mode = MODE_RAW;
    run_cfg.group[4].diag = 1'b1;
    run_cfg.param.hammer_count = 16'd7;
    run_cfg.param.walk_base = 17'h155;
    // Regroup: collar 11 joins group 0, group 5 keeps collar 10
    run_cfg.collar_group[11] = 3'd0;
    issue_run();
    wait_run_done(400000);
    check_run_result("programs", 0);
  endtask

  task automatic write_entry(input int unsigned entry, input logic [31:0] lo,
                             input logic [31:0] hi);
    @(negedge clk);
    prog_wr_en   = 1'b1;
    prog_wr_idx  = STORE_IDX_W'(entry);
    prog_wr_hi   = 1'b0;
    prog_wr_data = lo;
    @(negedge clk);
    prog_wr_hi   = 1'b1;
    prog_wr_data = hi;
    @(negedge clk);
    prog_wr_en = 1'b0;
    store_lo[entry] = lo;
    store_hi[entry] = hi;
  endtask

  task automatic test_user_program();
    // An operation nibble is {kind, polarity}. Program 8 sits at entries 60 to 63, program 9 is
    // the single element at 61 and program 10 wraps from entry 62 to entry 1.
    write_entry(60, 32'h0000_0002, 32'h0000_0200);  // up w0, row stripe
    write_entry(61, 32'h0000_0030, 32'h0000_1001);  // down r0 w1
    write_entry(62, 32'h0000_1632, 32'h0000_0413);  // up w0 w1 hammer-r0 r1, Gray, 55/AA
    write_entry(63, 32'h0000_0015, 32'h0000_20F1);  // either inverse-w1 r1, column-fast
    write_entry(0, 32'h0000_000A, 32'h0000_0100);  // up pause, checkerboard
    write_entry(1, 32'h8765_4321, 32'h0000_1037);  // down, eight operations, LFSR
    for (int e = 0; e < STORE_ELEMS; e++) begin
      prog_rd_idx = STORE_IDX_W'(e);
      #1;
      if (e == 0 || e == 1 || e >= 60) begin
        if (prog_rd_lo != store_lo[e] || prog_rd_hi != elem_hi_word(
                elem_from_regs(store_lo[e], store_hi[e])
            )) begin
          complain($sformatf("store entry %0d reads %h %h", e, prog_rd_lo, prog_rd_hi));
        end
      end else if (prog_rd_lo != 0 || prog_rd_hi != 0) begin
        complain($sformatf("unwritten store entry %0d reads %h %h", e, prog_rd_lo, prog_rd_hi));
      end
    end
    prog_base[0] = 6'd60;
    prog_last[0] = 5'd3;
    prog_base[1] = 6'd61;
    prog_last[1] = 5'd0;
    prog_base[2] = 6'd62;
    prog_last[2] = 5'd3;
  endtask

  task automatic test_user_programs_run();
    // Collars that were done in the previous run start a one-element program, so a stale
    // done level must not end the group.
    clear_behaviour();
    default_run_cfg(300);
    run_cfg.group[0].prog = 4'd9;
    run_cfg.group[1].prog = 4'd10;
    run_cfg.group[2].prog = 4'd9;
    run_cfg.group[3].prog = 4'd8;
    issue_run();
    wait_run_done(400000);
    check_run_result("user programs", 0);
    for (int c = 0; c < N; c++) begin
      if (tb_group_of[c] == 0 && m_done_time[c] < m_start_time[c])
        complain("collar done before its start");
    end
  endtask

  task automatic test_timeout();
    int unsigned events_before;
    clear_behaviour();
    default_run_cfg(200);
    // Group 2 hangs in element 3 and times out after 3,000 counted cycles
    hang_elem[4] = 3;
    run_cfg.group[2].timeout = 32'd3000;
    // Group 1 runs 5,120 cycles plus overhead and stalls 2,000 more, under a 5,400-cycle timeout
    stall_elem[2] = 2;
    stall_cycles[2] = 2000;
    run_cfg.group[1].timeout = 32'd5400;
    events_before = timeout_events;
    issue_run();
    wait_run_done(400000);
    check_run_result("timeout", 0);
    if (timeout_events != events_before + 1)
      complain($sformatf("%0d timeout events", timeout_events - events_before));
    if (m_aborts[4] != aborts_before[4] + 1 || m_aborts[5] != aborts_before[5] + 1) begin
      complain("timed-out group's collars not aborted once");
    end
    for (int c = 0; c < N; c++) begin
      if (c != 4 && c != 5 && m_aborts[c] != aborts_before[c])
        complain($sformatf("collar %0d aborted", c));
    end
    if (group_cycles[2] < 3000 || group_cycles[2] > 3000 + 40 + 4 * LS) begin
      complain($sformatf("timed-out group ran %0d cycles", group_cycles[2]));
    end
    if (group_cycles[1] < 7120)
      complain($sformatf("stalled group ran only %0d cycles", group_cycles[1]));
  endtask

  task automatic test_abort();
    int unsigned abort_time;
    clear_behaviour();
    default_run_cfg(120);
    issue_run();
    repeat (1500) @(negedge clk);
    cmd_abort  = 1'b1;
    abort_time = now;
    @(negedge clk);
    cmd_abort = 1'b0;
    wait_run_done(2000);
    if (run_pass) complain("aborted run passed");
    for (int g = 0; g < int'(CFG.num_groups); g++) begin
      if (!(group_state[g] inside {GSTATE_ABORTED, GSTATE_PASS})) begin
        complain($sformatf("abort: group %0d in %s", g, group_state[g].name()));
      end
    end
    for (int c = 0; c < N; c++) begin
      bit started_now;
      started_now = m_starts[c] != starts_before[c];
      if (group_state[tb_group_of[c]] == GSTATE_ABORTED && started_now
          && m_aborts[c] != aborts_before[c] + 1) begin
        complain($sformatf(
                 "abort: running collar %0d got %0d aborts", c, m_aborts[c] - aborts_before[c]));
      end
      if (!started_now && m_aborts[c] != aborts_before[c])
        complain("abort sent to a collar never started");
      if (sched_cmd[c].mode != MODE_FUNC) complain("abort: collar left in test mode");
    end
    if (run_done_time - abort_time > 24 + 4 * LS) begin
      complain($sformatf("abort: run_done %0d cycles after ABORT", run_done_time - abort_time));
    end
    $display("abort: states %p", group_state);
  endtask

  task automatic test_rerun_and_pacing();
    // One group holds a deep collar and two shallow ones; a shallow collar reruns once
    clear_behaviour();
    default_run_cfg(500);
    for (int c = 0; c < N; c++) run_cfg.collar_group[c] = 3'd1;
    run_cfg.collar_group[2] = 3'd0;  // 512 words
    run_cfg.collar_group[5] = 3'd0;  // 64 words
    run_cfg.collar_group[9] = 3'd0;  // 64 words
    run_cfg.group[0].diag = 1'b1;
    rerun_elem[9] = 3;
    issue_run();
    wait_run_done(400000);
    check_run_result("rerun and pacing", 0);
    if (m_reruns[9] != 1) complain("collar 9 did not rerun");
    if (m_elems[9] != 5 + 6) complain($sformatf("collar 9 received %0d elements", m_elems[9]));
    // A shallow collar finishes on its own pace: 10N of 64 words plus a few cycles per element
    if (m_done_time[5] - m_start_time[5] > 640 + 6 * 6 + 12 + 2 * LS) begin
      complain($sformatf("shallow collar 5 took %0d cycles", m_done_time[5] - m_start_time[5]));
    end
    if (m_done_time[2] - m_start_time[2] < 5120) complain("deep collar finished too early");
    for (int c = 0; c < N; c++) begin
      if (tb_group_of[c] == 0) begin
        $display(
            "collar %0d: start %0d first element %0d done %0d, max gap %0d, credit latency %0d", c,
            m_start_time[c], m_first_time[c], m_done_time[c], m_gap[c], m_credit[c]);
      end
    end
  endtask

  task automatic test_credit_latency();
    // Short elements: the next element arrives within the link round trip plus one hub cycle
    clear_behaviour();
    default_run_cfg(400);
    for (int c = 0; c < N; c++) begin
      run_cfg.collar_group[c] = 3'(c % 6);
      depth[c] = 16;
    end
    run_cfg.collar_group[1] = 3'd6;
    run_cfg.group[6].enable = 1'b1;
    issue_run();
    wait_run_done(100000);
    check_run_result("credit latency", 0);
    for (int c = 0; c < N; c++) begin
      if (m_credit[c] > 2 * LS + 2)
        complain($sformatf("collar %0d credit round trip %0d cycles", c, m_credit[c]));
    end
    $display("credit latency: collar 1 (alone in group 6) %0d cycles, gap %0d", m_credit[1],
             m_gap[1]);
  endtask

  task automatic test_fail();
    clear_behaviour();
    default_run_cfg(200);
    fail_elem[3]  = 1;
    fail_elem[10] = 5;
    issue_run();
    wait_run_done(200000);
    check_run_result("fail", 0);
  endtask

  // KEY-ON SCHEDULE PREDICTION
  // Repeats the first-fit schedule from the stated step latencies: the first choice comes
  // ceil(N/4) + 3 cycles after the key-on start, a launch one cycle after its choice and the next
  // choice one cycle after that; a group's slot is ready for retirement 9 + 2 x LS cycles plus its
  // deepest collar's element time after its launch (start 1 cycle after launch, element 0 five
  // cycles after start, the behavioural collar's own 2-cycle intake, done back over the link);
  // one slot retires per cycle, the lowest first; run_done follows the last retirement by 2, and
  // the key-on count includes its cycle.
  function automatic int unsigned predict_keyon();
    int unsigned chunks;
    int unsigned run_len[MAX_GROUPS];
    bit pending[MAX_GROUPS];
    bit slot_busy[MAX_SLOTS];
    int slot_group[MAX_SLOTS];
    int unsigned slot_ready[MAX_SLOTS];
    int unsigned free_budget;
    int unsigned t;
    int choice;
    int choice_slot;
    bit any_pending;
    bit any_busy;
    chunks = (N + 3) / 4;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      run_len[g] = 0;
      pending[g] = (g < int'(CFG.num_groups)) && tb_width[g] != 0 && tb_width[g] <= tb_budget;
    end
    for (int c = 0; c < N; c++) begin
      if (10 * depth[c] > run_len[tb_group_of[c]]) run_len[tb_group_of[c]] = 10 * depth[c];
    end
    for (int s = 0; s < MAX_SLOTS; s++) slot_busy[s] = 0;
    free_budget = tb_budget;
    choice = -1;
    choice_slot = 0;
    t = chunks + 3;
    forever begin
      int retire;
      int next_choice;
      int free_slot;
      // launch of last cycle's choice
      if (choice >= 0) begin
        slot_busy[choice_slot]  = 1;
        slot_group[choice_slot] = choice;
        slot_ready[choice_slot] = t + 9 + 2 * LS + run_len[choice];
        free_budget -= tb_width[choice];
        pending[choice] = 0;
      end
      // retirement, effective next cycle
      retire = -1;
      for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
        if (slot_busy[s] && slot_ready[s] <= t && !(choice >= 0 && choice_slot == s)) retire = s;
      end
      // choice from this cycle's state
      next_choice = -1;
      free_slot   = -1;
      for (int s = int'(SLOTS) - 1; s >= 0; s--) if (!slot_busy[s]) free_slot = s;
      if (choice < 0 && free_slot >= 0) begin
        for (int g = MAX_GROUPS - 1; g >= 0; g--) begin
          if (pending[g] && tb_width[g] <= free_budget) next_choice = g;
        end
      end
      any_pending = 0;
      any_busy = 0;
      for (int g = 0; g < MAX_GROUPS; g++) any_pending |= pending[g];
      for (int s = 0; s < int'(SLOTS); s++) any_busy |= slot_busy[s];
      if (!any_pending && !any_busy && choice < 0) return t + 2;
      if (retire >= 0) begin
        slot_busy[retire] = 0;
        free_budget += tb_width[slot_group[retire]];
      end
      choice = next_choice;
      choice_slot = free_slot;
      t++;
    end
  endfunction

  int unsigned fuse_time;
  int unsigned first_keyon_cycles;

  task automatic test_keyon_strap();
    // Strap high: func_en stays low from reset to the end of key-on
    clear_behaviour();
    load_expectations(1);
    for (int c = 0; c < N; c++) starts_before[c] = m_starts[c];
    if (!keyon_active && !keyon_done) begin
      // key-on starts at the first fuse_done cycle
      @(negedge clk);
      fuse_done = 1'b1;
      fuse_time = now;
    end
    wait_run_done(400000);
    func_en_expect_low = 0;
    if (!keyon_done || !keyon_pass) complain("key-on did not pass");
    if (keyon_cycles != run_done_time - fuse_time + 1) begin
      complain($sformatf("keyon_cycles %0d, measured %0d", keyon_cycles,
                         run_done_time - fuse_time + 1));
    end
    check_run_result("key-on (strap)", 1);
    for (int c = 0; c < N; c++) begin
      if (m_mode[c] != MODE_REPAIRED) complain("key-on mode");
    end
    repeat (2) @(negedge clk);
    for (int c = 0; c < N; c++) if (!sched_cmd[c].func_en) complain("func_en low after key-on");
    first_keyon_cycles = keyon_cycles;
    if (keyon_cycles != predict_keyon()) begin
      complain($sformatf(
               "key-on took %0d cycles, schedule predicts %0d", keyon_cycles, predict_keyon()));
    end
    $display("key-on: %0d cycles (schedule predicts %0d), order %p", keyon_cycles, predict_keyon(),
             launch_order);
  endtask

  task automatic test_keyon_command();
    int unsigned t0;
    clear_behaviour();
    load_expectations(1);
    for (int c = 0; c < N; c++) starts_before[c] = m_starts[c];
    @(negedge clk);
    cmd_keyon = 1'b1;
    t0 = now;
    @(negedge clk);
    cmd_keyon = 1'b0;
    if (!keyon_active) complain("keyon_active low after KEYON");
    if (sched_cmd[0].func_en) complain("func_en high during commanded key-on");
    wait_run_done(400000);
    check_run_result("key-on (command)", 1);
    if (keyon_cycles != run_done_time - t0 + 1) complain("commanded keyon_cycles");
    if (keyon_cycles != first_keyon_cycles) begin
      complain($sformatf("key-on not deterministic: %0d then %0d", first_keyon_cycles, keyon_cycles
               ));
    end
  endtask

  // MAIN
  initial begin
    errors = 0;
    rst_n = 1'b0;
    fuse_done = 1'b0;
    cmd_run = 1'b0;
    cmd_abort = 1'b0;
    cmd_keyon = 1'b0;
    prog_base = '0;
    prog_last = '0;
    prog_wr_en = 1'b0;
    prog_wr_idx = '0;
    prog_wr_hi = 1'b0;
    prog_wr_data = '0;
    prog_rd_idx = '0;
    for (int e = 0; e < STORE_ELEMS; e++) begin
      store_lo[e] = '0;
      store_hi[e] = '0;
    end
    monitor_on = 1'b1;
    func_en_expect_low = 1'b1;
    keyon_req = 1'b1;
    clear_behaviour();
    default_run_cfg(int'(CFG.toggle_budget));
    for (int g = 0; g < MAX_GROUPS; g++) prev_state[g] = GSTATE_IDLE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    test_keyon_strap();
    test_keyon_command();
    if (OwnCfg) begin
      test_budgets();
      test_over_budget();
      test_user_program();
      test_programs();
      test_user_programs_run();
      test_fail();
      test_timeout();
      test_abort();
      test_rerun_and_pacing();
      test_credit_latency();
    end

    // A RUN accepted in the first fuse_done cycle goes first, and the strapped key-on follows
    for (int c = 0; c < N; c++) errors += m_errors[c];
    rst_n = 1'b0;
    fuse_done = 1'b0;
    keyon_req = 1'b1;
    func_en_expect_low = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    clear_behaviour();
    default_run_cfg(int'(CFG.toggle_budget));
    load_expectations(0);
    for (int c = 0; c < N; c++) starts_before[c] = 0;
    fuse_done = 1'b1;
    cmd_run   = 1'b1;
    @(negedge clk);
    cmd_run = 1'b0;
    if (keyon_active || !sched_busy) complain("RUN in the first fuse_done cycle not taken");
    wait_run_done(400000);
    if (keyon_done) complain("key-on reported before it ran");
    check_run_result("run before key-on", 0);
    @(negedge clk);
    if (!keyon_active) complain("strapped key-on did not follow the RUN");
    load_expectations(1);
    for (int c = 0; c < N; c++) starts_before[c] = m_starts[c];
    wait_run_done(400000);
    if (!keyon_done || !keyon_pass) complain("strapped key-on after a RUN did not pass");
    func_en_expect_low = 1'b0;

    // Model errors are cleared by the reset below
    for (int c = 0; c < N; c++) errors += m_errors[c];

    // Strap low after a reset: func_en follows fuse_done
    rst_n = 1'b0;
    fuse_done = 1'b0;
    keyon_req = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    fuse_done = 1'b1;
    repeat (3) @(negedge clk);
    if (keyon_active || sched_busy) complain("key-on ran with the strap low");
    for (int c = 0; c < N; c++)
    if (!sched_cmd[c].func_en) complain("func_en low with the strap low");

    for (int c = 0; c < N; c++) errors += m_errors[c];
    $display("%0d cycles in all, watchdog at %0d", total_cycles, WatchdogCycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
