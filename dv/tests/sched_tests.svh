// Scheduler tests at the top level: first fit under the toggle budget, skips, timeouts, abort,
// commands and shadow writes during a run, regrouping and per-collar turnaround.
import amb_model_pkg::*;

// SCHEDULER TEST BASE
// A test sets the run configuration below, writes it to the shadows, runs, and then checks
// what the registers and the macro ports showed against the shape table and the schedule model.
class amb_sched_test_base extends amb_test_base;
  localparam longint START_SLACK = 48;  // scheduler start to a collar's first access, at most
  localparam longint END_SLACK = 48;  // a collar's last access to its group's retirement, at most

  // Run configuration
  bit enable[MAX_GROUPS];
  int unsigned prog_id[MAX_GROUPS];
  amb_march_prog prog[MAX_GROUPS];
  logic [31:0] timeout[MAX_GROUPS];
  int unsigned collar_group[MAX_COLLARS];
  int unsigned budget;
  int unsigned hammer = 16;
  int unsigned pause = 1024;

  // Expectations the test may override before check_run
  amb_gstate_e expect_state[MAX_GROUPS];
  bit skip_collar[MAX_COLLARS];  // collars that carry functional traffic during the run
  bit check_order = 1'b1;
  bit check_counts = 1'b1;

  // Observations of the last run
  longint first_access[MAX_COLLARS];
  longint last_access[MAX_COLLARS];
  longint accesses[MAX_COLLARS];
  longint group_first[MAX_GROUPS];
  longint group_last[MAX_GROUPS];
  longint last_pending_read[MAX_GROUPS];
  longint first_started_read[MAX_GROUPS];
  amb_gstate_e seen_state[MAX_GROUPS];
  bit seen_valid[MAX_GROUPS];
  logic [31:0] final_status[MAX_GROUPS];
  longint run_accept_cycle;
  logic [31:0] status_word;
  int unsigned ng;
  int unsigned nc;

  // CONFIGURATION
  function void default_config();
    ng = int'(cfg.num_groups);
    nc = int'(cfg.num_collars);
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      enable[g] = g < ng;
      prog_id[g] = 0;
      prog[g] = amb_march_prog::march_cm();
      timeout[g] = 0;
    end
    for (int unsigned c = 0; c < MAX_COLLARS; c++) begin
      collar_group[c] = int'(cfg.shape[c].group);
      skip_collar[c] = 1'b0;
    end
    budget = int'(cfg.toggle_budget);
    hammer = 16;
    pause = 1024;
    check_order = 1'b1;
    check_counts = 1'b1;
  endfunction

  function void set_prog(int unsigned g, int unsigned id, amb_march_prog p);
    prog_id[g] = id;
    prog[g] = p;
  endfunction

  // Two elements, one write and one read per word
  function amb_march_prog short_prog();
    amb_march_prog p = new("w0 r0");
    p.add(ORDER_UP, "w0");
    p.add(ORDER_UP, "r0");
    return p;
  endfunction

  task automatic load_user_prog(int unsigned k, int unsigned base, amb_march_prog p);
    for (int unsigned e = 0; e < p.num_elems(); e++) begin
      reg_write_ok(REG_PROG_DESC_LO + 16'(8 * (base + e)), p.desc_lo(e));
      reg_write_ok(REG_PROG_DESC_HI + 16'(8 * (base + e)), p.desc_hi(e));
    end
    reg_write_ok(REG_PROG_TABLE + 16'(4 * k), 32'(base) | (32'(p.num_elems() - 1) << 8));
  endtask

  function int unsigned width_of(int unsigned g);
    int unsigned w = 0;
    for (int unsigned c = 0; c < nc; c++) if (collar_group[c] == g) w += shape_io_w(cfg.shape[c]);
    return w;
  endfunction

  function bit runnable(int unsigned g);
    return enable[g] && width_of(g) != 0 && width_of(g) <= budget;
  endfunction

  // Final states when every runnable group passes
  function void default_expect();
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      if (g >= ng || !enable[g] || width_of(g) == 0) expect_state[g] = GSTATE_IDLE;
      else if (width_of(g) > budget) expect_state[g] = GSTATE_SKIPPED;
      else expect_state[g] = GSTATE_PASS;
    end
  endfunction

  task automatic write_config();
    for (int unsigned g = 0; g < ng; g++) begin
      reg_write_ok(REG_GROUP_CFG + 16'(8 * g), 32'(enable[g]) | (32'(prog_id[g]) << 4) |
                   (32'(MODE_REPAIRED) << 8));
      reg_write_ok(REG_GROUP_TIMEOUT + 16'(8 * g), timeout[g]);
    end
    for (int unsigned c = 0; c < nc; c++)
      reg_write_ok(REG_COLLAR_GROUP + 16'(4 * c), 32'(collar_group[c]));
    reg_write_ok(REG_TOGGLE_BUDGET, 32'(budget));
    reg_write_ok(REG_HAMMER_COUNT, 32'(hammer));
    reg_write_ok(REG_PAUSE_CYCLES, 32'(pause));
  endtask

  // Accesses a collar makes for a program in repaired mode
  function longint prog_accesses(amb_march_prog p, int unsigned c);
    longint total = 0;
    longint repeats = hammer == 0 ? 1 : longint'(hammer);
    for (int unsigned e = 0; e < p.num_elems(); e++) begin
      longint per_word = 0;
      if (p.is_pause(e)) continue;
      for (int unsigned k = 0; k < p.num_ops(e); k++) begin
        amb_opkind_e kind = p.elems[e].ops[k].kind;
        per_word += (kind == OP_HAMMER_READ || kind == OP_HAMMER_WRITE) ? repeats : 1;
      end
      total += per_word * longint'(cfg.shape[c].words);
    end
    return total;
  endfunction

  // MACRO TRACE
  function amb_fault_array main_array(int unsigned c);
    amb_fault_array array = sram_get(c, 1'b0);
    if (array == null) error($sformatf("no SRAM model registered for collar %0d", c));
    return array;
  endfunction

  function void trace_start();
    for (int unsigned c = 0; c < nc; c++) begin
      main_array(c).trace_on = 1'b1;
      main_array(c).trace_cycle.delete();
    end
  endfunction

  function void trace_stop();
    for (int unsigned c = 0; c < nc; c++) begin
      amb_fault_array array = main_array(c);
      array.trace_on = 1'b0;
      accesses[c] = array.trace_cycle.size();
      first_access[c] = accesses[c] != 0 ? array.trace_cycle[0] : -1;
      last_access[c] = accesses[c] != 0 ? array.trace_cycle[$] : -1;
    end
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      group_first[g] = -1;
      group_last[g] = -1;
    end
    for (int unsigned c = 0; c < nc; c++) begin
      int unsigned g = collar_group[c];
      if (skip_collar[c] || accesses[c] == 0) continue;
      if (group_first[g] < 0 || first_access[c] < group_first[g]) group_first[g] = first_access[c];
      if (last_access[c] > group_last[g]) group_last[g] = last_access[c];
    end
  endfunction

  // GROUP STATUS POLLING
  function int state_rank(amb_gstate_e s);
    case (s)
      GSTATE_IDLE, GSTATE_PENDING: return 0;
      GSTATE_RUNNING: return 1;
      default: return 2;
    endcase
  endfunction

  function bit legal_step(amb_gstate_e from, amb_gstate_e to);
    if (from == to) return 1'b1;
    case (from)
      GSTATE_PENDING:
      return to inside {GSTATE_IDLE, GSTATE_SKIPPED, GSTATE_RUNNING, GSTATE_ABORTED, GSTATE_PASS,
                        GSTATE_FAIL, GSTATE_TIMEOUT};
      GSTATE_RUNNING:
      return to inside {GSTATE_PASS, GSTATE_FAIL, GSTATE_TIMEOUT, GSTATE_ABORTED};
      default: return 1'b0;
    endcase
  endfunction

  task automatic poll_groups();
    for (int unsigned g = 0; g < ng; g++) begin
      logic [31:0] value;
      amb_gstate_e state;
      longint at;
      reg_read(REG_GROUP_STATUS + 16'(4 * g), value);
      at = longint'(env.apb.last_access_cycle);
      state = amb_gstate_e'(value[2:0]);
      if (seen_valid[g] && !legal_step(seen_state[g], state))
        error($sformatf("group %0d went from %s to %s", g, seen_state[g].name(), state.name()));
      seen_state[g] = state;
      seen_valid[g] = 1'b1;
      if (state == GSTATE_PENDING) last_pending_read[g] = at;
      if (state inside {GSTATE_RUNNING, GSTATE_PASS, GSTATE_FAIL, GSTATE_TIMEOUT} &&
          first_started_read[g] < 0)
        first_started_read[g] = at;
    end
  endtask

  task automatic clear_events();
    reg_write_ok(REG_INT_STATUS, 32'h3F);
    reg_write_ok(REG_ERR_STATUS, 32'hF);
  endtask

  // Start the run and poll GROUP_STATUS until STATUS shows it is over
  task automatic start_tracked_run(amb_cmd_e cmd = CMD_RUN);
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      last_pending_read[g] = -1;
      first_started_read[g] = -1;
      seen_valid[g] = 1'b0;
    end
    trace_start();
    command(cmd);
    run_accept_cycle = longint'(env.apb.last_access_cycle);
    check(!last_err, $sformatf("%s rejected", cmd.name()));
  endtask

  task automatic finish_tracked_run(longint max_cycles);
    forever begin
      poll_groups();
      reg_read(REG_STATUS, status_word);
      if (!status_word[ST_BUSY] && status_word[ST_DONE]) break;
      if (longint'(env.vif.cycle) - run_accept_cycle > max_cycles) begin
        error($sformatf("run not done after %0d cycles (STATUS 0x%08h)", max_cycles, status_word));
        break;
      end
    end
    poll_groups();
    trace_stop();
    env.forget_all();
  endtask

  // A group still pending shows GROUP_CYCLES 0 and its collars COLLAR_STATUS 0, whatever the
  // last run left there
  task automatic probe_pending(int g);
    logic [31:0] cycles;
    logic [31:0] state;
    int c = -1;
    for (int unsigned k = 0; k < nc; k++) if (collar_group[k] == g && c < 0) c = k;
    if (c < 0) return;
    reg_read(REG_GROUP_CYCLES + 16'(4 * g), cycles);
    reg_read(REG_COLLAR_STATUS + 16'(4 * c), state);
    poll_groups();
    if (seen_state[g] != GSTATE_PENDING) begin
      info($sformatf("group %0d no longer pending at the probe", g));
      return;
    end
    check(cycles == 0, $sformatf("pending group %0d reads GROUP_CYCLES %0d", g, cycles));
    check(state[1:0] == 0, $sformatf("collar %0d of pending group %0d reads COLLAR_STATUS 0x%0h",
                                     c, g, state));
  endtask

  task automatic tracked_run(longint max_cycles, int probe = -1);
    start_tracked_run();
    if (probe >= 0) probe_pending(probe);
    finish_tracked_run(max_cycles);
  endtask

  // SCHEDULE MODEL
  // Start orders the model gives under a spread of its timing terms. Where group ends come close
  // the order can depend on them, and each of these orders is accepted.
  function void model_orders(ref int orders[$][$], ref int unsigned widths[MAX_GROUPS],
                             ref bit skipped[MAX_GROUPS]);
    int unsigned gaps[5] = '{1, 0, 6, 6, 0};
    int unsigned starts[5] = '{4, 0, 20, 0, 20};
    int unsigned drains[5] = '{4, 0, 20, 20, 0};
    bit en[];
    int unsigned cg[];
    amb_march_prog progs[];
    amb_mode_e modes[];
    amb_run_param_t param;
    en = new[MAX_GROUPS];
    progs = new[MAX_GROUPS];
    modes = new[MAX_GROUPS];
    cg = new[MAX_COLLARS];
    for (int g = 0; g < MAX_GROUPS; g++) begin
      en[g] = enable[g];
      progs[g] = prog[g];
      modes[g] = MODE_REPAIRED;
    end
    for (int c = 0; c < MAX_COLLARS; c++) cg[c] = collar_group[c];
    param = '0;
    param.hammer_count = HAMMER_W'(hammer);
    param.pause_cycles = PAUSE_W'(pause);
    orders.delete();
    for (int v = 0; v < 5; v++) begin
      amb_sched_model sched = new(cfg);
      int order[$];
      bit same;
      // The first variant keeps the model's nominal figures
      if (v != 0) begin
        sched.elem_gap = gaps[v];
        sched.collar_start = starts[v];
        sched.drain_extra = drains[v];
        sched.fetch_wait = v % int'(cfg.num_slots);
      end
      void'(sched.schedule(en, cg, progs, modes, budget, param));
      for (int g = 0; g < MAX_GROUPS; g++) begin
        widths[g] = sched.group_width[g];
        skipped[g] = sched.group_skipped[g];
        if (sched.group_start[g] >= 0) order.push_back(g);
      end
      order.sort() with (sched.group_start[item]);
      same = 1'b0;
      foreach (orders[k]) if (orders[k] == order) same = 1'b1;
      if (!same) orders.push_back(order);
    end
  endfunction

  function string order_text(int order[$]);
    string text = "";
    foreach (order[k]) begin
      if (k != 0) text = {text, " "};
      text = {text, $sformatf("%0d", order[k])};
    end
    return text;
  endfunction

  // An order fits the observations when no later group of it was seen starting clearly before an
  // earlier one, at the macro ports or in GROUP_STATUS
  function bit order_fits(int order[$], output string why);
    why = "";
    for (int i = 0; i < order.size(); i++) begin
      for (int j = i + 1; j < order.size(); j++) begin
        int g = order[i];
        int h = order[j];
        if (group_first[g] >= 0 && group_first[h] >= 0 && group_first[h] < group_first[g] - 4) begin
          why = $sformatf("group %0d reached its macros at %0d, before group %0d at %0d", h,
                          group_first[h], g, group_first[g]);
          return 1'b0;
        end
        if (first_started_read[h] >= 0 && last_pending_read[g] >= 0 &&
            first_started_read[h] + 2 < last_pending_read[g]) begin
          why = $sformatf("group %0d read as started at cycle %0d, group %0d still pending at %0d",
                          h, first_started_read[h], g, last_pending_read[g]);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // CHECKS
  // Summed W + C of collars between their first and last access, at every cycle
  function void check_budget_trace(int unsigned limit);
    longint times[$];
    int deltas[$];
    int index[$];
    int used = 0;
    int peak = 0;
    longint peak_at = 0;
    for (int unsigned c = 0; c < nc; c++) begin
      if (skip_collar[c] || accesses[c] == 0) continue;
      times.push_back(first_access[c]);
      deltas.push_back(int'(shape_io_w(cfg.shape[c])));
      times.push_back(last_access[c] + 1);
      deltas.push_back(-int'(shape_io_w(cfg.shape[c])));
    end
    foreach (times[k]) index.push_back(k);
    // Ends before starts in the same cycle
    index.sort() with (times[item] * 2 + (deltas[item] > 0 ? 1 : 0));
    foreach (index[k]) begin
      used += deltas[index[k]];
      if (used > peak) begin
        peak = used;
        peak_at = times[index[k]];
      end
    end
    check(peak <= int'(limit), $sformatf(
          "collars accessing their macros at cycle %0d sum to width %0d, budget %0d", peak_at, peak,
          limit));
    info($sformatf("peak active width %0d of budget %0d", peak, limit));
  endfunction

  // First fit from the macro trace alone: when group g started, every lower group that started
  // clearly later cannot have fitted beside the groups that may have been running
  function void check_first_fit_trace(int unsigned limit, int unsigned widths[MAX_GROUPS]);
    for (int unsigned g = 0; g < ng; g++) begin
      longint upper = 0;
      if (group_first[g] < 0) continue;
      for (int unsigned k = 0; k < ng; k++) begin
        if (k == g || group_first[k] < 0) continue;
        if (group_first[k] - START_SLACK <= group_first[g] &&
            group_last[k] + END_SLACK >= group_first[g] - START_SLACK)
          upper += widths[k];
      end
      for (int unsigned h = 0; h < g; h++) begin
        if (group_first[h] < 0 || group_first[h] <= group_first[g] + START_SLACK) continue;
        check(longint'(widths[h]) + upper > longint'(limit), $sformatf(
              "group %0d (width %0d) began at %0d while lower group %0d (width %0d) %s %0d in %0d",
              g, widths[g], group_first[g], h, widths[h], "waited, though it fitted beside width",
              upper, limit));
      end
    end
  endfunction

  // Registers and macro activity of the run against the expectations
  task automatic check_run(string what);
    int orders[$][$];
    int unsigned widths[MAX_GROUPS];
    bit skipped[MAX_GROUPS];
    bit pass_expected = 1'b1;
    bit any_timeout = 1'b0;
    bit any_skip = 1'b0;
    logic [31:0] value;
    model_orders(orders, widths, skipped);
    for (int unsigned g = 0; g < ng; g++) begin
      amb_gstate_e state;
      reg_read(REG_GROUP_STATUS + 16'(4 * g), value);
      final_status[g] = value;
      state = amb_gstate_e'(value[2:0]);
      check(value[31:16] == 16'(width_of(g)), $sformatf(
            "%s: GROUP_STATUS %0d width %0d, expected %0d", what, g, value[31:16], width_of(g)));
      check(widths[g] == width_of(g), $sformatf("%s: model width of group %0d is %0d, expected %0d",
                                               what, g, widths[g], width_of(g)));
      check(state == expect_state[g], $sformatf("%s: group %0d ended %s, expected %s", what, g,
                                               state.name(), expect_state[g].name()));
      if (enable[g] && width_of(g) != 0 && expect_state[g] != GSTATE_PASS) pass_expected = 1'b0;
      if (expect_state[g] == GSTATE_TIMEOUT) any_timeout = 1'b1;
      if (expect_state[g] == GSTATE_SKIPPED) any_skip = 1'b1;
      check(skipped[g] == (expect_state[g] == GSTATE_SKIPPED), $sformatf(
            "%s: the model %s group %0d", what, skipped[g] ? "skips" : "does not skip", g));
    end
    check(status_word[ST_DONE] && !status_word[ST_BUSY], $sformatf(
          "%s: STATUS 0x%08h after the run", what, status_word));
    check(status_word[ST_PASS] == pass_expected, $sformatf(
          "%s: STATUS.PASS %0d, expected %0d", what, status_word[ST_PASS], pass_expected));
    reg_expect(REG_INT_STATUS, (32'(1) << INT_DONE) | (32'(!pass_expected) << INT_FAIL) |
               (32'(any_timeout) << INT_TIMEOUT), 32'h7, VIA_APB, {what, " INT_STATUS"});
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_OVER_BUDGET] == any_skip, $sformatf(
          "%s: ERR_STATUS.OVER_BUDGET %0d, expected %0d", what, value[ERR_OVER_BUDGET], any_skip));

    // Accesses per collar and collar status
    for (int unsigned c = 0; c < nc; c++) begin
      int unsigned g = collar_group[c];
      if (skip_collar[c]) continue;
      if (expect_state[g] == GSTATE_PASS) begin
        if (check_counts)
          check(accesses[c] == prog_accesses(prog[g], c), $sformatf(
                "%s: collar %0d made %0d macro accesses, program %s makes %0d", what, c,
                accesses[c], prog[g].name, prog_accesses(prog[g], c)));
        reg_expect(REG_COLLAR_STATUS + 16'(4 * c), 32'h1, 32'h3, VIA_APB,
                   $sformatf("%s COLLAR_STATUS %0d", what, c));
      end else if (expect_state[g] inside {GSTATE_IDLE, GSTATE_SKIPPED} ||
                   (expect_state[g] == GSTATE_ABORTED && group_first[g] < 0)) begin
        check(accesses[c] == 0, $sformatf("%s: collar %0d of group %0d (%s) made %0d accesses",
                                          what, c, g, expect_state[g].name(), accesses[c]));
        reg_expect(REG_COLLAR_STATUS + 16'(4 * c), 32'h0, 32'h3, VIA_APB,
                   $sformatf("%s COLLAR_STATUS %0d of a group that did not run", what, c));
      end
    end

    // Group cycles against the access span
    for (int unsigned g = 0; g < ng; g++) begin
      if (expect_state[g] != GSTATE_PASS || group_first[g] < 0) continue;
      reg_read(REG_GROUP_CYCLES + 16'(4 * g), value);
      check(longint'(value) >= group_last[g] - group_first[g] + 1 &&
            longint'(value) <= group_last[g] - group_first[g] + 1 + START_SLACK + END_SLACK,
            $sformatf("%s: GROUP_CYCLES %0d is %0d, macro accesses spanned %0d cycles", what, g,
                      value, group_last[g] - group_first[g] + 1));
    end

    // Budget and order
    check_budget_trace(budget);
    check_first_fit_trace(budget, widths);
    if (check_order) begin
      int observed[$];
      bit fits = 1'b0;
      string why;
      string first_why = "";
      for (int g = 0; g < int'(ng); g++) if (group_first[g] >= 0) observed.push_back(g);
      observed.sort() with (group_first[item]);
      foreach (orders[k]) begin
        int expected_set[$] = orders[k];
        int seen_set[$] = observed;
        expected_set.sort();
        seen_set.sort();
        if (expected_set != seen_set) begin
          why = $sformatf("groups started {%s}, the model starts {%s}", order_text(seen_set),
                          order_text(expected_set));
        end else if (order_fits(orders[k], why)) begin
          fits = 1'b1;
        end
        if (first_why == "") first_why = why;
      end
      check(fits, $sformatf("%s: start order %s does not follow first fit (model %s): %s", what,
                            order_text(observed), order_text(orders[0]), first_why));
      info($sformatf("%s: budget %0d, groups reached their macros in the order %s (model %s)",
                     what, budget, order_text(observed), order_text(orders[0])));
    end
    reg_read(REG_RUN_CYCLES, value);
    info($sformatf("%s: RUN_CYCLES %0d", what, value));
  endtask

  // Configure, run and check one schedule
  task automatic run_case(string what, longint max_cycles = 400000, bit probe = 1'b0);
    int last = -1;
    if (probe) begin
      int orders[$][$];
      int unsigned widths[MAX_GROUPS];
      bit skipped[MAX_GROUPS];
      model_orders(orders, widths, skipped);
      if (orders.size() != 0 && orders[0].size() > 1) last = orders[0][$];
    end
    write_config();
    default_expect();
    clear_events();
    tracked_run(max_cycles, last);
    check_run(what);
  endtask

  function bit func_ready(int unsigned c);
    return env.vif.func_rsp[c].rd_ready === 1'b1 && env.vif.func_rsp[c].wr_ready === 1'b1;
  endfunction

  // A write and a read back through the functional port, checked by the scoreboard
  task automatic func_roundtrip(int unsigned c);
    amb_func_driver port = env.func[c];
    int unsigned checked_before = port.checked_known;
    int unsigned addr = $urandom_range(port.words - 1);
    logic [MAX_DATA_W-1:0] data;
    for (int k = 0; k < 5; k++) data[32*k+:32] = $urandom;
    port.push_write(addr, data);
    port.push_read(addr);
    port.wait_idle(2000);
    check(port.checked_known == checked_before + 1, $sformatf(
          "collar %0d: functional read back after the run was not returned", c));
  endtask
endclass

// FIRST FIT UNDER SEVERAL BUDGETS
// Build 3 widths are 33, 53, 52 and 40: 60 runs one group at a time, 53 equals group 1's width,
// 73 is groups 0 and 3 exactly, 96 is the reset value. Build 0 widths are 152, 132, 74, 107, 97,
// 98, 96 and 64, and at 512 the four slots bind before the budget does.
class amb_test_sched_first_fit extends amb_sched_test_base;
  virtual task run();
    int unsigned budgets[$];
    int unsigned total = 0;
    int unsigned widest = 0;
    amb_march_prog p = short_prog();
    default_config();

    // After reset GROUP_STATUS shows IDLE and the default groups' widths
    for (int unsigned g = 0; g < ng; g++)
      reg_expect(REG_GROUP_STATUS + 16'(4 * g), 32'(width_of(g)) << 16, '1, VIA_APB,
                 $sformatf("GROUP_STATUS %0d after reset", g));
    load_user_prog(0, 0, p);
    for (int unsigned g = 0; g < ng; g++) begin
      total += width_of(g);
      if (width_of(g) > widest) widest = width_of(g);
    end
    if (build == 3) budgets = '{96, 60, 53, 73};
    else budgets = '{512, 152, 300};
    budgets.push_back($urandom_range(total, widest));
    foreach (budgets[k]) begin
      default_config();
      for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
      budget = budgets[k];
      // The group the model starts last is probed while it waits, after a run that passed it
      run_case($sformatf("budget %0d", budget), 400000, k != 0);
    end
  endtask
endclass

// A GROUP WIDER THAN THE WHOLE BUDGET
class amb_test_sched_over_budget extends amb_sched_test_base;
  virtual task run();
    amb_march_prog p = short_prog();
    default_config();
    load_user_prog(0, 0, p);
    for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
    // Build 3: groups 1 (53) and 2 (52) are skipped, 0 and 3 run. Build 1: its one group.
    budget = build == 3 ? 50 : int'(cfg.toggle_budget) - 1;
    run_case($sformatf("budget %0d", budget));
    check(!status_word[ST_PASS], "a run with a skipped group passes");

    // The skip error is sticky and cleared by writing one
    reg_write_ok(REG_ERR_STATUS, 32'(1) << ERR_OVER_BUDGET);
    reg_expect(REG_ERR_STATUS, 0, 32'(1) << ERR_OVER_BUDGET, VIA_APB, "ERR_STATUS after W1C");

    // The same groups fit the reset budget
    default_config();
    for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
    run_case("reset budget");
    check(status_word[ST_PASS], "the run after the skip does not pass");
  endtask
endclass

// GROUP TIMEOUT
// Build 3 at budget 96: groups 0 and 1 start, group 1 runs March C- and times out after T cycles
// while group 3 (started when group 0 ended) is running. Group 2 only fits once group 1's
// width returns, and group 3 carries on and passes.
class amb_test_sched_timeout extends amb_sched_test_base;
  virtual task run();
    amb_march_prog p = short_prog();
    longint limit = 1500;
    longint span;
    logic [31:0] value;
    if (build != 3) begin
      error("sched_timeout is written for build 3");
      return;
    end
    default_config();
    load_user_prog(0, 0, p);
    set_prog(0, 8, p);
    set_prog(2, 8, p);
    timeout[1] = 32'(limit);
    // Group 0 ends well inside 2,000 cycles. Group 2 waits about 1,500 cycles and then runs
    // about 2,050, so 2,300 fires only if the wait were counted.
    timeout[0] = 2000;
    timeout[2] = 2300;
    write_config();
    default_expect();
    expect_state[1] = GSTATE_TIMEOUT;
    check_order = 1'b0;
    clear_events();
    tracked_run(200000);
    check_run("timeout");

    // The timed-out collars stop a bounded time after T cycles of running
    for (int unsigned c = 0; c < nc; c++) begin
      if (collar_group[c] != 1) continue;
      check(accesses[c] > 0 && accesses[c] < prog_accesses(prog[1], c), $sformatf(
            "collar %0d of the timed-out group made %0d of %0d accesses", c, accesses[c],
            prog_accesses(prog[1], c)));
      span = last_access[c] - group_first[1];
      info($sformatf("collar %0d of the timed-out group: %0d accesses, last one %0d cycles %s",
                     c, accesses[c], span, "after the group's first access"));
      check(span >= limit - 64 && span <= limit + longint'(hammer) + 64, $sformatf(
            "collar %0d stopped %0d cycles after its group's first access, timeout %0d", c, span,
            limit));
    end
    reg_read(REG_GROUP_CYCLES + 16'(4 * 1), value);
    info($sformatf("GROUP_CYCLES of the timed-out group: %0d, timeout %0d", value, limit));
    check(longint'(value) >= limit && longint'(value) <= limit + longint'(hammer) + 64, $sformatf(
          "GROUP_CYCLES of the timed-out group is %0d, timeout %0d", value, limit));

    // The other groups went on around the timeout
    check(group_first[3] < group_last[1] && group_last[3] > group_last[1] + 100,
          "group 3 was not running across the timeout");
    check(group_first[2] > group_last[1], $sformatf(
          "group 2 (width 52) reached its macros at %0d, before group 1 stopped at %0d",
          group_first[2], group_last[1]));

    // Functional ports of the timed-out collars are back
    for (int unsigned c = 0; c < nc; c++) begin
      if (collar_group[c] != 1) continue;
      check(func_ready(c), $sformatf("collar %0d not functionally ready after the run", c));
      func_roundtrip(c);
    end
  endtask
endclass

// ABORT IN MID-RUN
// Group 0 sits in a long pause and group 1 in a hammer element when the ABORT arrives, groups 2
// and 3 are pending. Everything ends ABORTED within H + 64 cycles, then a new RUN passes.
class amb_test_sched_abort extends amb_sched_test_base;
  virtual task run();
    amb_march_prog paused = new("w0 pause r0");
    amb_march_prog hammered = new("w0 hammer r1");
    amb_march_prog p = short_prog();
    longint abort_cycle;
    longint end_cycle;
    longint bound;
    logic [31:0] value;
    if (build != 3) begin
      error("sched_abort is written for build 3");
      return;
    end
    paused.add(ORDER_UP, "w0");
    paused.add(ORDER_UP, "p");
    paused.add(ORDER_UP, "r0");
    hammered.add(ORDER_UP, "w0");
    hammered.add(ORDER_UP, "h0,H1");
    hammered.add(ORDER_UP, "r1");
    default_config();
    load_user_prog(0, 0, paused);
    load_user_prog(1, 4, hammered);
    load_user_prog(2, 8, p);
    set_prog(0, 8, paused);
    set_prog(1, 9, hammered);
    hammer = 64;
    pause = 200000;
    write_config();
    clear_events();

    // Into the pause and the hammer element
    start_tracked_run();
    wait_clk(2000);
    poll_groups();
    check(seen_state[0] == GSTATE_RUNNING && seen_state[1] == GSTATE_RUNNING &&
          seen_state[2] == GSTATE_PENDING && seen_state[3] == GSTATE_PENDING, $sformatf(
          "before the ABORT groups read %s %s %s %s", seen_state[0].name(), seen_state[1].name(),
          seen_state[2].name(), seen_state[3].name()));
    command(CMD_ABORT);
    abort_cycle = longint'(env.apb.last_access_cycle);
    check(!last_err, "ABORT answered an error");
    finish_tracked_run(20000);
    for (int unsigned g = 0; g < ng; g++) expect_state[g] = GSTATE_ABORTED;
    check_order = 1'b0;
    check_run("abort");

    // Bound on the end of the run and on the last macro access
    reg_read(REG_RUN_CYCLES, value);
    end_cycle = run_accept_cycle + longint'(value);
    bound = longint'(hammer) + 64;
    check(end_cycle <= abort_cycle + bound + 2, $sformatf(
          "run ended %0d cycles after the ABORT, bound %0d", end_cycle - abort_cycle, bound));
    info($sformatf("run ended %0d cycles after the ABORT, bound %0d", end_cycle - abort_cycle,
                   bound));
    for (int unsigned c = 0; c < nc; c++)
      if (accesses[c] != 0)
        check(last_access[c] <= abort_cycle + bound, $sformatf(
              "collar %0d accessed its macro %0d cycles after the ABORT", c,
              last_access[c] - abort_cycle));
    for (int unsigned c = 0; c < nc; c++) begin
      if (collar_group[c] < 2) begin
        check(accesses[c] > 0, $sformatf("collar %0d never ran before the ABORT", c));
        check(func_ready(c), $sformatf("collar %0d not functionally ready after the ABORT", c));
      end
    end

    // ABORT while idle does nothing
    clear_events();
    command(CMD_ABORT);
    check(!last_err, "ABORT while idle answered an error");
    wait_clk(20);
    reg_expect(REG_INT_STATUS, 0, 32'h3F, VIA_APB, "INT_STATUS after an idle ABORT");
    reg_expect(REG_STATUS, 32'(1) << ST_DONE, (32'(1) << ST_DONE) | (32'(1) << ST_BUSY) |
               (32'(1) << ST_PASS), VIA_APB, "STATUS after an idle ABORT");

    // A new run from scratch passes
    default_config();
    for (int unsigned g = 0; g < ng; g++) set_prog(g, 10, p);
    run_case("run after abort");
    check(status_word[ST_PASS], "the run after the ABORT does not pass");

    // ABORT of a key-on test. The key-on ignores the shadows, which now disable group 0, move
    // collar 0 to group 3 and shrink the budget to 40.
    default_config();
    enable[0] = 1'b0;
    collar_group[0] = 3;
    budget = 40;
    write_config();
    clear_events();
    default_config();
    start_tracked_run(CMD_KEYON);
    wait_clk(1000);
    poll_groups();
    check(seen_state[0] == GSTATE_RUNNING && seen_state[1] == GSTATE_RUNNING &&
          seen_state[2] == GSTATE_PENDING && seen_state[3] == GSTATE_PENDING, $sformatf(
          "key-on: before the ABORT groups read %s %s %s %s", seen_state[0].name(),
          seen_state[1].name(), seen_state[2].name(), seen_state[3].name()));
    reg_expect(REG_STATUS, (32'(1) << ST_BUSY) | (32'(1) << ST_KEYON_ACTIVE),
               (32'(1) << ST_BUSY) | (32'(1) << ST_KEYON_ACTIVE) | (32'(1) << ST_DONE), VIA_APB,
               "STATUS during the key-on test");
    command(CMD_ABORT);
    abort_cycle = longint'(env.apb.last_access_cycle);
    check(!last_err, "ABORT of the key-on answered an error");
    finish_tracked_run(20000);
    for (int unsigned g = 0; g < ng; g++) expect_state[g] = GSTATE_ABORTED;
    check_order = 1'b0;
    check_run("key-on abort");
    check(!status_word[ST_KEYON_ACTIVE] && status_word[ST_KEYON_DONE] &&
          !status_word[ST_KEYON_PASS], $sformatf("STATUS 0x%08h after the aborted key-on",
                                                 status_word));
    check(env.vif.keyon_done === 1'b1 && env.vif.keyon_pass === 1'b0, $sformatf(
          "keyon_done %b and keyon_pass %b after the aborted key-on", env.vif.keyon_done,
          env.vif.keyon_pass));
    reg_read(REG_KEYON_CYCLES, value);
    bound = longint'(hammer) + 64;
    end_cycle = run_accept_cycle + longint'(value);
    check(end_cycle <= abort_cycle + bound + 2, $sformatf(
          "key-on ended %0d cycles after the ABORT, bound %0d", end_cycle - abort_cycle, bound));
    info($sformatf("key-on ended %0d cycles after the ABORT", end_cycle - abort_cycle));
  endtask
endclass

// TIMEOUT WITH A DIAGNOSTIC STALL
// Group 3 runs alone in diagnostic mode with 90 stuck cells on collar 7, so its read element
// fills the FIFO and the collar stalls while the host does not pop. The group's timeout is
// longer than its running time but far shorter than the stall, which the timeout must not
// count. The group ends FAIL with every record delivered and none dropped.
class amb_test_sched_timeout_diag extends amb_sched_test_base;
  virtual task run();
    amb_march_prog p = short_prog();
    int unsigned target = 7;
    int unsigned stuck = 90;
    longint limit = 1200;
    int unsigned pops = 0;
    logic [31:0] value;
    longint done_cycle = -1;
    bit used[int unsigned];
    amb_fault_array array;
    if (build != 3) begin
      error("sched_timeout_diag is written for build 3");
      return;
    end
    array = main_array(target);
    for (int unsigned k = 0; k < stuck; k++) begin
      amb_fault_stuck fault;
      int unsigned word;
      do word = $urandom_range(array.words - 1); while (used.exists(word));
      used[word] = 1'b1;
      fault = new(word, $urandom_range(int'(cfg.shape[target].data_bits) - 1), 1'b1);
      array.inject(fault);
    end
    default_config();
    load_user_prog(0, 0, p);
    for (int unsigned g = 0; g < ng; g++) enable[g] = g == collar_group[target];
    set_prog(collar_group[target], 8, p);
    timeout[collar_group[target]] = 32'(limit);
    write_config();
    reg_write_ok(REG_GROUP_CFG + 16'(8 * collar_group[target]), 32'h1 | (32'(8) << 4) |
                 (32'(MODE_REPAIRED) << 8) | (32'(1) << 10));
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR rejected while idle");
    default_expect();
    expect_state[collar_group[target]] = GSTATE_FAIL;
    check_counts = 1'b0;
    check_order = 1'b0;
    clear_events();
    start_tracked_run();

    // Stalled on the full FIFO for far longer than the timeout
    wait_clk(3 * limit);
    reg_expect(REG_FIFO_STATUS, 32'h200, 32'h200, VIA_APB, "FIFO_STATUS full during the stall");
    reg_expect(REG_COLLAR_WINDOW + 16'(256 * target), 32'h8, 32'h8, VIA_APB,
               "collar STATE stalled during the stall");
    poll_groups();
    check(seen_state[collar_group[target]] == GSTATE_RUNNING, $sformatf(
          "group %0d reads %s during the stall", collar_group[target],
          seen_state[collar_group[target]].name()));

    // Drain until the run is over and its trailing records are in
    forever begin
      reg_read(REG_FIFO_STATUS, value);
      if (value[7:0] != 0) begin
        reg_write(REG_FIFO_POP, 32'h1);
        check(!last_err, "POP of a non-empty FIFO answered an error");
        pops++;
        continue;
      end
      if (done_cycle < 0) begin
        reg_read(REG_STATUS, status_word);
        if (!status_word[ST_BUSY] && status_word[ST_DONE]) done_cycle = longint'(env.vif.cycle);
      end
      if (done_cycle >= 0 && longint'(env.vif.cycle) > done_cycle + 1100) break;
      if (longint'(env.vif.cycle) - run_accept_cycle > 200000) begin
        error("diagnostic run not over after 200,000 cycles");
        break;
      end
      wait_clk(16);
    end
    finish_tracked_run(1000);
    check_run("timeout with a diagnostic stall");
    check(pops == stuck, $sformatf("%0d records popped, %0d stuck cells", pops, stuck));
    reg_expect(REG_FIFO_OVERFLOW, 0, '1, VIA_APB, "FIFO_OVERFLOW after a diagnostic run");
    reg_expect(REG_COLLAR_STATUS + 16'(4 * target), 32'h3, 32'h3, VIA_APB,
               "COLLAR_STATUS of the faulty collar");
    reg_read(REG_GROUP_CYCLES + 16'(4 * collar_group[target]), value);
    info($sformatf("group %0d ran %0d cycles with a %0d-cycle timeout, %0d records",
                   collar_group[target], value, limit, pops));
    check(longint'(value) > limit, $sformatf("GROUP_CYCLES %0d, the stall should exceed %0d", value,
                                             limit));
  endtask
endclass

// COMMANDS AND SHADOW WRITES DURING A RUN
class amb_test_sched_run_busy extends amb_sched_test_base;
  virtual task run();
    amb_march_prog p = short_prog();
    amb_march_prog longer = new("w0 r0w1r1");
    logic [31:0] value;
    if (build != 3) begin
      error("sched_run_busy is written for build 3");
      return;
    end
    longer.add(ORDER_UP, "w0");
    longer.add(ORDER_UP, "r0,w1,r1");
    default_config();
    load_user_prog(0, 0, p);
    set_prog(0, 8, p);
    write_config();
    default_expect();
    clear_events();
    start_tracked_run();
    wait_clk(100);

    // RUN, KEYON and FIFO_CLEAR while busy are rejected
    command(CMD_RUN);
    check(last_err, "RUN while busy answered OKAY");
    reg_expect(REG_ERR_STATUS, 32'(1) << ERR_APB_CMD_REJECTED, 32'hF, VIA_APB,
               "ERR_STATUS after a rejected RUN");
    command(CMD_KEYON);
    check(last_err, "KEYON while busy answered OKAY");
    command(CMD_FIFO_CLEAR);
    check(last_err, "FIFO_CLEAR while busy answered OKAY");
    command(CMD_RUN, VIA_TAP);
    check(last_err, "TAP RUN while busy reported no error");
    reg_expect(REG_ERR_STATUS, (32'(1) << ERR_APB_CMD_REJECTED) | (32'(1) << ERR_TAP_CMD_REJECTED),
               32'hF, VIA_APB, "ERR_STATUS after rejected commands from both masters");

    // Shadow writes land in the shadows only
    reg_write_ok(REG_GROUP_CFG + 16'(8 * 0), 32'(0) | (32'(2) << 8));
    reg_write_ok(REG_GROUP_CFG + 16'(8 * 1), 32'(1) | (32'(2) << 4) | (32'(2) << 8));
    reg_write_ok(REG_GROUP_TIMEOUT + 16'(8 * 2), 32'd200);
    reg_write_ok(REG_COLLAR_GROUP + 16'(4 * 0), 32'd3);
    reg_write_ok(REG_COLLAR_GROUP + 16'(4 * 5), 32'd0);
    reg_write_ok(REG_TOGGLE_BUDGET, 32'd60);
    reg_expect(REG_GROUP_CFG + 16'(8 * 1), 32'h221, 32'h7F1, VIA_APB, "GROUP_CFG 1 shadow");
    reg_expect(REG_COLLAR_GROUP + 16'(4 * 0), 32'd3, 32'h7, VIA_APB, "COLLAR_GROUP 0 shadow");
    reg_expect(REG_TOGGLE_BUDGET, 32'd60, 32'hFFFF, VIA_APB, "TOGGLE_BUDGET shadow");

    // The program store is locked while busy
    reg_write(REG_PROG_DESC_LO + 16'(8 * 1), longer.desc_lo(1));
    check(last_err, "PROG_DESC_LO write while busy answered OKAY");
    reg_write(REG_PROG_TABLE, 32'h100);
    check(last_err, "PROG_TABLE write while busy answered OKAY");
    reg_expect(REG_ERR_STATUS, 32'(1) << ERR_ILLEGAL_WRITE, 32'(1) << ERR_ILLEGAL_WRITE, VIA_APB,
               "ERR_STATUS.ILLEGAL_WRITE after store writes while busy");
    reg_expect(REG_PROG_DESC_LO + 16'(8 * 1), p.desc_lo(1), '1, VIA_APB, "store entry 1");

    // The running test is the one RUN latched
    reg_read(REG_STATUS, value);
    check(value[ST_BUSY], "the run ended before the shadow writes were done");
    finish_tracked_run(400000);
    check_run("run with shadow writes");
    check(status_word[ST_PASS], "the run does not pass");
    reg_expect(REG_ERR_STATUS, (32'(1) << ERR_APB_CMD_REJECTED) | (32'(1) << ERR_TAP_CMD_REJECTED),
               32'h3, VIA_APB, "ERR_STATUS stays set after the run");
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    reg_expect(REG_ERR_STATUS, 0, 32'hF, VIA_APB, "ERR_STATUS after W1C");

    // The next RUN takes what was written: group 0 off, group 1 checkerboard, group 2 (collar 4
    // alone) times out, group 3 gains collar 0, budget 60
    default_config();
    set_prog(0, 8, p);
    enable[0] = 1'b0;
    set_prog(1, 2, amb_march_prog::checkerboard());
    timeout[2] = 200;
    collar_group[0] = 3;
    collar_group[5] = 0;
    budget = 60;
    default_expect();
    expect_state[2] = GSTATE_TIMEOUT;
    clear_events();
    tracked_run(400000);
    check_order = 1'b0;
    check_run("run of the shadows");
    check(accesses[4] > 0 && accesses[4] < prog_accesses(prog[2], 4), $sformatf(
          "collar 4 made %0d accesses under a 200-cycle timeout", accesses[4]));
  endtask
endclass

// COLLAR REGROUPING
class amb_test_sched_regroup extends amb_sched_test_base;
  virtual task run();
    amb_march_prog p = short_prog();
    int unsigned traffic = 1;
    longint served;
    default_config();
    load_user_prog(0, 0, p);

    // Every collar in group 0 with a large budget, the other groups enabled and empty
    for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
    for (int unsigned c = 0; c < nc; c++) collar_group[c] = 0;
    budget = 16'hFFFF;
    run_case("all collars in group 0");
    check(status_word[ST_PASS], "all collars in group 0: the run does not pass");

    // One collar per group, the rest in a disabled group that serves functional traffic
    if (ng >= 4 && nc >= 8) begin
      default_config();
      for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
      for (int unsigned c = 0; c < nc; c++) collar_group[c] = ng - 1;
      collar_group[7] = 0;
      collar_group[5] = 1;
      collar_group[2] = 2;
      enable[ng-1] = 1'b0;
      budget = 50;
      for (int unsigned c = 0; c < nc; c++) skip_collar[c] = collar_group[c] == ng - 1;
      write_config();
      default_expect();
      clear_events();
      env.func[traffic].util_pct = 40;
      served = env.func[traffic].reads + env.func[traffic].writes;
      start_tracked_run();
      wait_clk(200);
      served = env.func[traffic].reads + env.func[traffic].writes - served;
      finish_tracked_run(400000);
      env.func[traffic].stop();
      check(served > 20, $sformatf(
            "collar %0d of the disabled group served %0d functional requests in 200 run cycles",
            traffic, served));
      check_run("one collar per group");
      check(status_word[ST_PASS], "one collar per group: the run does not pass");
    end

    // Random grouping and budget from the seed
    default_config();
    for (int unsigned g = 0; g < ng; g++) set_prog(g, 8, p);
    for (int unsigned c = 0; c < nc; c++) collar_group[c] = $urandom_range(ng - 1);
    begin
      int unsigned widest = 0;
      int unsigned total = 0;
      for (int unsigned g = 0; g < ng; g++) begin
        total += width_of(g);
        if (width_of(g) > widest) widest = width_of(g);
      end
      budget = $urandom_range(total, widest);
    end
    run_case("random grouping");
    check(status_word[ST_PASS], "random grouping: the run does not pass");
  endtask
endclass

// DR-11: A SHALLOW COLLAR NEVER WAITS FOR A DEEP ONE
// Collars 0 (4,096 words) and 14 (64 words) of the default build share group 0 for March C-.
// Collar 14 must run its six elements back to back and finish while collar 0 is still in its
// first element.
class amb_test_sched_dr11 extends amb_sched_test_base;
  int unsigned deep = 0;
  int unsigned shallow = 14;

  // One access per cycle inside an element, at most 6 idle cycles between elements
  function void check_turnaround(int unsigned c, amb_march_prog p);
    amb_fault_array array = main_array(c);
    int unsigned depth = int'(cfg.shape[c].words);
    int unsigned index = 0;
    int worst = 0;
    if (array.trace_cycle.size() != prog_accesses(p, c)) begin
      error($sformatf("collar %0d: %0d traced accesses, program makes %0d", c,
                      array.trace_cycle.size(), prog_accesses(p, c)));
      return;
    end
    for (int unsigned e = 0; e < p.num_elems(); e++) begin
      int unsigned count = p.num_ops(e) * depth;
      int bubbles = 0;
      if (e != 0) begin
        int gap = int'(array.trace_cycle[index] - array.trace_cycle[index-1]) - 1;
        if (gap > worst) worst = gap;
        check(gap <= 6, $sformatf("collar %0d: %0d idle cycles before element %0d", c, gap, e));
      end
      for (int unsigned k = index + 1; k < index + count; k++)
        if (array.trace_cycle[k] != array.trace_cycle[k-1] + 1) bubbles++;
      check(bubbles == 0, $sformatf("collar %0d: %0d bubbles inside element %0d", c, bubbles, e));
      index += count;
    end
    info($sformatf("collar %0d: worst turnaround %0d idle cycles", c, worst));
  endfunction

  virtual task run();
    amb_march_prog p = amb_march_prog::march_cm();
    logic [31:0] value;
    longint shallow_end;
    longint deep_element1;
    if (build != 0) begin
      error("sched_dr11 is written for build 0");
      return;
    end
    default_config();
    for (int unsigned g = 0; g < ng; g++) enable[g] = g == 0;
    collar_group[shallow] = 0;
    collar_group[1] = 1;
    write_config();
    default_expect();
    clear_events();
    start_tracked_run();

    // While the deep collar is still in its first element the shallow one is done
    wait_clk(2000);
    reg_read(REG_GROUP_STATUS, value);
    check(value[2:0] == GSTATE_RUNNING, $sformatf("group 0 reads state %0d mid-run", value[2:0]));
    reg_expect(REG_COLLAR_WINDOW + 16'(256 * shallow), 32'h2, 32'h3, VIA_APB,
               "shallow collar STATE (done, not busy) mid-run");
    reg_expect(REG_COLLAR_WINDOW + 16'(256 * shallow + 4 * 4), p.num_elems(), '1, VIA_APB,
               "shallow collar ELEM_COUNT mid-run");
    reg_expect(REG_COLLAR_WINDOW + 16'(256 * deep), 32'h1, 32'h3, VIA_APB,
               "deep collar STATE (busy) mid-run");
    finish_tracked_run(200000);
    check_run("collars 0 and 14 in group 0");
    check_turnaround(shallow, p);
    check_turnaround(deep, p);
    shallow_end = last_access[shallow];
    deep_element1 = main_array(deep).trace_cycle.size() > int'(cfg.shape[deep].words) ?
        main_array(deep).trace_cycle[cfg.shape[deep].words] : -1;
    check(shallow_end < deep_element1, $sformatf(
          "shallow collar's last access at %0d, deep collar's element 1 began at %0d", shallow_end,
          deep_element1));
    check(shallow_end - first_access[shallow] + 1 <= prog_accesses(p, shallow) + 6 * 5,
          $sformatf("shallow collar took %0d cycles for %0d accesses", shallow_end -
                    first_access[shallow] + 1, prog_accesses(p, shallow)));
  endtask
endclass

// RUN END
// A run ends in one cycle E, the last in which a command is rejected. With INT_ENABLE = DONE, irq
// is first high in E + 1, which gives E. INT_STATUS reads INT_DONE from E + 1, and STATUS reads
// BUSY up to E + 1 and the results from E + 2. The key-on pins change in E. RUN_CYCLES and
// KEYON_CYCLES are E - A - 1 for the accept cycle A, which counts the cycles from A + 3 (the
// first in which a read with its wait state can complete) to E + 1. A cycle holds the levels that
// follow its rising edge, and an APB transfer, a command or a read, is in the cycle in which
// PENABLE and PREADY are high.
class amb_run_end_test_base extends amb_sched_test_base;
  typedef struct {
    longint setup;
    longint done;
    logic [31:0] value;
  } amb_poll_t;

  // Pin rises, by cycle
  longint irq_rises[$];
  longint keyon_done_rises[$];
  longint keyon_pass_rises[$];
  logic keyon_done_pin;
  logic keyon_pass_pin;
  bit watching = 1'b0;

  // Expected key-on results
  bit keyon_done_bit = 1'b0;
  bit keyon_pass_bit = 1'b0;

  // Accept cycle to end cycle, per command, from the last poll trial
  longint span[int];

  // Accept cycle, end cycle and RUN_CYCLES or KEYON_CYCLES, per command, of the last ended test
  longint last_accept[int];
  longint last_end[int];
  longint last_count[int];

  // Offsets from the end cycle at which some read or command completed
  bit read_seen[int];
  bit cmd_seen[int];

  // Earliest read showing BUSY 0, DONE 1 or the group's final state (GROUP_STATUS), by the
  // cycle in which it completed, from the end cycle
  longint first_idle_read = 1000;
  longint first_done_read = 1000;
  longint first_final_read = 1000;

  // PINS
  task automatic watch_pins();
    if (watching) return;
    watching = 1'b1;
    fork
      begin
        logic irq_q = 1'b0;
        logic done_q = 1'b0;
        logic pass_q = 1'b0;
        forever begin
          @(negedge env.vif.clk);
          if (env.vif.irq === 1'b1 && irq_q !== 1'b1) irq_rises.push_back(longint'(env.vif.cycle));
          if (env.vif.keyon_done === 1'b1 && done_q !== 1'b1)
            keyon_done_rises.push_back(longint'(env.vif.cycle));
          if (env.vif.keyon_pass === 1'b1 && pass_q !== 1'b1)
            keyon_pass_rises.push_back(longint'(env.vif.cycle));
          irq_q = env.vif.irq;
          done_q = env.vif.keyon_done;
          pass_q = env.vif.keyon_pass;
          keyon_done_pin = env.vif.keyon_done;
          keyon_pass_pin = env.vif.keyon_pass;
        end
      end
    join_none
  endtask

  // First rise after cycle since, -1 for none
  function longint irq_after(longint since);
    foreach (irq_rises[k]) if (irq_rises[k] > since) return irq_rises[k];
    return -1;
  endfunction

  function longint keyon_done_after(longint since);
    foreach (keyon_done_rises[k]) if (keyon_done_rises[k] > since) return keyon_done_rises[k];
    return -1;
  endfunction

  function longint keyon_pass_after(longint since);
    foreach (keyon_pass_rises[k]) if (keyon_pass_rises[k] > since) return keyon_pass_rises[k];
    return -1;
  endfunction

  task automatic wait_cycle(longint at);
    while (longint'(env.vif.cycle) < at) @(negedge env.vif.clk);
  endtask

  // End cycle of the test accepted in cycle since, one ahead of the irq rise
  task automatic wait_end(longint since, longint max_cycles, output longint end_cycle);
    while (irq_after(since) < 0 && longint'(env.vif.cycle) < since + max_cycles) wait_clk(1);
    end_cycle = irq_after(since);
    if (end_cycle < 0) error($sformatf("irq did not rise within %0d cycles", max_cycles));
    else end_cycle--;
  endtask

  // CONFIGURATION
  // A RUN takes the group of the shallowest collar alone, with March C- in repaired and
  // production mode
  function int unsigned small_group();
    int unsigned c_min = 0;
    for (int unsigned c = 1; c < nc; c++)
      if (cfg.shape[c].words < cfg.shape[c_min].words) c_min = c;
    return int'(cfg.shape[c_min].group);
  endfunction

  // Key-on tests short enough to repeat
  function bit short_keyon();
    amb_sched_model sched = new(cfg);
    return sched.keyon_cycles() < 5000;
  endfunction

  task automatic setup(bit core_reset);
    default_config();
    for (int unsigned g = 0; g < ng; g++) enable[g] = g == small_group();
    if (core_reset) begin
      env.core_reset(5);
      wait_clk(30);
      keyon_done_bit = 1'b0;
      keyon_pass_bit = 1'b0;
    end
    write_config();
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_DONE);
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    watch_pins();
  endtask

  function string cmd_text(amb_cmd_e cmd);
    return cmd == CMD_KEYON ? "KEYON" : "RUN";
  endfunction

  // STATUS bits 5:0 while the test of cmd runs and after it has ended. An accepted KEYON clears
  // the key-on results.
  function logic [5:0] busy_word(amb_cmd_e cmd);
    logic [5:0] word = '0;
    word[ST_BUSY] = 1'b1;
    word[ST_KEYON_ACTIVE] = cmd == CMD_KEYON;
    word[ST_KEYON_DONE] = cmd == CMD_KEYON ? 1'b0 : keyon_done_bit;
    word[ST_KEYON_PASS] = cmd == CMD_KEYON ? 1'b0 : keyon_pass_bit;
    return word;
  endfunction

  function logic [5:0] done_word(amb_cmd_e cmd, bit pass);
    logic [5:0] word = '0;
    word[ST_DONE] = 1'b1;
    word[ST_PASS] = pass;
    word[ST_KEYON_DONE] = cmd == CMD_KEYON ? 1'b1 : keyon_done_bit;
    word[ST_KEYON_PASS] = cmd == CMD_KEYON ? pass : keyon_pass_bit;
    return word;
  endfunction

  // POLLING
  // A register read back to back from now until two reads have begun after the irq rise that
  // follows cycle since
  task automatic poll_to_end(logic [15:0] addr, longint since, longint max_cycles,
                             ref amb_poll_t reads[$]);
    int unsigned past = 0;
    bit err;
    reads.delete();
    forever begin
      amb_poll_t r;
      longint rise;
      r.setup = longint'(env.vif.cycle) + 1;
      env.apb.read(addr, r.value, err, 0);
      r.done = longint'(env.apb.last_access_cycle);
      check(!err, $sformatf("read of 0x%04h answered an error", addr));
      reads.push_back(r);
      rise = irq_after(since);
      if (rise >= 0 && r.setup > rise) past++;
      if (past == 2) break;
      if (r.done - since > max_cycles) begin
        error($sformatf("irq did not rise within %0d cycles (0x%04h reads 0x%08h)", max_cycles,
                        addr, r.value));
        break;
      end
    end
  endtask

  // STATUS reads during a test of cmd accepted in cycle accept that ends in end_cycle, each in the
  // cycle in which it completed
  function void check_status_reads(amb_poll_t reads[$], amb_cmd_e cmd, longint accept,
                                   longint end_cycle, bit pass, string what);
    logic [5:0] busy = busy_word(cmd);
    logic [5:0] over = done_word(cmd, pass);
    string to_end = $sformatf("(end cycle %0d)", end_cycle - accept);
    bit ended = 1'b0;
    bit idle = 1'b0;
    foreach (reads[k]) begin
      logic [5:0] value = reads[k].value[5:0];
      string when = $sformatf("%s: STATUS 0x%08h read in cycles %0d to %0d after the %s accept",
                              what, reads[k].value, reads[k].setup - accept,
                              reads[k].done - accept, cmd_text(cmd));
      if (!idle && !value[ST_BUSY] && reads[k].done - end_cycle < first_idle_read)
        first_idle_read = reads[k].done - end_cycle;
      if (!value[ST_BUSY]) idle = 1'b1;
      if (!value[ST_BUSY] && !value[ST_DONE]) begin
        error($sformatf("%s shows BUSY 0 and DONE 0 %s", when, to_end));
      end else if (value[ST_BUSY] && value[ST_DONE]) begin
        error($sformatf("%s shows BUSY 1 and DONE 1 %s", when, to_end));
      end else if (value[ST_BUSY]) begin
        check(value == busy, $sformatf("%s, expected 0x%02h while busy %s", when, busy, to_end));
        check(!ended, $sformatf("%s shows BUSY after a read that showed the end %s", when, to_end));
        check(reads[k].done <= end_cycle + 1, $sformatf(
              "%s completed after the cycle after the end cycle and shows BUSY %s", when, to_end));
      end else begin
        if (!ended && reads[k].done - end_cycle < first_done_read)
          first_done_read = reads[k].done - end_cycle;
        ended = 1'b1;
        check(value == over, $sformatf("%s, expected 0x%02h after the end %s", when, over, to_end));
        check(reads[k].done >= end_cycle + 2, $sformatf(
              "%s completed before the second cycle after the end cycle and shows the end %s",
              when, to_end));
      end
      read_seen[int'(reads[k].done - end_cycle)] = 1'b1;
    end
    check(ended, $sformatf("%s: no STATUS read showed the end", what));
  endfunction

  // Cycle counts, interrupt and key-on results of an ended test of cmd accepted in cycle accept
  task automatic check_results(amb_cmd_e cmd, longint accept, longint end_cycle, bit pass,
                               string what);
    logic [31:0] value;
    reg_read(cmd == CMD_KEYON ? REG_KEYON_CYCLES : REG_RUN_CYCLES, value);
    last_accept[int'(cmd)] = accept;
    last_end[int'(cmd)] = end_cycle;
    last_count[int'(cmd)] = longint'(value);
    check(longint'(value) == end_cycle - accept - 1, $sformatf(
          "%s: %s_CYCLES %0d, the cycles after the accept cycle and before the end cycle are %0d",
          what, cmd_text(cmd), value, end_cycle - accept - 1));
    reg_expect(REG_INT_STATUS, (32'(1) << INT_DONE) | (32'(!pass) << INT_FAIL), 32'h3, VIA_APB,
               {what, " INT_STATUS"});
    if (cmd == CMD_KEYON) begin
      // The accept cleared the pins, and they rise in the end cycle
      check(keyon_done_after(accept) == end_cycle, $sformatf(
            "%s: keyon_done rose in cycle %0d after the accept, the end cycle is %0d", what,
            keyon_done_after(accept) - accept, end_cycle - accept));
      if (pass)
        check(keyon_pass_after(accept) == end_cycle, $sformatf(
              "%s: keyon_pass rose in cycle %0d after the accept, the end cycle is %0d", what,
              keyon_pass_after(accept) - accept, end_cycle - accept));
      keyon_done_bit = 1'b1;
      keyon_pass_bit = pass;
    end
    check(keyon_done_pin === keyon_done_bit && keyon_pass_pin === keyon_pass_bit, $sformatf(
          "%s: keyon_done %b and keyon_pass %b, expected %b and %b", what, keyon_done_pin,
          keyon_pass_pin, keyon_done_bit, keyon_pass_bit));
  endtask

  // One RUN or KEYON with STATUS (or GROUP_STATUS of the run's group) read back to back from
  // phase cycles after the accept to past the end
  task automatic poll_trial(amb_cmd_e cmd, int unsigned phase, bit group_poll,
                            longint max_cycles);
    amb_poll_t reads[$];
    longint accept;
    longint end_cycle;
    int unsigned g = small_group();
    string what = $sformatf("%s polled from phase %0d", cmd_text(cmd), phase);
    if (group_poll) what = {what, " (GROUP_STATUS)"};
    setup(cmd == CMD_KEYON);
    command(cmd);
    accept = longint'(env.apb.last_access_cycle);
    check(!last_err, {what, ": rejected"});
    if (last_err) return;
    // The first GROUP_STATUS read waits for the group widths, which would undo the phase
    wait_clk(group_poll ? 32 + phase : phase);
    poll_to_end(group_poll ? REG_GROUP_STATUS + 16'(4 * g) : REG_STATUS, accept, max_cycles, reads);
    end_cycle = irq_after(accept) - 1;
    if (end_cycle < 0) return;
    span[int'(cmd)] = end_cycle - accept;
    if (group_poll) begin
      // RUNNING, then PASS before the end
      bit final_seen = 1'b0;
      foreach (reads[k]) begin
        amb_gstate_e state = amb_gstate_e'(reads[k].value[2:0]);
        string when = $sformatf("%s: GROUP_STATUS %0d 0x%08h read in cycles %0d to %0d %s", what,
                                g, reads[k].value, reads[k].setup - accept,
                                reads[k].done - accept, "after the accept");
        read_seen[int'(reads[k].done - end_cycle)] = 1'b1;
        if (state == GSTATE_PASS) begin
          if (!final_seen && reads[k].done - end_cycle < first_final_read)
            first_final_read = reads[k].done - end_cycle;
          final_seen = 1'b1;
        end else begin
          check(state == GSTATE_RUNNING && !final_seen, {when, ", expected RUNNING or PASS"});
          check(reads[k].setup < end_cycle, $sformatf("%s, the group still running in the end %s",
                                                      when, "cycle"));
        end
      end
      check(final_seen, $sformatf("%s: no GROUP_STATUS read showed PASS", what));
      reg_expect(REG_GROUP_STATUS + 16'(4 * g), 32'(GSTATE_PASS), 32'h7, VIA_APB,
                 {what, ": GROUP_STATUS"});
    end else begin
      check_status_reads(reads, cmd, accept, end_cycle, 1'b1, what);
    end
    check_results(cmd, accept, end_cycle, 1'b1, what);
    env.forget_all();
  endtask

  // Phases 0 to 3 against the four-cycle period of back-to-back reads put the sampling cycle of
  // some read on every cycle around the end
  task automatic poll_phases(amb_cmd_e cmd, bit group_poll, longint max_cycles);
    read_seen.delete();
    for (int unsigned phase = 0; phase < 4; phase++)
      poll_trial(cmd, phase, group_poll, max_cycles);
    for (int k = -4; k <= 3; k++)
      check(read_seen.exists(k), $sformatf("%s: no %s read completed %0d cycles from the end cycle",
                                           cmd_text(cmd), group_poll ? "GROUP_STATUS" : "STATUS",
                                           k));
  endtask

  // One RUN or KEYON with INT_STATUS read back to back from phase cycles after the accept to past
  // the end: INT_DONE and INT_FAIL 0 up to the end cycle, then INT_DONE 1, and INT_FAIL 1 when an
  // ABORT 100 cycles after the accept made the test fail
  task automatic int_trial(amb_cmd_e cmd, int unsigned phase, bit aborted, longint max_cycles);
    amb_poll_t reads[$];
    longint accept;
    longint end_cycle;
    logic [31:0] over = (32'(1) << INT_DONE) | (32'(aborted) << INT_FAIL);
    string what = $sformatf("%s with INT_STATUS polled from phase %0d", cmd_text(cmd), phase);
    if (aborted) what = {what, ", aborted"};
    setup(cmd == CMD_KEYON);
    command(cmd);
    accept = longint'(env.apb.last_access_cycle);
    check(!last_err, {what, ": rejected"});
    if (last_err) return;
    if (aborted) begin
      // No random idle cycles, so the end cycle keeps its distance from the accept and the phase
      // alone moves the reads
      bit err;
      wait_cycle(accept + 100);
      env.apb.write(REG_CMD, 32'(CMD_ABORT), err, 4'hF, 0);
      check(!err, {what, ": ABORT rejected"});
    end
    wait_clk(phase);
    poll_to_end(REG_INT_STATUS, accept, max_cycles, reads);
    end_cycle = irq_after(accept) - 1;
    if (end_cycle < 0) return;
    foreach (reads[k]) begin
      logic [31:0] expected = reads[k].done > end_cycle ? over : 32'(0);
      logic [31:0] mask = (32'(1) << INT_DONE) | (32'(1) << INT_FAIL);
      check((reads[k].value & mask) == expected, $sformatf(
            "%s: INT_STATUS 0x%08h read in cycles %0d to %0d after the accept, %s %0d, %s 0x%0h",
            what, reads[k].value, reads[k].setup - accept, reads[k].done - accept,
            "end cycle", end_cycle - accept, "expected bits 1:0", expected));
      read_seen[int'(reads[k].done - end_cycle)] = 1'b1;
    end
    check_results(cmd, accept, end_cycle, !aborted, what);
    env.forget_all();
  endtask

  task automatic int_phases(amb_cmd_e cmd, bit aborted, longint max_cycles);
    read_seen.delete();
    for (int unsigned phase = 0; phase < 4; phase++) int_trial(cmd, phase, aborted, max_cycles);
    for (int k = -4; k <= 3; k++)
      check(read_seen.exists(k), $sformatf("%s%s: no INT_STATUS read completed %0d cycles from %s",
                                           cmd_text(cmd), aborted ? " aborted" : "", k,
                                           "the end cycle"));
  endtask

  // FIRST READ AFTER THE ACCEPT
  // The command write and a STATUS read on the pins with no idle cycle between them, so that the
  // read completes in A + 3, the first cycle in which STATUS reads BUSY for the accepted test
  task automatic apb_pins_transfer(bit write, logic [15:0] addr, logic [31:0] wdata,
                                   output logic [31:0] rdata, output bit err,
                                   output longint done);
    int unsigned waits = 0;
    @(negedge env.vif.clk);
    env.vif.psel = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite = write;
    env.vif.paddr = addr;
    env.vif.pwdata = write ? wdata : 32'($urandom);
    env.vif.pstrb = write ? 4'hF : 4'h0;
    env.vif.pprot = 3'($urandom);
    @(negedge env.vif.clk);
    env.vif.penable = 1'b1;
    forever begin
      #1;
      if (env.vif.pready === 1'b1 || waits > 100) break;
      waits++;
      @(negedge env.vif.clk);
    end
    check(env.vif.pready === 1'b1, $sformatf("APB transfer to 0x%04h hung", addr));
    rdata = env.vif.prdata;
    err = env.vif.pslverr;
    done = longint'(env.vif.cycle);
  endtask

  task automatic first_read_trial(amb_cmd_e cmd, longint max_cycles);
    longint accept;
    longint done;
    longint end_cycle;
    logic [31:0] value;
    bit cmd_err;
    bit err;
    string what = $sformatf("%s with STATUS read right after its write", cmd_text(cmd));
    setup(cmd == CMD_KEYON);
    apb_pins_transfer(1'b1, REG_CMD, 32'(cmd), value, cmd_err, accept);
    apb_pins_transfer(1'b0, REG_STATUS, '0, value, err, done);
    @(negedge env.vif.clk);
    env.apb.idle_pins();
    check(!cmd_err, {what, ": rejected"});
    if (cmd_err) return;
    check(!err, {what, ": the read answered an error"});
    check(done == accept + 3, $sformatf("%s: the read completed %0d cycles after the accept, %s",
                                        what, done - accept, "expected 3 (one wait state)"));
    check(value[5:0] == busy_word(cmd), $sformatf(
          "%s: STATUS 0x%08h in cycle %0d after the accept, expected 0x%02h", what, value,
          done - accept, busy_word(cmd)));
    wait_end(accept, max_cycles, end_cycle);
    if (end_cycle < 0) return;
    check_results(cmd, accept, end_cycle, 1'b1, what);
    env.forget_all();
  endtask

  // COMMANDS AROUND THE END
  // A test of first, then second written so that its APB write completes offset cycles from the
  // end cycle of first. It must be rejected up to the end cycle and accepted after it.
  task automatic cmd_trial(amb_cmd_e first, amb_cmd_e second, int offset, longint max_cycles);
    amb_poll_t reads[$];
    longint accept;
    longint end_cycle;
    longint at;
    longint since;
    longint second_end;
    logic [31:0] value;
    bit err;
    bit follows_keyon;
    string what = $sformatf("%s after %s at %0d", cmd_text(second), cmd_text(first), offset);
    setup(first == CMD_KEYON || second == CMD_KEYON);
    command(first);
    accept = longint'(env.apb.last_access_cycle);
    check(!last_err, {what, ": first command rejected"});
    if (last_err) return;

    // One wait state, so a write whose setup follows cycle t completes in t + 3
    wait_cycle(accept + span[int'(first)] + longint'(offset) - 3);
    env.apb.write(REG_CMD, 32'(second), err, 4'hF, 0);
    at = longint'(env.apb.last_access_cycle);
    wait_end(accept, max_cycles, end_cycle);
    if (end_cycle < 0) return;
    cmd_seen[int'(at - end_cycle)] = 1'b1;
    what = $sformatf("%s after %s, its write completing %0d cycles from the end cycle",
                     cmd_text(second), cmd_text(first), at - end_cycle);
    check(err == (at <= end_cycle), $sformatf("%s: %s", what, err ? "rejected" : "accepted"));
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_APB_CMD_REJECTED] == err && !value[ERR_TAP_CMD_REJECTED], $sformatf(
          "%s: ERR_STATUS 0x%0h with PSLVERR %0d", what, value, err));
    reg_write_ok(REG_ERR_STATUS, 32'hF);

    if (err) begin
      // The first test ends as if alone
      poll_to_end(REG_STATUS, accept, max_cycles, reads);
      check_status_reads(reads, first, accept, end_cycle, 1'b1, what);
      check_results(first, accept, end_cycle, 1'b1, what);
    end else begin
      // The first test's INT_DONE came no later than the new accept, and the new test is busy
      check(end_cycle < at, $sformatf(
            "%s: the first test's INT_DONE was set in cycle %0d after its accept, %s", what,
            end_cycle - accept, "not before the new command was accepted"));
      follows_keyon = first == CMD_KEYON;
      if (follows_keyon) begin
        keyon_done_bit = 1'b1;
        keyon_pass_bit = 1'b1;
      end
      since = longint'(env.vif.cycle);
      reg_write_ok(REG_INT_STATUS, 32'hFF);
      if (second == CMD_KEYON && !short_keyon()) begin
        // A long key-on test is aborted once it is seen busy
        reg_read(REG_STATUS, value);
        check(value[5:0] == busy_word(second), $sformatf("%s: STATUS 0x%08h after the accept",
                                                         what, value));
        command(CMD_ABORT);
        check(!last_err, {what, ": ABORT rejected"});
        poll_to_end(REG_STATUS, since, max_cycles, reads);
        second_end = irq_after(since) - 1;
        check_status_reads(reads, second, at, second_end, 1'b0, {what, ", aborted"});
        check_results(second, at, second_end, 1'b0, {what, ", aborted"});
      end else begin
        poll_to_end(REG_STATUS, since, max_cycles, reads);
        second_end = irq_after(since) - 1;
        check_status_reads(reads, second, at, second_end, 1'b1, {what, ", second test"});
        check_results(second, at, second_end, 1'b1, {what, ", second test"});
      end
    end
    env.forget_all();
  endtask

  // Offsets low to high, and again for any that a trial missed
  task automatic cmd_sweep(amb_cmd_e first, amb_cmd_e second, longint max_cycles, int low = -4,
                           int high = 3);
    cmd_seen.delete();
    if (!span.exists(int'(first))) poll_trial(first, 0, 1'b0, max_cycles);
    for (int offset = low; offset <= high; offset++) cmd_trial(first, second, offset, max_cycles);
    for (int offset = low; offset <= high; offset++) begin
      if (!cmd_seen.exists(offset)) cmd_trial(first, second, offset, max_cycles);
      check(cmd_seen.exists(offset), $sformatf(
            "no %s after %s completed %0d cycles from the end cycle",
            cmd_text(second), cmd_text(first), offset));
    end
  endtask
endclass

// STATUS ACROSS THE END
// The RUN of one small group, polled four times with the reads shifted one cycle per trial, and
// GROUP_STATUS of the group polled the same way to time its final state against the end. Then
// INT_STATUS polled the same way, also with an ABORT, and STATUS read right after the RUN's
// write. On a build with a short key-on test the key-on test is polled and read too.
class amb_test_run_end_status extends amb_run_end_test_base;
  // End cycle of the model's schedule of this run, from its start cycle
  function longint model_end();
    amb_sched_model sched = new(cfg);
    bit en[] = new[MAX_GROUPS];
    int unsigned cg[] = new[MAX_COLLARS];
    amb_march_prog progs[] = new[MAX_GROUPS];
    amb_mode_e modes[] = new[MAX_GROUPS];
    amb_run_param_t param = '0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      en[g] = enable[g];
      progs[g] = prog[g];
      modes[g] = MODE_REPAIRED;
    end
    for (int c = 0; c < MAX_COLLARS; c++) cg[c] = collar_group[c];
    param.hammer_count = HAMMER_W'(hammer);
    param.pause_cycles = PAUSE_W'(pause);
    void'(sched.schedule(en, cg, progs, modes, budget, param));
    return sched.run_end;
  endfunction

  virtual task run();
    default_config();
    poll_phases(CMD_RUN, 1'b0, 20000);
    poll_phases(CMD_RUN, 1'b1, 20000);
    info($sformatf("RUN of group %0d ends %0d cycles after its accept, schedule model %0d",
                   small_group(), span[int'(CMD_RUN)], model_end()));
    info($sformatf("last RUN accepted in cycle %0d, end cycle %0d, RUN_CYCLES %0d",
                   last_accept[int'(CMD_RUN)], last_end[int'(CMD_RUN)], last_count[int'(CMD_RUN)]));

    // The specification does not say in which cycle GROUP_STATUS shows a retirement, so the
    // last retirement to the end of the run is measured, not checked
    info($sformatf("earliest read completion showing GROUP_STATUS PASS %0d, %s %0d, %s %0d",
                   first_final_read, "STATUS BUSY 0", first_idle_read, "STATUS DONE",
                   first_done_read));
    int_phases(CMD_RUN, 1'b0, 20000);
    int_phases(CMD_RUN, 1'b1, 20000);
    first_read_trial(CMD_RUN, 20000);

    if (short_keyon()) begin
      poll_phases(CMD_KEYON, 1'b0, 20000);
      info($sformatf("key-on test ends %0d cycles after its accept", span[int'(CMD_KEYON)]));
      info($sformatf("last KEYON accepted in cycle %0d, end cycle %0d, KEYON_CYCLES %0d",
                     last_accept[int'(CMD_KEYON)], last_end[int'(CMD_KEYON)],
                     last_count[int'(CMD_KEYON)]));
      int_phases(CMD_KEYON, 1'b0, 20000);
      first_read_trial(CMD_KEYON, 20000);
    end
  endtask
endclass

// COMMANDS AROUND THE END
// A RUN and a KEYON written so that their APB writes complete from four cycles before to three
// after the end cycle, after a RUN and, on a build with a short key-on test, after a key-on test
class amb_test_run_end_cmd extends amb_run_end_test_base;
  virtual task run();
    default_config();
    cmd_sweep(CMD_RUN, CMD_RUN, 20000);
    cmd_sweep(CMD_RUN, CMD_KEYON, 20000);
    if (short_keyon()) begin
      cmd_sweep(CMD_KEYON, CMD_KEYON, 20000);
      cmd_sweep(CMD_KEYON, CMD_RUN, 20000);
    end
  endtask
endclass

// THE END OF A LONG KEY-ON TEST
// A key-on test polled from one phase, then a RUN written in its end cycle and in the cycle
// after it. The full variant polls from all four phases and writes the RUN from four cycles
// before to three after the end cycle.
class amb_test_run_end_keyon extends amb_run_end_test_base;
  bit full = 1'b0;

  virtual task run();
    amb_sched_model sched = new(cfg);
    longint limit = 2 * sched.keyon_cycles() + 2000;
    default_config();
    if (full) poll_phases(CMD_KEYON, 1'b0, limit);
    else poll_trial(CMD_KEYON, 0, 1'b0, limit);
    void'(sched.keyon_cycles());
    info($sformatf("key-on test ends %0d cycles after its accept, schedule model %0d",
                   span[int'(CMD_KEYON)], sched.run_end));
    info($sformatf("last KEYON accepted in cycle %0d, end cycle %0d, KEYON_CYCLES %0d",
                   last_accept[int'(CMD_KEYON)], last_end[int'(CMD_KEYON)],
                   last_count[int'(CMD_KEYON)]));
    if (full) cmd_sweep(CMD_KEYON, CMD_RUN, limit);
    else cmd_sweep(CMD_KEYON, CMD_RUN, limit, 0, 1);
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_sched_test_create(string name);
  case (name)
    "sched_first_fit": begin
      amb_test_sched_first_fit test = new();
      return test;
    end
    "sched_over_budget": begin
      amb_test_sched_over_budget test = new();
      return test;
    end
    "sched_timeout": begin
      amb_test_sched_timeout test = new();
      return test;
    end
    "sched_timeout_diag": begin
      amb_test_sched_timeout_diag test = new();
      return test;
    end
    "sched_abort": begin
      amb_test_sched_abort test = new();
      return test;
    end
    "sched_run_busy": begin
      amb_test_sched_run_busy test = new();
      return test;
    end
    "sched_regroup": begin
      amb_test_sched_regroup test = new();
      return test;
    end
    "sched_dr11": begin
      amb_test_sched_dr11 test = new();
      return test;
    end
    "run_end_status": begin
      amb_test_run_end_status test = new();
      return test;
    end
    "run_end_cmd": begin
      amb_test_run_end_cmd test = new();
      return test;
    end
    "run_end_keyon": begin
      amb_test_run_end_keyon test = new();
      return test;
    end
    "run_end_keyon_full": begin
      amb_test_run_end_keyon test = new();
      test.full = 1'b1;
      return test;
    end
    default: return null;
  endcase
endfunction
