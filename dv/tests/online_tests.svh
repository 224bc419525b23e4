// ONLINE TEST BASE
// Each collar's main macro is taken as found at ONLINE_START; once the collars have released
// after ONLINE_STOP, every word must hold that value with the functional writes applied, which
// the functional scoreboard holds per byte. Waits are measured by the functional drivers.
class amb_online_test_base extends amb_repair_test_base;
  amb_online_model models[];
  amb_word_t spare_found[][];
  longint unsigned start_cycle;
  int unsigned rate;
  int unsigned threshold;
  logic [63:0] mask;

  function logic [63:0] all_collars();
    return (64'h1 << cfg.num_collars) - 1;
  endfunction

  // +ONLINE_MASK=<hex> narrows every mask, to look at some collars alone while diagnosing
  task automatic online_config(int unsigned rate, int unsigned threshold, logic [63:0] mask);
    logic [63:0] limit;
    if ($value$plusargs("ONLINE_MASK=%h", limit)) begin
      mask &= limit;
      info($sformatf("online mask narrowed to 0x%016h", mask));
    end
    this.rate = rate;
    this.threshold = threshold;
    this.mask = mask;
    reg_write_ok(REG_ONLINE_CTRL, 32'(rate & 16'hFFFF) | (32'(threshold & 8'hFF) << 16));
    reg_write_ok(REG_ONLINE_MASK_LO, mask[31:0]);
    reg_write_ok(REG_ONLINE_MASK_HI, mask[63:32]);
  endtask

  // Macros as found, and the scoreboards emptied so that they hold only later writes
  function void take_found();
    models = new[cfg.num_collars];
    spare_found = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array spare = spare_array(c);
      models[c] = new(cfg.shape[c], c);
      models[c].start(main_array(c));
      if (spare != null) spare_found[c] = spare.cells;
      env.func[c].forget();
    end
  endfunction

  task automatic online_start();
    logic [31:0] value;
    take_found();
    command(CMD_ONLINE_START);
    check(!last_err, "ONLINE_START rejected");
    start_cycle = env.vif.cycle;
    reg_read(REG_STATUS, value);
    check(value[ST_ONLINE_ACTIVE], $sformatf("STATUS 0x%08h after ONLINE_START", value));
    reg_read(REG_ONLINE_STATUS, value);
    check(value[0] && !value[1], $sformatf("ONLINE_STATUS 0x%08h after ONLINE_START", value));
  endtask

  task automatic online_stop(longint unsigned max_cycles = 20000);
    logic [31:0] value;
    longint unsigned start = env.vif.cycle;
    command(CMD_ONLINE_STOP);
    check(!last_err, "ONLINE_STOP rejected");
    forever begin
      reg_read(REG_STATUS, value);
      if (!value[ST_ONLINE_ACTIVE]) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("online test still active %0d cycles after ONLINE_STOP", max_cycles));
        break;
      end
    end
    reg_read(REG_ONLINE_STATUS, value);
    check(!value[0], $sformatf("ONLINE_STATUS 0x%08h after the collars released", value));
    foreach (env.func[c]) begin
      logic [31:0] state;
      reg_read(window(c, 40), state);
      check(!state[0], $sformatf("collar %0d: ONLINE_STATE 0x%08h busy after the release", c,
                                 state));
    end
  endtask

  task automatic passes_of(int unsigned c, output int unsigned passes, output bit err);
    logic [31:0] value;
    reg_read(window(c, 40), value);
    passes = value[31:16];
    err = value[1];
  endtask

  // Poll until every collar of the mask has finished at least the given passes
  task automatic wait_passes(logic [63:0] which, int unsigned want, longint unsigned max_cycles);
    longint unsigned start = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
        int unsigned passes;
        bit err;
        if (!which[c]) continue;
        passes_of(c, passes, err);
        if (passes < want) all = 1'b0;
      end
      if (all) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("online passes: fewer than %0d after %0d cycles", want, max_cycles));
        break;
      end
      wait_clk(1000);
    end
  endtask

  // Per collar: passes within the bound, no error unless expected, signatures equal. The engines
  // go on while the windows are read, so the bound takes the cycles up to each collar's own read.
  task automatic check_collars(logic [63:0] which, bit expect_err[int unsigned]);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      logic [31:0] state;
      logic [31:0] error_word;
      logic [31:0] expected;
      logic [31:0] observed;
      longint unsigned elapsed;
      bit want_err = expect_err.exists(c) && expect_err[c];
      reg_read(window(c, 40), state);
      elapsed = env.vif.cycle - start_cycle;
      reg_read(window(c, 41), error_word);
      if (!which[c]) begin
        check(state == 0 && error_word == 0, $sformatf(
              "collar %0d outside the mask: ONLINE_STATE 0x%08h ONLINE_ERROR 0x%08h", c, state,
              error_word));
        continue;
      end
      check(state[1] == want_err && error_word[31] == want_err, $sformatf(
            "collar %0d: ONLINE_STATE 0x%08h ONLINE_ERROR 0x%08h, error %0d expected", c, state,
            error_word, want_err));
      check(longint'(state[31:16]) <= models[c].max_passes(rate, elapsed), $sformatf(
            "collar %0d: %0d passes in %0d cycles at rate %0d, at most %0d possible", c,
            state[31:16], elapsed, rate, models[c].max_passes(rate, elapsed)));
      // Both signatures of one pass: the pass count must not move across the two reads
      if (state[31:16] != 0 && !want_err) begin
        bit same_pass = 1'b0;
        for (int attempt = 0; attempt < 8 && !same_pass; attempt++) begin
          logic [31:0] first;
          logic [31:0] last;
          reg_read(window(c, 40), first);
          reg_read(window(c, 42), expected);
          reg_read(window(c, 43), observed);
          reg_read(window(c, 40), last);
          same_pass = first[31:16] == last[31:16];
        end
        if (same_pass)
          check(expected == observed, $sformatf(
                "collar %0d: pass signatures differ without an error (expected 0x%08h, observed 0x%08h)",
                c, expected, observed));
        else info($sformatf("collar %0d: passes too short to read both signatures of one", c));
      end
    end
  endtask

  // After the release: every word as found with the functional writes applied, the spare-row
  // macros untouched, and the summed pass count equal to the collars' own
  task automatic check_as_found(logic [63:0] which);
    int unsigned sum = 0;
    logic [31:0] value;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array spare = spare_array(c);
      string report;
      int unsigned errors;
      int unsigned passes;
      bit err;
      foreach (env.func[c].mem[a])
        models[c].write(a, env.func[c].mem[a], env.func[c].known_bits(a));
      errors = models[c].compare(main_array(c), report);
      check(errors == 0, $sformatf("collar %0d: %0d words not as found after the online test:%s",
                                   c, errors, report));
      if (spare != null)
        check(spare.cells == spare_found[c], $sformatf("collar %0d: spare-row macro changed", c));
      passes_of(c, passes, err);
      if (mask[c]) sum += passes;
    end
    reg_read(REG_ONLINE_STATUS, value);
    check(value[31:16] == (sum > 16'hFFFF ? 16'hFFFF : sum), $sformatf(
          "ONLINE_STATUS passes %0d, the windows of the collars in the mask sum to %0d",
          value[31:16], sum));
  endtask

  // Every word written read back through the functional port
  task automatic read_back(logic [63:0] which);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!which[c]) continue;
      foreach (env.func[c].mem_known[a]) env.func[c].push_read(a);
    end
    foreach (env.func[c]) env.func[c].wait_idle(400000);
  endtask

  task automatic traffic(logic [63:0] which, int unsigned util, int unsigned hot);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!which[c]) continue;
      env.func[c].addr_lo = 0;
      env.func[c].addr_hi = (hot == 0 || hot > env.func[c].words) ? env.func[c].words - 1 : hot - 1;
      env.func[c].util_pct = util;
      env.func[c].random_be = 1'b1;
      env.func[c].check_waits = 1'b1;
    end
  endtask

  // HOT WORDS THAT FOLLOW THE ENGINE
  // Hot-word traffic for the given cycles. Collars of 256 words or fewer use words 0 to hot - 1,
  // which their short passes reach again and again. On a deeper collar a pass at rate 0 takes
  // tens of thousands of cycles or more (about 400,000 on the 65,536-word shape), so its hot
  // words are instead a window kept a few words ahead of the engine. The engine walks its words
  // upwards, and every access at the main macro outside the window is the engine's, so the last
  // of them gives its position; once it is past the window, the window moves ahead of it again.
  // windows_passed counts, per collar, the windows the engine went through.
  localparam int unsigned FIXED_HOT_WORDS = 256;
  localparam int unsigned WINDOW_GAP = 8;  // words between the engine and the next window
  int unsigned windows_passed[int unsigned];

  function bit follows_engine(int unsigned c);
    return cfg.shape[c].words > FIXED_HOT_WORDS;
  endfunction

  // Logical word of the last main-macro access outside [lo, lo + hot), or -1
  function int engine_position(int unsigned c, int unsigned lo, int unsigned hot);
    amb_repair_map mapping = new(cfg.shape[c]);
    amb_fault_array main = main_array(c);
    int position = -1;
    foreach (main.access_log[i]) begin
      int unsigned word = mapping.logical_word(main.access_log[i].word);
      if (word < lo || word >= lo + hot) position = word;
    end
    main.access_log.delete();
    return position;
  endfunction

  function int unsigned window_after(int unsigned c, int unsigned position, int unsigned hot);
    int unsigned lo = (position + WINDOW_GAP) % cfg.shape[c].words;
    return lo + hot > cfg.shape[c].words ? 0 : lo;
  endfunction

  function void set_window(int unsigned c, int unsigned lo, int unsigned hot, int unsigned util);
    env.func[c].addr_lo = lo;
    env.func[c].addr_hi = lo + hot - 1;
    env.func[c].util_pct = util;
    env.func[c].random_be = 1'b1;
    env.func[c].check_waits = 1'b1;
  endfunction

  task automatic hot_traffic(logic [63:0] which, int unsigned util, int unsigned hot,
                             longint unsigned cycles);
    logic [63:0] follow = '0;
    int unsigned lo[int unsigned];
    longint unsigned start;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (which[c] && follows_engine(c)) follow[c] = 1'b1;
    traffic(which & ~follow, util, hot);
    if (follow == 0) begin
      wait_clk(cycles);
      return;
    end
    start = env.vif.cycle;

    // A quiet spell, in which every access is the engine's
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (follow[c]) env.func[c].util_pct = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (follow[c]) env.func[c].wait_idle(20000);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (follow[c]) begin
        main_array(c).access_log.delete();
        main_array(c).access_log_on = 1'b1;
        if (!windows_passed.exists(c)) windows_passed[c] = 0;
      end
    wait_clk(64);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      int position;
      if (!follow[c]) continue;
      position = engine_position(c, 0, 0);
      if (position < 0) begin
        error($sformatf("collar %0d: no online access in 64 quiet cycles", c));
        position = 0;
      end
      lo[c] = window_after(c, position, hot);
      set_window(c, lo[c], hot, util);
    end

    // Move each window ahead of the engine once it has gone through
    while (env.vif.cycle - start < cycles) begin
      wait_clk(100);
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
        int position;
        int unsigned words = cfg.shape[c].words;
        int unsigned beyond;
        if (!follow[c]) continue;
        position = engine_position(c, lo[c], hot);
        if (position < 0) continue;
        beyond = (int'(position) + words - lo[c]) % words;
        if (beyond >= hot && beyond < words / 2) begin
          windows_passed[c]++;
          lo[c] = window_after(c, position, hot);
          set_window(c, lo[c], hot, util);
        end
      end
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (follow[c]) begin
        main_array(c).access_log_on = 1'b0;
        main_array(c).access_log.delete();
      end
  endtask

  // Every collar that followed the engine must have seen it go through at least count windows
  function void check_windows(logic [63:0] which, int unsigned count, string what);
    foreach (windows_passed[c]) begin
      if (!which[c]) continue;
      info($sformatf("%s: collar %0d, the engine went through %0d hot windows", what, c,
                     windows_passed[c]));
      check(windows_passed[c] >= count, $sformatf(
            "%s: collar %0d, the engine went through %0d hot windows, at least %0d expected", what,
            c, windows_passed[c], count));
    end
  endfunction

  // The 64-collar testbench runs about 140 cycles per CPU second, so on builds of more than 16
  // collars each traffic phase is a fifth as long. Their collars are 256 words or fewer, so a
  // fifth still covers whole passes.
  function longint unsigned span(longint unsigned cycles);
    return cfg.num_collars > 16 ? cycles / 5 : cycles;
  endfunction

  task automatic traffic_stop();
    foreach (env.func[c]) env.func[c].util_pct = 0;
    foreach (env.func[c]) env.func[c].wait_idle(20000);
  endtask

  function void report_waits(logic [63:0] which, string what);
    int unsigned worst = 0;
    int unsigned over = 0;
    string text = "";
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!which[c]) continue;
      if (env.func[c].worst_wait > worst) worst = env.func[c].worst_wait;
      over += env.func[c].waits_over;
      text = {text, $sformatf(" %0d:%0d", c, env.func[c].worst_wait)};
    end
    info($sformatf("%s: worst functional wait %0d cycles (per collar%s)", what, worst, text));
    check(worst <= 2 && over == 0, $sformatf("%s: worst functional wait %0d cycles, %0d over 2",
                                              what, worst, over));
  endfunction
endclass

// ONLINE TEST WITHOUT TRAFFIC
// Every collar, a small rate: passes are counted, no error, signatures agree, and after the STOP
// every word is as found.
class amb_test_online_basic extends amb_online_test_base;
  virtual task run();
    bit none[int unsigned];
    logic [31:0] value;
    int unsigned earlier[];
    online_config($urandom_range(3), 4, all_collars());
    online_start();
    wait_passes(all_collars(), 1, 400000);
    check_collars(all_collars(), none);
    reg_read(REG_ONLINE_STATUS, value);
    check(!value[1], $sformatf("ONLINE_STATUS 0x%08h shows an error", value));
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "online test without faults");
    check_as_found(all_collars());
    earlier = new[cfg.num_collars];
    foreach (earlier[c]) begin
      bit err;
      passes_of(c, earlier[c], err);
    end
    wait_clk(2000);
    foreach (earlier[c]) begin
      int unsigned passes;
      bit err;
      passes_of(c, passes, err);
      check(passes == earlier[c], $sformatf("collar %0d: passes went on after the release", c));
    end
    foreach (env.func[c])
      check(env.vif.func_rsp[c].rd_ready === 1'b1 && env.vif.func_rsp[c].wr_ready === 1'b1,
            $sformatf("collar %0d: functional ready low after the online test", c));
  endtask
endclass

// INTRUSION AT THE HIGHEST RATE
// Rate 0 and threshold 0 on every collar, random traffic at 90% on every port, first over each
// whole array and then over 16 hot words (on collars deeper than 256 words a window that follows
// the engine, since a pass there is far longer than the test), 15,000 cycles each (3,000 on the
// 64-collar build): no access waits more than 2 cycles, every read returns what a plain memory
// would, and every word is as found with the writes applied.
class amb_test_online_intrusion extends amb_online_test_base;
  virtual task run();
    bit none[int unsigned];
    online_config(0, 0, all_collars());
    online_start();
    foreach (env.func[c]) env.func[c].reset_waits();
    traffic(all_collars(), 90, 0);
    wait_clk(span(15000));
    hot_traffic(all_collars(), 90, 16, span(15000));
    traffic_stop();
    report_waits(all_collars(), "90% traffic at rate 0, threshold 0");
    check_windows(all_collars(), 4, "16 hot words");
    check_collars(mask, none);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      int unsigned passes;
      bit err;
      passes_of(c, passes, err);
      if (mask[c] && cfg.shape[c].words <= 256)
        check(passes != 0, $sformatf("collar %0d: no pass finished under traffic", c));
    end
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "online test under traffic");
    check_as_found(all_collars());
    read_back(all_collars());
    foreach (env.func[c])
      check(env.func[c].checked_known > 100, $sformatf(
            "collar %0d: only %0d reads of known data", c, env.func[c].checked_known));
  endtask
endclass

// DR-08: FUNCTIONAL ACCESSES AROUND THE HELD WORD
// The window is not visible at the top, so traffic goes to a few hot words at several
// utilizations, 12,000 cycles each (2,400 on the 64-collar build), so that the engine's slots
// fall on every cycle of the window. The collars are one of every 1R1W or latency-2 shape of the
// build by port, latency and depth, and the smallest SP collar of latency 1. Collars of 256
// words or fewer use their first words, and those of 128 or fewer must finish two passes; deeper
// collars use hot words that follow the engine, which must go through several of those windows
// in each step.
class amb_test_online_window_writes extends amb_online_test_base;
  virtual task run();
    bit none[int unsigned];
    logic [63:0] which = '0;
    int unsigned utils[$] = '{90, 60, 30, 90};
    int unsigned hots[$] = '{4, 2, 4, 1};
    bit seen[string];
    int plain = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      string kind = $sformatf("%s %0d %0d", s.port.name(), s.read_lat, s.words);
      if (s.port == PORT_1R1W || s.read_lat == 2) begin
        if (!seen.exists(kind)) which[c] = 1'b1;
        seen[kind] = 1'b1;
      end else if (plain < 0 || s.words < cfg.shape[plain].words) begin
        plain = c;
      end
    end
    if (plain >= 0) which[plain] = 1'b1;
    check(which != 0, "no collar for hot-word traffic");
    online_config(0, $urandom_range(1) ? 0 : 4, which);
    online_start();
    foreach (env.func[c]) env.func[c].reset_waits();
    foreach (utils[k]) begin
      windows_passed.delete();
      hot_traffic(mask, utils[k], hots[k], span(12000));
      check_windows(mask, 4, $sformatf("%0d%% traffic on %0d hot words", utils[k], hots[k]));
    end
    traffic_stop();
    report_waits(mask, "hot-word traffic");
    check_collars(mask, none);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      int unsigned passes;
      bit err;
      if (!mask[c] || cfg.shape[c].words > 128) continue;
      passes_of(c, passes, err);
      check(passes >= 2, $sformatf("collar %0d: %0d passes under hot-word traffic", c, passes));
    end
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "hot-word traffic");
    check_as_found(all_collars());
    read_back(mask);
  endtask
endclass

// DR-13: 1R1W ORDER UNDER ONLINE TEST
// Circular-buffer traffic on every 1R1W collar, six rounds of 2,000 pairs per collar (one round
// on the 64-collar build): each cycle a write to the next slot of an 8-word ring and a read of
// the same slot, of the slot written the cycle before, or of the slot written the cycle after.
// Pairs presented together must be accepted together and return the old value, and pairs in
// consecutive cycles must be accepted in presented order.
class amb_test_online_1r1w_order extends amb_online_test_base;
  virtual task run();
    bit none[int unsigned];
    logic [63:0] which = '0;
    int unsigned collars[$];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (cfg.shape[c].port == PORT_1R1W) begin
        which[c] = 1'b1;
        collars.push_back(c);
      end
    check(collars.size() != 0, "the build has no 1R1W collar");
    online_config(0, 0, which);
    online_start();
    foreach (collars[k]) begin
      env.func[collars[k]].check_order = 1'b1;
      env.func[collars[k]].check_waits = 1'b1;
      env.func[collars[k]].reset_waits();
    end
    for (int round = 0; round < (cfg.num_collars > 16 ? 1 : 6); round++) begin
      foreach (collars[k]) begin
        int unsigned c = collars[k];
        int unsigned base = $urandom_range(3) * 8;
        for (int unsigned i = 0; i < 2000; i++) begin
          int unsigned slot = i % 8;
          int unsigned other;
          case ($urandom_range(2))
            0: other = slot;
            1: other = (slot + 7) % 8;
            default: other = (slot + 1) % 8;
          endcase
          env.func[c].push_read(base + other);
          env.func[c].push_write(base + slot, {5{$urandom}},
                                 $urandom_range(3) == 0 ? 18'($urandom) : '1);
        end
      end
      foreach (collars[k]) env.func[collars[k]].wait_idle(100000);
    end
    report_waits(mask, "circular-buffer traffic");
    begin
      int unsigned pairs = 0;
      int unsigned ordered = 0;
      foreach (collars[k]) begin
        pairs += env.func[collars[k]].same_cycle_pairs;
        ordered += env.func[collars[k]].ordered_pairs;
      end
      info($sformatf("%0d same-word pairs accepted together, %0d in presented order", pairs,
                     ordered));
      check(pairs > 100, "too few same-cycle pairs of one word");
    end
    check_collars(mask, none);
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "circular-buffer traffic");
    check_as_found(all_collars());
  endtask
endclass

// FAULT DETECTION
// A stuck cell in collar 14 at word 5 and one in collar 13 at word 100; collar 12 stays clean.
// Collar 14 fails first. A new ONLINE_START clears the errors.
class amb_test_online_fault_detect extends amb_online_test_base;
  virtual task run();
    logic [63:0] which = '0;
    bit expect_err[int unsigned];
    bit none[int unsigned];
    logic [31:0] value;
    longint unsigned start;
    amb_fault_stuck fault14;
    amb_fault_stuck fault13;
    which[12] = 1'b1;
    which[13] = 1'b1;
    which[14] = 1'b1;
    fault14 = new(5, $urandom_range(31), random_bit());
    main_array(14).inject(fault14);
    fault13 = new(100, $urandom_range(31), random_bit());
    main_array(13).inject(fault13);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_ONLINE_ERR);
    online_config(0, 4, which);
    online_start();
    start = env.vif.cycle;
    forever begin
      reg_read(window(13, 41), value);
      if (value[31]) break;
      if (env.vif.cycle - start > 20000) begin
        error("collar 13: no online error 20,000 cycles after the start");
        break;
      end
      wait_clk(50);
    end
    reg_read(REG_ONLINE_STATUS, value);
    check(value[0] && value[1] && value[7:2] == 14, $sformatf(
          "ONLINE_STATUS 0x%08h, expected active, error and first failing collar 14", value));
    expect_int(INT_ONLINE_ERR, 1'b1, "stuck cells");
    check(env.vif.irq === 1'b1, "irq low with INT_ONLINE_ERR enabled");
    reg_expect(window(14, 41), 32'h8000_0005, 32'h8001_FFFF, VIA_APB, "collar 14 ONLINE_ERROR");
    reg_expect(window(13, 41), 32'h8000_0064, 32'h8001_FFFF, VIA_APB, "collar 13 ONLINE_ERROR");
    wait_passes(which, 2, 20000);
    expect_err[13] = 1'b1;
    expect_err[14] = 1'b1;
    check_collars(which, expect_err);
    online_stop();
    check_as_found(all_collars());

    // The faults gone, a new start clears every error
    main_array(13).clear_faults();
    main_array(14).clear_faults();
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    online_start();
    reg_read(REG_ONLINE_STATUS, value);
    check(!value[1] && value[7:2] == 0, $sformatf("ONLINE_STATUS 0x%08h after a new start", value));
    wait_passes(which, 1, 20000);
    check_collars(which, none);
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "clean restart");
    check_as_found(all_collars());
    reg_write_ok(REG_INT_ENABLE, 32'h0);
  endtask
endclass

// COMMANDS WHILE ONLINE TEST IS ENABLED OR WHILE BUSY
// During the power-up load ONLINE_START and RUN are rejected. While online test is enabled RUN,
// KEYON, REPAIR_APPLY, FUSE_PROGRAM and FUSE_LOAD are rejected from either master, and FIFO_CLEAR
// and ABORT are accepted. ONLINE_START is rejected while a run is busy.
class amb_test_online_rejects extends amb_online_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  task automatic expect_rejected(amb_cmd_e cmd, amb_via_e via, string what);
    logic [31:0] value;
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    command(cmd, via);
    check(last_err, $sformatf("%s through %s %s: not rejected", cmd.name(), via.name(), what));
    reg_read(REG_ERR_STATUS, value);
    check(value[via == VIA_APB ? ERR_APB_CMD_REJECTED : ERR_TAP_CMD_REJECTED], $sformatf(
          "%s through %s %s: ERR_STATUS 0x%0h", cmd.name(), via.name(), what, value));
  endtask

  virtual task run();
    amb_repair_t states[];
    bit [31:0] image[$];
    logic [31:0] earlier;
    logic [31:0] after;
    logic [63:0] which = '0;
    bit pass;
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b1);
    amb_fuse_image::encode(map, states, image);
    env.fuse_burn(image);
    env.fuse_stall(50);
    env.vif.tms = 1'b1;
    wait_clk(4);
    @(negedge env.vif.tck);
    #1000;
    env.vif.trst_n = 1'b1;
    env.tap.note_reset();
    wait_clk(3);
    env.release_core();

    // During the load
    reg_read(REG_STATUS, earlier);
    command(CMD_ONLINE_START);
    begin
      // Each answer is kept before the next access, which sets last_err again
      bit start_err;
      bit run_err;
      start_err = last_err;
      command(CMD_RUN);
      run_err = last_err;
      reg_read(REG_STATUS, after);
      check(earlier[ST_FUSE_BUSY] && after[ST_FUSE_BUSY], $sformatf(
            "the power-up load was not running around the commands (STATUS 0x%08h, 0x%08h)",
            earlier, after));
      check(start_err, "ONLINE_START during the power-up load not rejected");
      check(run_err, "RUN during the power-up load not rejected");
    end
    wait_fuse_idle(40000, "power-up load");
    env.fuse_stall(0);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, "power-up load");

    // While enabled
    which[14] = 1'b1;
    which[15] = 1'b1;
    online_config(2, 4, which);
    online_start();
    expect_rejected(CMD_RUN, VIA_APB, "while online");
    expect_rejected(CMD_KEYON, VIA_APB, "while online");
    expect_rejected(CMD_REPAIR_APPLY, VIA_APB, "while online");
    expect_rejected(CMD_FUSE_PROGRAM, VIA_APB, "while online");
    expect_rejected(CMD_FUSE_LOAD, VIA_APB, "while online");
    expect_rejected(CMD_RUN, VIA_TAP, "while online");
    expect_rejected(CMD_FUSE_LOAD, VIA_TAP, "while online");
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR while online rejected");
    reg_read(REG_STATUS, after);
    check(after[ST_ONLINE_ACTIVE] && !after[ST_BUSY], $sformatf(
          "STATUS 0x%08h after the rejected commands", after));
    command(CMD_ABORT);
    check(!last_err, "ABORT while online rejected");
    online_stop();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after the rejected commands");

    // ONLINE_STOP with nothing running
    command(CMD_ONLINE_STOP);
    check(!last_err, "ONLINE_STOP without online test answered an error");
    reg_read(REG_STATUS, after);
    check(!after[ST_ONLINE_ACTIVE], "ONLINE_STOP without online test enabled it");

    // While a run is busy
    set_only_groups(8'h80, MODE_REPAIRED);
    start_run();
    expect_rejected(CMD_ONLINE_START, VIA_APB, "during a run");
    reg_read(REG_STATUS, after);
    check(!after[ST_ONLINE_ACTIVE], $sformatf("STATUS 0x%08h: online enabled during a run", after));
    wait_done(40000, pass);
    check(pass, "repaired-mode run of group 7 failed");

    // And accepted again once idle
    online_start();
    online_stop();
    check_as_found(all_collars());
  endtask
endclass

// STOP AT RANDOM TIMES
// Repeated starts and stops at random points with random masks, rates and traffic; after each
// release every word is as found with the writes applied.
class amb_test_online_stop_mid extends amb_online_test_base;
  virtual task run();
    for (int trial = 0; trial < 8; trial++) begin
      logic [63:0] which = '0;
      bit none[int unsigned];
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) which[c] = $urandom_range(1);
      which[$urandom_range(int'(cfg.num_collars) - 1)] = 1'b1;
      online_config($urandom_range(4), $urandom_range(4), which);
      online_start();
      foreach (env.func[c]) env.func[c].reset_waits();
      if (trial % 2 == 1) traffic(which, 50, trial % 4 == 1 ? 8 : 0);
      wait_clk($urandom_range(3000, 1));
      online_stop();
      traffic_stop();
      report_waits(which, $sformatf("stop %0d", trial));
      check_as_found(all_collars());
      read_back(which);
    end
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_online_test_create(string name);
  case (name)
    "online_basic": begin
      amb_test_online_basic test = new();
      return test;
    end
    "online_intrusion": begin
      amb_test_online_intrusion test = new();
      return test;
    end
    "online_window_writes": begin
      amb_test_online_window_writes test = new();
      return test;
    end
    "online_1r1w_order": begin
      amb_test_online_1r1w_order test = new();
      return test;
    end
    "online_fault_detect": begin
      amb_test_online_fault_detect test = new();
      return test;
    end
    "online_rejects": begin
      amb_test_online_rejects test = new();
      return test;
    end
    "online_stop_mid": begin
      amb_test_online_stop_mid test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
