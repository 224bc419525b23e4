// STATUS and the key-on pins from the first cycles after an accepted RUN or KEYON.

// STATUS AT THE START
// A RUN or KEYON is written 20 to 200 cycles after the earlier test has ended, and STATUS reads
// follow the accepted write back to back from phase cycles after its accept cycle A. With the one
// wait state of a local register a read completes every third cycle, so phases 0 to 2 together
// complete a read in every cycle from A + 3 to A + WINDOW, A + 3 being the earliest that a master
// can reach behind the write. Every read must show the new test's word in all 32 bits: DONE, PASS
// and, for a KEYON, the key-on results cleared, and KEYON_ACTIVE equal to BUSY. A long key-on test
// is aborted after the window. The test polls on to the end and checks the end as in the base.
class amb_status_start_test_base extends amb_run_end_test_base;
  localparam int WINDOW = 45;  // cycles after the accept in which every read is checked
  localparam int unsigned PHASES = 3;

  // The earlier test, as STATUS shows it
  bit done_bit = 1'b0;
  bit pass_bit = 1'b0;
  string prior_key = "the reset";
  string prior = "after the reset";

  // Test state that STATUS reflects
  amb_fuse_state_e fuse_state;
  int unsigned target;  // shallowest collar, the one that carries the fault

  // Completion cycles after the accept and phases run, per command and earlier test
  bit completions[string][int];
  bit phases_run[string][int];

  // Key-on pins at every cycle of a trial, {keyon_pass, keyon_done}
  longint pin_cycle[$];
  logic [1:0] pin_value[$];
  int unsigned pin_run = 0;

  // SETUP
  task automatic begin_test();
    bit [31:0] words[];
    int unsigned set_words = 0;
    default_config();
    target = 0;
    for (int unsigned c = 1; c < nc; c++)
      if (cfg.shape[c].words < cfg.shape[target].words) target = c;
    setup(1'b0);

    // No fuse word is programmed, so the load ends blank
    env.fuse_read(words);
    foreach (words[w]) if (words[w] != 0) set_words++;
    check(set_words == 0, $sformatf("the fuse array has %0d programmed words at the start",
                                    set_words));
    fuse_state = FUSE_BLANK;
    info($sformatf("RUN of group %0d, faults on collar %0d (%0d x %0d)", small_group(), target,
                   cfg.shape[target].words, cfg.shape[target].data_bits));
  endtask

  // A stuck-at-1 cell in the main array of the target collar, or none
  function void set_fault(bit on);
    amb_fault_array array = main_array(target);
    array.clear_faults();
    if (on) begin
      amb_fault_stuck fault = new($urandom_range(array.words - 1),
                                  $urandom_range(int'(cfg.shape[target].data_bits) - 1), 1'b1);
      array.inject(fault);
      info($sformatf("collar %0d: %s", target, fault.describe()));
    end
  endfunction

  // The model's March C- in repaired mode on the target collar's array as it stands. The other
  // collars carry no fault, so this decides a RUN of the group and a key-on test alike.
  function bit predict_pass();
    amb_fault_array spare = sram_get(target, 1'b1);
    amb_march_interp model = new(cfg.shape[target], target, main_array(target).clone(),
                                 spare != null ? spare.clone() : null);
    model.run(amb_march_prog::march_cm(), MODE_REPAIRED);
    return model.records.size() == 0;
  endfunction

  // EXPECTED STATUS
  function logic [31:0] status_base();
    return 32'(fuse_state) << ST_FUSE_STATE;
  endfunction

  // Before the write, from the earlier test
  function logic [31:0] status_before();
    logic [31:0] value = status_base();
    value[ST_DONE] = done_bit;
    value[ST_PASS] = pass_bit;
    value[ST_KEYON_DONE] = keyon_done_bit;
    value[ST_KEYON_PASS] = keyon_pass_bit;
    return value;
  endfunction

  function logic [31:0] status_busy(amb_cmd_e cmd);
    logic [31:0] value = status_base();
    value[ST_BUSY] = 1'b1;
    value[ST_KEYON_ACTIVE] = cmd == CMD_KEYON;
    value[ST_KEYON_DONE] = cmd == CMD_KEYON ? 1'b0 : keyon_done_bit;
    value[ST_KEYON_PASS] = cmd == CMD_KEYON ? 1'b0 : keyon_pass_bit;
    return value;
  endfunction

  function logic [31:0] status_end(amb_cmd_e cmd, bit pass);
    logic [31:0] value = status_base();
    value[ST_DONE] = 1'b1;
    value[ST_PASS] = pass;
    value[ST_KEYON_DONE] = cmd == CMD_KEYON ? 1'b1 : keyon_done_bit;
    value[ST_KEYON_PASS] = cmd == CMD_KEYON ? pass : keyon_pass_bit;
    return value;
  endfunction

  function string status_text(logic [31:0] value);
    string names[7] = '{"BUSY", "DONE", "PASS", "KEYON_ACTIVE", "KEYON_DONE", "KEYON_PASS",
                        "ONLINE_ACTIVE"};
    string text = "";
    foreach (names[k]) if (value[k]) text = {text, names[k], " "};
    text = {text, $sformatf("FUSE_STATE %0d", value[ST_FUSE_STATE+:2])};
    if (value[ST_FUSE_BUSY]) text = {text, " FUSE_BUSY"};
    if ((value & ~32'h0000_077F) != 0) text = {text, " and unlisted bits"};
    return text;
  endfunction

  function string status_diff(logic [31:0] seen, logic [31:0] expected);
    return $sformatf("0x%08h (%s), expected 0x%08h (%s)", seen, status_text(seen), expected,
                     status_text(expected));
  endfunction

  // EARLIER TEST
  function void note_end(amb_cmd_e cmd, bit pass, bit aborted);
    done_bit = 1'b1;
    pass_bit = pass;
    if (cmd == CMD_RUN) prior_key = pass ? "a RUN that passed" : "a RUN that failed";
    else if (aborted) prior_key = "an aborted key-on test";
    else prior_key = pass ? "a key-on test that passed" : "a key-on test that failed";
    prior = {"after ", prior_key};
  endfunction

  // APB BURST
  // One transfer with its setup phase at the next falling edge. The pins stay as they are after
  // it, so that a transfer called next follows it with no idle cycle, which the driver always
  // inserts.
  task automatic bus_transfer(bit write, logic [15:0] addr, logic [31:0] wdata,
                              output amb_poll_t r, output bit err);
    virtual amb_tb_if vif = env.vif;
    int unsigned waits = 0;
    @(negedge vif.clk);
    r.setup = longint'(vif.cycle);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      #1;
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits > env.apb.wait_limit) begin
        error($sformatf("APB transfer to 0x%04h hung, PREADY low for %0d cycles", addr, waits));
        break;
      end
      @(negedge vif.clk);
    end
    r.value = vif.prdata;
    r.done = longint'(vif.cycle);
    err = vif.pslverr;
  endtask

  task automatic bus_idle();
    @(negedge env.vif.clk);
    env.apb.idle_pins();
  endtask

  // KEY-ON PINS
  task automatic pins_start();
    pin_cycle.delete();
    pin_value.delete();
    pin_run++;
    fork
      begin
        int unsigned run_id = pin_run;
        while (pin_run == run_id) begin
          @(negedge env.vif.clk);
          if (pin_run != run_id) break;
          pin_cycle.push_back(longint'(env.vif.cycle));
          pin_value.push_back({env.vif.keyon_pass, env.vif.keyon_done});
        end
      end
    join_none
  endtask

  function void pins_stop();
    pin_run++;
  endfunction

  // The pins keep the earlier results up to the accept cycle and through a RUN. A KEYON clears
  // them, and the specification gives no cycle for that, so the cycle after the accept may show
  // either value and is only reported. From the end cycle they show the new results.
  function void check_pins(amb_cmd_e cmd, longint accept, longint end_cycle, bit pass,
                           string what);
    logic [1:0] earlier = {keyon_pass_bit, keyon_done_bit};
    logic [1:0] later = cmd == CMD_KEYON ? {pass, 1'b1} : earlier;
    longint fall = -1;
    int unsigned bad = 0;
    string first = "";
    foreach (pin_cycle[k]) begin
      longint at = pin_cycle[k] - accept;
      logic [1:0] value = pin_value[k];
      logic [1:0] want;
      string span;
      if (at <= 0) begin
        want = earlier;
        span = "up to the accept cycle";
      end else if (pin_cycle[k] >= end_cycle) begin
        want = later;
        span = "from the end cycle";
      end else if (cmd == CMD_RUN) begin
        want = earlier;
        span = "while a RUN is busy";
      end else begin
        if (fall < 0 && value !== earlier) fall = at;
        if (at == 1 && value === earlier) continue;
        want = 2'b00;
        span = "from the cycle after the accept to the cycle before the end";
      end
      if (value !== want) begin
        if (bad == 0)
          first = $sformatf(
              "%s: keyon_done %b and keyon_pass %b in cycle %0d after the accept, %s %b and %b %s",
              what, value[0], value[1], at, "expected", want[0], want[1], span);
        bad++;
      end
    end
    check(pin_cycle.size() != 0 && pin_cycle[0] <= accept, {what, ": key-on pins not sampled"});
    check(bad == 0, $sformatf("%s (end cycle %0d, %0d cycles wrong)", first, end_cycle - accept,
                              bad));
    if (cmd == CMD_KEYON && earlier != 2'b00)
      info($sformatf("%s: key-on pins first changed in cycle %0d after the accept", what, fall));
  endfunction

  // STATUS READS
  // A read shows STATUS of one cycle from its setup to its completion
  function void check_reads(amb_poll_t reads[$], amb_cmd_e cmd, longint accept, longint end_cycle,
                            bit pass, string what, string series);
    logic [31:0] busy = status_busy(cmd);
    logic [31:0] over = status_end(cmd, pass);
    foreach (reads[k]) begin
      amb_poll_t r = reads[k];
      string when = $sformatf("%s: STATUS read set up %0d and completing %0d cycles after the accept",
                              what, r.setup - accept, r.done - accept);
      string to_end = $sformatf("(end cycle %0d)", end_cycle - accept);
      check(r.done == r.setup + 2, $sformatf("%s took %0d wait states, expected 1", when,
                                             r.done - r.setup - 1));
      if (r.done < end_cycle)
        check(r.value == busy, $sformatf("%s returned %s while busy %s", when,
                                         status_diff(r.value, busy), to_end));
      else if (r.setup >= end_cycle)
        check(r.value == over, $sformatf("%s returned %s after the end %s", when,
                                         status_diff(r.value, over), to_end));
      else
        check(r.value == busy || r.value == over, $sformatf(
              "%s returned 0x%08h (%s), expected 0x%08h or, across the end, 0x%08h %s", when,
              r.value, status_text(r.value), busy, over, to_end));
      if (r.done - accept <= longint'(WINDOW)) completions[series][int'(r.done - accept)] = 1'b1;
    end
  endfunction

  // ONE START
  // cmd written behind the earlier test, reads from phase cycles after the accept. With
  // abort_test the test is aborted once the window is read.
  task automatic start_trial(amb_cmd_e cmd, int unsigned phase, bit abort_test,
                             longint max_cycles);
    amb_poll_t window[$];
    amb_poll_t reads[$];
    amb_poll_t r;
    logic [31:0] value;
    longint accept;
    longint end_cycle;
    bit err;
    bit pass = !abort_test && predict_pass();
    string series = {cmd_text(cmd), " after ", prior_key};
    string what = $sformatf("%s with reads from phase %0d %s", cmd_text(cmd), phase, prior);
    if (abort_test) what = {what, ", aborted after the reads"};
    phases_run[series][phase] = 1'b1;

    reg_write_ok(REG_INT_STATUS, 32'hFF);
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    reg_read(REG_STATUS, value);
    check(value == status_before(), $sformatf("%s: STATUS before the write is %s", what,
                                              status_diff(value, status_before())));
    pins_start();
    wait_clk($urandom_range(197, 17));

    // The write, then reads with no idle cycle between them
    bus_transfer(1'b1, REG_CMD, 32'(cmd), r, err);
    accept = r.done;
    if (err) begin
      bus_idle();
      pins_stop();
      error($sformatf("%s: the %s write answered PSLVERR", what, cmd_text(cmd)));
      return;
    end
    repeat (phase) bus_idle();
    do begin
      bus_transfer(1'b0, REG_STATUS, '0, r, err);
      check(!err, $sformatf("%s: STATUS read answered PSLVERR", what));
      window.push_back(r);
    end while (r.done < accept + longint'(WINDOW));
    bus_idle();

    if (abort_test) begin
      command(CMD_ABORT);
      check(!last_err, {what, ": ABORT rejected"});
    end
    poll_to_end(REG_STATUS, accept, max_cycles, reads);
    pins_stop();
    end_cycle = irq_after(accept) - 1;
    if (end_cycle < 0) return;

    info($sformatf("%s: first read 0x%08h, end cycle %0d after the accept", what,
                   window[0].value, end_cycle - accept));
    check_reads(window, cmd, accept, end_cycle, pass, what, series);
    check_reads(reads, cmd, accept, end_cycle, pass, what, series);
    check_pins(cmd, accept, end_cycle, pass, what);
    check_results(cmd, accept, end_cycle, pass, what);
    note_end(cmd, pass, abort_test);
    env.forget_all();
  endtask

  // A read completed in every cycle of the window in the sequences run at every phase
  function void check_sweep(string series);
    check(phases_run.exists(series) && phases_run[series].size() == PHASES, $sformatf(
          "%s was not run at each of %0d phases", series, PHASES));
    if (!completions.exists(series)) return;
    for (int k = 3; k <= WINDOW; k++)
      check(completions[series].exists(k), $sformatf(
            "%s: no STATUS read completed %0d cycles after the accept", series, k));
  endfunction
endclass

// AFTER A RUN
// RUN and KEYON after a RUN that passed and after one that failed on a stuck cell, and a RUN after
// each of the key-on tests. A key-on test that is not short is aborted after the reads.
class amb_test_status_start_run extends amb_status_start_test_base;
  virtual task run();
    amb_sched_model sched = new(cfg);
    longint limit = 2 * sched.keyon_cycles() + 2000;
    bit abort_keyon = !short_keyon();
    string keyon_key;
    begin_test();

    start_trial(CMD_RUN, 0, 1'b0, limit);
    for (int unsigned phase = 0; phase < PHASES; phase++) start_trial(CMD_RUN, phase, 1'b0, limit);
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      start_trial(CMD_KEYON, phase, abort_keyon, limit);
      keyon_key = prior_key;
      start_trial(CMD_RUN, phase, 1'b0, limit);
    end

    // Failed runs
    set_fault(1'b1);
    start_trial(CMD_RUN, 0, 1'b0, limit);
    check(!pass_bit, "a RUN over a stuck cell passed, so no failed run is tested");
    for (int unsigned phase = 0; phase < PHASES; phase++) start_trial(CMD_RUN, phase, 1'b0, limit);
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      set_fault(1'b0);
      start_trial(CMD_KEYON, phase, abort_keyon, limit);
      set_fault(1'b1);
      start_trial(CMD_RUN, phase, 1'b0, limit);
    end
    set_fault(1'b0);
    start_trial(CMD_RUN, 1, 1'b0, limit);

    check_sweep("RUN after a RUN that passed");
    check_sweep("KEYON after a RUN that passed");
    check_sweep("RUN after a RUN that failed");
    check_sweep("KEYON after a RUN that failed");
    check_sweep({"RUN after ", keyon_key});
  endtask
endclass

// AFTER A KEY-ON TEST
// The strap key-on test at power-up, then KEYON and RUN after a key-on test that passed, the
// first KEYON right behind the strap test. Every phase needs a passing key-on test ahead of it,
// so on a build whose key-on test is not short the full variant sweeps the phases and the other
// runs phase 0. Aborted key-on tests close it.
class amb_test_status_start_keyon extends amb_status_start_test_base;
  bit full = 1'b0;

  function new();
    keyon_strap = 1'b1;
  endfunction

  // The strap test, running when the test begins
  task automatic strap_end(longint max_cycles);
    amb_poll_t reads[$];
    longint since = longint'(env.vif.cycle);
    longint end_cycle;
    string what = "strap key-on test, cycles counted from the first poll";
    poll_to_end(REG_STATUS, since, max_cycles, reads);
    end_cycle = irq_after(since) - 1;
    if (end_cycle < 0) return;
    check_reads(reads, CMD_KEYON, since, end_cycle, predict_pass(), what, "strap");
    check(keyon_done_after(since) == end_cycle && keyon_pass_after(since) == end_cycle, $sformatf(
          "%s: keyon_done and keyon_pass rose in cycles %0d and %0d, the end cycle is %0d", what,
          keyon_done_after(since), keyon_pass_after(since), end_cycle));
    reg_expect(REG_INT_STATUS, 32'(1) << INT_DONE, 32'h3, VIA_APB, {what, " INT_STATUS"});
    keyon_done_bit = 1'b1;
    keyon_pass_bit = predict_pass();
    note_end(CMD_KEYON, keyon_pass_bit, 1'b0);
    prior = "after the strap key-on test, which passed";
    info($sformatf("strap key-on test ended in cycle %0d", end_cycle));
    env.forget_all();
  endtask

  virtual task run();
    amb_sched_model sched = new(cfg);
    longint limit = 2 * sched.keyon_cycles() + 2000;
    int unsigned phases = full || short_keyon() ? PHASES : 1;
    begin_test();
    strap_end(limit);

    for (int unsigned phase = 0; phase < phases; phase++)
      start_trial(CMD_KEYON, phase, 1'b0, limit);
    for (int unsigned phase = 0; phase < phases; phase++) begin
      start_trial(CMD_RUN, phase, 1'b0, limit);
      if (phase + 1 < phases) start_trial(CMD_KEYON, phase, 1'b0, limit);
    end

    // Aborted key-on tests
    start_trial(CMD_KEYON, 0, 1'b1, limit);
    for (int unsigned phase = 0; phase < PHASES; phase++) start_trial(CMD_KEYON, phase, 1'b1, limit);
    start_trial(CMD_RUN, 0, 1'b0, limit);

    if (phases == PHASES) begin
      check_sweep("KEYON after a key-on test that passed");
      check_sweep("RUN after a key-on test that passed");
    end
    check_sweep("KEYON after an aborted key-on test");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_status_start_test_create(string name);
  case (name)
    "status_start_run": begin
      amb_test_status_start_run test = new();
      return test;
    end
    "status_start_keyon": begin
      amb_test_status_start_keyon test = new();
      return test;
    end
    "status_start_keyon_full": begin
      amb_test_status_start_keyon test = new();
      test.full = 1'b1;
      return test;
    end
    default: return null;
  endcase
endfunction
