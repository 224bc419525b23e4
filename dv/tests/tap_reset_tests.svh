// Top-level tests of the TAP lost report under resets of either domain and of both.

// SHARED HELPERS
// A bookkeeping copy of the registers that the tests watch, and of the FIFO, against which the
// core state is checked after every reset.
class amb_tap_reset_test extends amb_test_tap_reset_outstanding;
  // Rising TCK edges with both resets high from which two resets are one after the other
  localparam int unsigned GAP = 3;
  localparam int unsigned ANSWERED = 300;  // cycles after a start by which the result is held

  typedef enum {
    HOLD_NONE,
    HOLD_RESULT,
    HOLD_REPORT,
    HOLD_OUTSTANDING
  } hold_e;

  logic [31:0] model[$];  // expected value of each of state_regs
  logic [31:0] reset_model[$];  // the same after a core reset
  bit fifo_loaded = 1'b0;
  int unsigned trials = 0;

  function int index_of(input logic [15:0] addr);
    foreach (state_regs[k]) if (state_regs[k] == addr) return k;
    return -1;
  endfunction

  function logic [31:0] fifo_status_word(input int unsigned count);
    return 32'(count) | (32'(count == 0) << 8) | (32'(count == int'(cfg.fifo_depth)) << 9);
  endfunction

  // Registers as they are just after power-up, checked against the reset column of the map
  task automatic take_reset_model();
    logic [15:0] addrs[8] = '{REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS, REG_HAMMER_COUNT,
                              REG_PAUSE_CYCLES, REG_WALK_BASE, REG_FIFO_OVERFLOW, REG_FIFO_STATUS};
    logic [31:0] values[8] = '{0, 0, 0, HAMMER_RESET, 32'd1024, 0, 0, 32'h100};
    state_regs = '{REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS, REG_TOGGLE_BUDGET,
                   REG_HAMMER_COUNT, REG_PAUSE_CYCLES, REG_WALK_BASE, REG_GROUP_CFG,
                   REG_COLLAR_GROUP, REG_FUSE_STATUS, REG_ONLINE_CTRL, REG_FIFO_OVERFLOW,
                   REG_FIFO_STATUS};
    snapshot(reset_model);
    foreach (addrs[k]) begin
      check(reset_model[index_of(addrs[k])] == values[k], $sformatf(
            "register 0x%04h reads 0x%08h after power-up, reset value 0x%08h", addrs[k],
            reset_model[index_of(addrs[k])], values[k]));
    end
    model = reset_model;
  endtask

  // Registers away from their reset values and, when asked, the FIFO filled
  task automatic setup(input bit with_fifo);
    logic [31:0] rdata;
    bit err;
    take_reset_model();
    if (with_fifo) begin
      load_fifo();
      fifo_loaded = 1'b1;
    end
    reg_write_ok(REG_INT_ENABLE, 32'h2A);
    reg_write_ok(REG_HAMMER_COUNT, 32'h0155);
    reg_write_ok(REG_PAUSE_CYCLES, 32'h1357);
    reg_write_ok(REG_WALK_BASE, 32'h21);
    snapshot(model);
    model[index_of(REG_INT_ENABLE)] = 32'h2A;
    model[index_of(REG_HAMMER_COUNT)] = 32'h0155;
    model[index_of(REG_PAUSE_CYCLES)] = 32'h1357;
    model[index_of(REG_WALK_BASE)] = 32'h21;
    if (fifo_loaded) model[index_of(REG_FIFO_STATUS)] = fifo_status_word(expected.size());
    expect_model("after setup");
    apb_timed(1'b0, REG_ID, '0, rdata, err, idle_wait[0]);
    apb_timed(1'b1, REG_WALK_BASE, 32'h21, rdata, err, idle_wait[1]);
    check(idle_wait[0] == idle_wait[1], $sformatf(
          "APB read and write of local registers wait %0d and %0d cycles", idle_wait[0],
          idle_wait[1]));
    measure_alone();
  endtask

  // A core reset returns every watched register to its reset value and empties the FIFO
  function void note_core_reset();
    model = reset_model;
    fifo_loaded = 1'b0;
    expected.delete();
    popped = 0;
  endfunction

  // Bookkeeping of a TAP access that the core performed
  function void performed(input kind_e kind, input logic [31:0] value);
    case (kind)
      KIND_WRITE: model[index_of(REG_HAMMER_COUNT)] = value;
      KIND_POP:
      if (fifo_loaded && popped < expected.size()) begin
        popped++;
        model[index_of(REG_FIFO_STATUS)] = fifo_status_word(expected.size() - popped);
      end else begin
        // A POP of an empty FIFO is answered with an error and sets ILLEGAL_WRITE
        model[index_of(REG_ERR_STATUS)][ERR_ILLEGAL_WRITE] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  task automatic expect_model(input string what);
    logic [31:0] now[$];
    snapshot(now);
    foreach (state_regs[k]) begin
      check(now[k] == model[k], $sformatf(
            "%s: register 0x%04h reads 0x%08h, expected 0x%08h", what, state_regs[k], now[k],
            model[k]));
    end
    if (fifo_loaded && popped < expected.size()) check_fifo(what);
  endtask

  // Every record left in the FIFO, in order, against the bookkeeping
  task automatic drain_and_check(input string what);
    amb_fail_t drained[$];
    if (!fifo_loaded) return;
    fifo_drain(drained);
    check(drained.size() == expected.size() - popped, $sformatf(
          "%s: %0d records drained, expected %0d", what, drained.size(),
          expected.size() - popped));
    foreach (drained[i]) begin
      if (popped + i >= expected.size()) break;
      check(drained[i] == expected[popped+i], $sformatf(
            "%s: record %0d drained %s, expected %s", what, popped + i, rec_text(drained[i]),
            rec_text(expected[popped+i])));
    end
  endtask

  // Start an access from the TAP and leave the controller in Run-Test/Idle. The core sees the
  // request from the falling TCK edge in Update-DR, which this task passes. The access SIB is
  // opened ahead of the start scan, so every TCK edge count of these tests runs from the Update-DR
  // of a scan with REG_ACCESS on its path.
  task automatic start(input kind_e kind, input logic [31:0] value, input string what);
    amb_tap_cap_t prior;
    env.tap.select_access();
    env.tap.access_scan(1'b1, kind != KIND_WINDOW, target(kind), value, prior, 1'b1);
    check(!prior.ready && !prior.lost && !prior.rejected, $sformatf(
          "%s: capture ahead of the start shows 0x%015h", what, prior.raw));
    env.tap.idle_edges(1);
  endtask

  // An access answered and its result held at the TAP, not yet captured
  task automatic hold_result(input kind_e kind, input logic [31:0] value, input string what);
    start(kind, value, what);
    wait_clk(ANSWERED);
    performed(kind, value);
  endtask

  // The first capture after the resets, and the one after it, which must show nothing. A TAP
  // reset closes the access SIB, so the first capture comes after the NETWORK IR scan and the
  // 3-bit scan that opens the SIB, neither of which captures REG_ACCESS.
  task automatic expect_capture(input string what, input bit lost);
    amb_tap_cap_t cap;
    string shown = lost ? "lost alone" : "all zero";
    env.tap.select_access();
    first_capture(cap);
    check(cap.lost == lost && !cap.ready && !cap.rejected && !cap.error && cap.data == 0 &&
          cap.zero == 0, $sformatf(
          "%s: first capture shows 0x%015h, expected %s", what, cap.raw, shown));
    first_capture(cap);
    check(cap.raw == 0, $sformatf(
          "%s: second capture shows 0x%015h, expected all zero", what, cap.raw));
  endtask

  // A fresh TAP write and read that must work, then the core state
  task automatic expect_fresh(input string what);
    logic [31:0] value = 32'h0700 + 32'(trials);
    reg_write(REG_HAMMER_COUNT, value, VIA_TAP);
    check(last_cap.ready && !last_cap.error && !last_cap.lost && !last_cap.rejected, $sformatf(
          "%s: fresh TAP write ended with capture 0x%015h", what, last_cap.raw));
    model[index_of(REG_HAMMER_COUNT)] = value;
    reg_expect(REG_HAMMER_COUNT, value, '1, VIA_TAP, {what, ", fresh TAP read"});
    check(!last_cap.lost && !last_cap.rejected, $sformatf(
          "%s: fresh TAP read ended with capture 0x%015h", what, last_cap.raw));
    expect_model(what);
  endtask
endclass

// TRST_N IN CAPTURE-DR (D1)
// trst_n in either half of Capture-DR of REG_ACCESS, or low across the rising edge that leaves it,
// with a result held, with a lost report pending, and with nothing kept. The capture takes place at
// the rising edge that leaves Capture-DR, so a reset before it drops a held result, keeps a pending
// report, and the next capture shows lost. Nothing in the core changes.
class amb_test_tap_capture_reset extends amb_tap_reset_test;
  task automatic trial(input hold_e hold, input amb_trst_phase_e phase, input kind_e kind);
    string what;
    logic [31:0] value;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);  // a new TCK phase against clk
    value = 32'h0500 + 32'(trials);
    what = $sformatf("trst_n %s of Capture-DR, %s of a TAP %s", phase.name(), hold.name(),
                     kind.name());
    case (hold)
      HOLD_RESULT: hold_result(kind, value, what);
      HOLD_REPORT: begin
        hold_result(kind, value, what);
        if (kind == KIND_POP) env.tap.tms_reset();
        else env.tap.trst_pulse();
        env.tap.idle_edges(GAP);
      end
      default: ;
    endcase
    env.tap.select_access();
    env.tap.to_capture_dr();
    env.tap.trst_in_cycle(phase);
    env.tap.idle_edges(GAP);
    expect_capture(what, hold != HOLD_NONE);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    amb_trst_phase_e phases[3] = '{TRST_HIGH_HALF, TRST_LOW_HALF, TRST_ACROSS_RISE};
    setup(1'b1);
    foreach (phases[p]) begin
      trial(HOLD_NONE, phases[p], KIND_WRITE);
      trial(HOLD_RESULT, phases[p], KIND_POP);
      trial(HOLD_RESULT, phases[p], KIND_WRITE);
      trial(HOLD_REPORT, phases[p], KIND_POP);
      trial(HOLD_REPORT, phases[p], KIND_WRITE);
    end
    drain_and_check("at the end");
  endtask
endclass

// RESETS ONE AFTER THE OTHER (D2)
// An access dropped by the first reset is reported lost by the first capture after any later
// sequence of TAP and core resets that are GAP rising TCK edges apart, counted with both resets
// high from a release just after an edge. A Test-Logic-Reset is never together with a core reset:
// it keeps the report inside one, right after one and right before one, and it drops an access
// that a core reset found outstanding. No dropped access is performed after a core reset.
class amb_test_tap_reset_sequence extends amb_tap_reset_test;
  typedef enum {
    STEP_TLR,
    STEP_TRST,
    STEP_CORE,
    STEP_CORE_WITH_TLR,  // Test-Logic-Reset inside a long core reset
    STEP_CORE_THEN_TLR  // Test-Logic-Reset entered at the first TCK edge after the core release
  } step_e;

  localparam int unsigned CORE_LOW = 8;  // cycles of a core reset pulse
  localparam int unsigned CORE_LONG = 120;  // cycles of a core reset that holds a Test-Logic-Reset

  function string steps_text(input step_e steps[$], input int unsigned gaps[$]);
    string text = "";
    foreach (steps[k]) begin
      text = {text, steps[k].name()};
      if (k + 1 < steps.size()) text = {text, $sformatf(", %0d edges, ", gaps[k])};
    end
    return text;
  endfunction

  // Every step starts just after a rising TCK edge and ends just after the edge that follows its
  // release by gap edges with both resets high
  task automatic do_step(input step_e step, input int unsigned gap);
    case (step)
      STEP_TLR: env.tap.tms_reset();
      STEP_TRST: env.tap.trst_in_cycle(TRST_HIGH_HALF);
      STEP_CORE: begin
        #1000;
        env.assert_core_reset();
        wait_clk(CORE_LOW);
        release_after_edge();
      end
      STEP_CORE_WITH_TLR: begin
        #1000;
        env.assert_core_reset();
        wait_clk(4);
        env.tap.tms_reset();
        wait_clk(CORE_LONG);
        release_after_edge();
      end
      default: begin
        #1000;
        env.assert_core_reset();
        wait_clk(CORE_LOW);
        env.tap.step(1'b1);  // Select-DR-Scan
        env.tap.step(1'b1);  // Select-IR-Scan
        #1000;
        env.vif.rst_n = 1'b1;
        note_core_reset();
        env.tap.step(1'b1);  // Test-Logic-Reset
        env.tap.note_reset();
      end
    endcase
    env.tap.idle_edges(gap);
  endtask

  task automatic release_after_edge();
    @(posedge env.vif.tck);
    #1000;
    env.vif.rst_n = 1'b1;
    note_core_reset();
  endtask

  // The first step drops the access: a TAP reset drops a held result, a core reset one that is
  // outstanding at the core
  task automatic trial(input step_e steps[$], input int unsigned gaps[$], input kind_e kind);
    string what;
    logic [31:0] value;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);  // a new TCK phase against clk
    value = 32'h0800 + 32'(trials);
    what = $sformatf("TAP %s, then %s", kind.name(), steps_text(steps, gaps));
    if (steps[0] == STEP_TLR || steps[0] == STEP_TRST) hold_result(kind, value, what);
    else start(kind, value, what);
    foreach (steps[k]) do_step(steps[k], k < gaps.size() ? gaps[k] : GAP);
    expect_capture(what, 1'b1);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    kind_e kinds[2] = '{KIND_WRITE, KIND_POP};
    setup(1'b0);
    foreach (kinds[k]) begin
      trial('{STEP_TLR, STEP_CORE, STEP_TRST}, '{GAP, GAP}, kinds[k]);
      trial('{STEP_TRST, STEP_CORE, STEP_TLR}, '{GAP, GAP}, kinds[k]);
      trial('{STEP_CORE, STEP_TRST, STEP_TLR}, '{GAP, GAP}, kinds[k]);
      trial('{STEP_TRST, STEP_TRST, STEP_CORE}, '{GAP, GAP}, kinds[k]);
      trial('{STEP_TLR, STEP_CORE, STEP_CORE, STEP_TRST, STEP_TLR}, '{GAP, GAP, GAP, GAP},
            kinds[k]);
      trial('{STEP_CORE_WITH_TLR}, '{}, kinds[k]);
      trial('{STEP_CORE_WITH_TLR, STEP_TRST}, '{GAP}, kinds[k]);
      trial('{STEP_CORE_THEN_TLR}, '{}, kinds[k]);
      trial('{STEP_TLR, STEP_CORE}, '{0}, kinds[k]);
    end
  endtask
endclass

// BOTH RESETS TOGETHER (D3)
// rst_n and trst_n low at the same moment, in either order and overlap, or one asserted after
// fewer than GAP rising TCK edges with both high, with a result held, a lost report pending, or an
// access just started from the TAP. In the last case the first reset comes before the second
// rising TCK edge after the Update-DR, ahead of any take of the request by the core. The bridge
// starts as at power-up: the next capture shows nothing, the core performs no TAP access after the
// resets, and a fresh access works.
class amb_test_tap_reset_both extends amb_tap_reset_test;
  typedef enum {
    BOTH_SAME,
    BOTH_TRST_FIRST,
    BOTH_CORE_FIRST,
    BOTH_TRST_INSIDE,
    BOTH_CORE_INSIDE,
    BOTH_CORE_AFTER_TRST,
    BOTH_TRST_AFTER_CORE
  } order_e;

  localparam int unsigned LOW = 12;  // cycles of each reset

  // Rising TCK edges after a release just behind an edge, then the next assertion
  task automatic after_edges(input int unsigned edges);
    repeat (edges) @(posedge env.vif.tck);
    #5000;
  endtask

  task automatic resets(input order_e order, input int unsigned edges);
    #1000;
    case (order)
      BOTH_SAME: begin
        env.tap.trst_low();
        env.assert_core_reset();
        wait_clk(LOW);
        env.tap.trst_high();
        env.vif.rst_n = 1'b1;
      end
      BOTH_TRST_FIRST: begin
        env.tap.trst_low();
        wait_clk(LOW / 2);
        env.assert_core_reset();
        wait_clk(LOW / 2);
        env.tap.trst_high();
        wait_clk(LOW / 2);
        env.vif.rst_n = 1'b1;
      end
      BOTH_CORE_FIRST: begin
        env.assert_core_reset();
        wait_clk(LOW / 2);
        env.tap.trst_low();
        wait_clk(LOW / 2);
        env.vif.rst_n = 1'b1;
        wait_clk(LOW / 2);
        env.tap.trst_high();
      end
      BOTH_TRST_INSIDE: begin
        env.assert_core_reset();
        wait_clk(LOW / 2);
        env.tap.trst_low();
        wait_clk(LOW / 2);
        env.tap.trst_high();
        wait_clk(LOW / 2);
        env.vif.rst_n = 1'b1;
      end
      BOTH_CORE_INSIDE: begin
        env.tap.trst_low();
        wait_clk(LOW / 2);
        env.assert_core_reset();
        wait_clk(LOW / 2);
        env.vif.rst_n = 1'b1;
        wait_clk(LOW / 2);
        env.tap.trst_high();
      end
      BOTH_CORE_AFTER_TRST: begin
        env.tap.trst_low();
        wait_clk(LOW);
        @(posedge env.vif.tck);
        #1000;
        env.tap.trst_high();
        after_edges(edges);
        env.assert_core_reset();
        wait_clk(LOW);
        env.vif.rst_n = 1'b1;
      end
      default: begin
        env.assert_core_reset();
        wait_clk(LOW);
        @(posedge env.vif.tck);
        #1000;
        env.vif.rst_n = 1'b1;
        after_edges(edges);
        env.tap.trst_low();
        wait_clk(LOW);
        env.tap.trst_high();
      end
    endcase
    note_core_reset();
    @(posedge env.vif.tck);
    env.tap.idle_edges(GAP);
  endtask

  task automatic trial(input hold_e hold, input order_e order, input int unsigned edges,
                       input kind_e kind);
    string what;
    logic [31:0] value;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);  // a new TCK phase against clk
    value = 32'h0900 + 32'(trials);
    what = $sformatf("%s, %0d edges apart, with %s of a TAP %s", order.name(), edges, hold.name(),
                     kind.name());
    case (hold)
      HOLD_OUTSTANDING: begin
        start(kind, value, what);
        wait_clk(trials % 4);
      end
      HOLD_RESULT: hold_result(kind, value, what);
      HOLD_REPORT: begin
        hold_result(kind, value, what);
        env.tap.tms_reset();
        env.tap.idle_edges(GAP);
      end
      default: ;
    endcase
    resets(order, edges);
    expect_capture(what, 1'b0);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    hold_e holds[3] = '{HOLD_OUTSTANDING, HOLD_RESULT, HOLD_REPORT};
    order_e orders[5] = '{BOTH_SAME, BOTH_TRST_FIRST, BOTH_CORE_FIRST, BOTH_TRST_INSIDE,
                          BOTH_CORE_INSIDE};
    setup(1'b0);
    foreach (holds[h]) begin
      foreach (orders[o]) trial(holds[h], orders[o], 0, o % 2 == 0 ? KIND_WRITE : KIND_POP);
      for (int unsigned edges = 0; edges < GAP; edges++) begin
        trial(holds[h], BOTH_CORE_AFTER_TRST, edges, edges % 2 == 0 ? KIND_WRITE : KIND_POP);
        trial(holds[h], BOTH_TRST_AFTER_CORE, edges, edges % 2 == 0 ? KIND_POP : KIND_WRITE);
      end
    end
  endtask
endclass

// TRST_N AROUND THE START OF A TAP ACCESS AT THE CORE (D4)
// trst_n 15 and 16 cycles after the Update-DR of a TAP POP or write, at nine phases of TCK
// against clk, and early and late enough that the outcome is fixed (0 and 13 cycles never, 17 and
// 32 once, 100 ps inside either bound), each with an APB transfer presented in the first cycle
// after the pulse. The trial of tap_reset_outstanding checks the outcome, the lost report and the
// APB wait.
class amb_test_tap_reset_started extends amb_tap_reset_test;
  localparam int unsigned PHASES = 9;

  virtual task run();
    kind_e kinds[2] = '{KIND_POP, KIND_WRITE};
    int offsets[6] = '{0, 13, 15, 16, 17, 32};
    int second_rise;
    setup(1'b1);
    second_rise = 3 * int'(env.vif.tck_half_ps);
    for (int unsigned p = 0; p < PHASES; p++) begin
      foreach (offsets[o]) foreach (kinds[k]) trial(1'b0, offsets[o], kinds[k]);

      // Just inside each stated bound
      foreach (kinds[k]) begin
        trial(1'b0, 0, kinds[k], second_rise - 100);
        trial(1'b0, 0, kinds[k], second_rise + 2 * int'(clk_ps) + 100);
      end
      env.tap.tck_stretch(int'(clk_ps) / PHASES);
    end
    foreach (outcomes[o]) info($sformatf("%0d trials with the stated outcome %s", outcomes[o],
                                          o.name()));
    for (outcome_e o = o.first(); ; o = o.next()) begin
      check(outcomes.exists(o), {"no trial with the stated outcome ", o.name()});
      if (o == o.last()) break;
    end
    drain_and_check("at the end");
  endtask
endclass

// WHAT A RESET KEEPS
// A result held at the TAP side survives a core reset alone and is captured as usual. Two resets
// of the same domain 0 to 2 TCK edges apart keep a lost report. A TAP reset clears a pending
// rejected flag and a core reset alone keeps it. A collar window read from the APB in progress
// when a TAP write reaches the core delays the write but not its start, so trst_n past the stated
// bound still leaves it performed once, and no APB transfer waits for a TAP access not started.
class amb_test_tap_reset_kept extends amb_tap_reset_test;
  typedef enum {
    ACC_WRITE,
    ACC_READ,
    ACC_POP,
    ACC_WINDOW
  } access_e;

  typedef enum {
    DROP_TAP_HELD,  // trst_n on a held result
    DROP_TAP_EARLY,  // trst_n before the second rising TCK edge after the start
    DROP_CORE  // core reset with the request at the core
  } drop_e;

  localparam int unsigned LOW = 8;  // cycles of a reset pulse
  localparam int unsigned CORE_LONG = 120;  // cycles of a long core reset

  logic [31:0] window_value;  // collar window word read by ACC_WINDOW, from the APB

  function logic [15:0] address(input access_e acc);
    case (acc)
      ACC_WRITE: return REG_HAMMER_COUNT;
      ACC_READ: return REG_PAUSE_CYCLES;
      ACC_POP: return REG_FIFO_POP;
      default: return target(KIND_WINDOW);
    endcase
  endfunction

  // Values that the access reads, set away from their reset values where the register allows it
  task automatic prepare(input access_e acc);
    logic [31:0] value = 32'h0C00 + 32'(trials);
    case (acc)
      ACC_READ: begin
        reg_write_ok(REG_PAUSE_CYCLES, value);
        model[index_of(REG_PAUSE_CYCLES)] = value;
      end
      ACC_WINDOW: begin
        reg_read(address(acc), window_value);
        check(!last_err, "APB collar window read answered PSLVERR");
      end
      default: ;
    endcase
  endtask

  // Start from the TAP; returns just after the first rising TCK edge after the Update-DR
  task automatic launch(input access_e acc, input logic [31:0] value, input string what);
    amb_tap_cap_t prior;
    env.tap.select_access();
    env.tap.access_scan(1'b1, acc == ACC_WRITE || acc == ACC_POP, address(acc), value, prior,
                        1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the start shows 0x%015h", what,
                                    prior.raw));
    env.tap.idle_edges(1);
  endtask

  // The answer to an access that the core performs now, and its effect on the bookkeeping
  function void answer(input access_e acc, input logic [31:0] value, output bit error,
                       output logic [31:0] data);
    error = 1'b0;
    data = '0;
    case (acc)
      ACC_WRITE: performed(KIND_WRITE, value);
      ACC_POP: begin
        error = !(fifo_loaded && popped < expected.size());
        performed(KIND_POP, value);
      end
      ACC_READ: data = model[index_of(REG_PAUSE_CYCLES)];
      default: data = window_value;
    endcase
  endfunction

  // A reset of one domain from now plus 1 ns, held for cycles, and released 1 ns after the next
  // rising TCK edge
  task automatic pulse(input bit core, input int unsigned cycles);
    #1000;
    if (core) env.assert_core_reset();
    else env.tap.trst_low();
    wait_clk(cycles);
    @(posedge env.vif.tck);
    #1000;
    if (core) begin
      env.vif.rst_n = 1'b1;
      note_core_reset();
    end else begin
      env.tap.trst_high();
    end
  endtask

  // Rising TCK edges after a release just behind an edge, then 5 ns
  task automatic after_edges(input int unsigned edges);
    repeat (edges) @(posedge env.vif.tck);
    #5000;
  endtask

  // APB transfer with its setup phase at the next falling clock edge, timed
  task automatic apb_at(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit err,
                        output longint unsigned setup_time, output int unsigned waited);
    longint unsigned setup_cycle;
    fork
      begin
        @(negedge env.vif.clk);
        setup_time = $time;
        setup_cycle = env.vif.cycle;
      end
      env.apb.transfer(write, addr, wdata, 4'hF, rdata, err, 0);
    join
    waited = int'(env.apb.last_access_cycle - setup_cycle);
  endtask

  // HELD RESULT AND A CORE RESET ALONE
  task automatic held_trial(input access_e acc, input bit long_reset, input int unsigned gap);
    string what;
    logic [31:0] value;
    logic [31:0] data;
    bit error;
    amb_tap_cap_t cap;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);  // a new TCK phase against clk
    value = 32'h0A00 + 32'(trials);
    what = $sformatf("held result of a TAP %s, core reset of %0d cycles, %0d edges to the capture",
                     acc.name(), long_reset ? CORE_LONG : LOW, gap);
    prepare(acc);
    launch(acc, value, what);
    wait_clk(ANSWERED);
    answer(acc, value, error, data);
    expect_model({what, ", before the core reset"});
    @(posedge env.vif.tck);
    pulse(1'b1, long_reset ? CORE_LONG : LOW);
    env.tap.idle_edges(gap);
    env.tap.select_access();
    first_capture(cap);
    check(cap.ready && cap.error == error && !cap.rejected && !cap.lost && cap.zero == 0 &&
          cap.data == data, $sformatf(
          "%s: capture shows 0x%015h, expected ready, error %0d, rdata 0x%08h", what, cap.raw,
          error, data));
    first_capture(cap);
    check(cap.raw == 0, $sformatf("%s: second capture shows 0x%015h, expected all zero", what,
                                  cap.raw));
    expect_model(what);
    expect_fresh(what);
  endtask

  // TWO RESETS OF ONE DOMAIN
  // The access is dropped by the first reset of the pair, or by a reset of the other domain GAP
  // edges ahead of the pair
  task automatic pair_trial(input drop_e drop, input bit core_pair, input int unsigned edges,
                            input access_e acc);
    string what;
    logic [31:0] value;
    logic [31:0] data;
    bit error;
    bit drop_core = drop == DROP_CORE;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    value = 32'h0B00 + 32'(trials);
    what = $sformatf("TAP %s dropped by %s, two %s resets %0d edges apart", acc.name(),
                     drop.name(), core_pair ? "core" : "TAP", edges);
    prepare(acc);
    launch(acc, value, what);
    if (drop == DROP_TAP_HELD) begin
      wait_clk(ANSWERED);
      answer(acc, value, error, data);
      @(posedge env.vif.tck);
    end
    pulse(drop_core, LOW);
    if (core_pair != drop_core) begin
      after_edges(GAP);
      pulse(core_pair, LOW);
    end
    after_edges(edges);
    pulse(core_pair, LOW);
    env.tap.idle_edges(GAP);
    if (drop_core && core_pair) expect_core_lost(what);
    else expect_capture(what, 1'b1);
    expect_model(what);
    expect_fresh(what);
  endtask

  // The request is at the core at the first core reset, so it is answered lost when the core
  // leaves reset. Whether the TAP side took that answer before the second reset does not matter,
  // because a held lost answer is kept.
  task automatic expect_core_lost(input string what);
    amb_tap_cap_t cap;
    env.tap.select_access();
    first_capture(cap);
    check(cap.ready && cap.lost && !cap.rejected && !cap.error && cap.data == 0 &&
          cap.zero == 0, $sformatf(
          "%s: first capture shows 0x%015h, expected ready and lost, error 0, rdata 0", what,
          cap.raw));
    first_capture(cap);
    check(cap.raw == 0, $sformatf("%s: second capture shows 0x%015h, expected all zero", what,
                                  cap.raw));
  endtask

  // REJECTED FLAG
  // A read started from the TAP, and at once a write started while the read is outstanding,
  // which is rejected. The read's result is held when the reset comes.
  task automatic rejected_trial(input int unsigned reset_kind);
    string names[4] = '{"trst_n", "Test-Logic-Reset", "core reset", "long core reset"};
    string what;
    logic [31:0] data;
    bit error;
    amb_tap_cap_t prior;
    amb_tap_cap_t cap;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("rejected start pending, %s", names[reset_kind]);
    prepare(ACC_READ);
    env.tap.select_access();
    env.tap.access_scan(1'b1, 1'b0, REG_PAUSE_CYCLES, '0, prior, 1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the read shows 0x%015h", what,
                                    prior.raw));
    env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h0E00 + 32'(trials), prior, 1'b1);
    check(prior.raw == 0, $sformatf(
          "%s: capture right behind the start of the read shows 0x%015h, expected it outstanding",
          what, prior.raw));
    env.tap.idle_edges(1);
    wait_clk(ANSWERED);
    answer(ACC_READ, '0, error, data);
    @(posedge env.vif.tck);
    case (reset_kind)
      0: pulse(1'b0, LOW);
      1: env.tap.tms_reset();
      2: pulse(1'b1, LOW);
      default: pulse(1'b1, CORE_LONG);
    endcase
    env.tap.idle_edges(GAP);
    if (reset_kind < 2) begin
      expect_capture(what, 1'b1);
    end else begin
      env.tap.select_access();
      first_capture(cap);
      check(cap.ready && cap.error && cap.rejected && !cap.lost && cap.zero == 0 &&
            cap.data == data, $sformatf(
            "%s: capture shows 0x%015h, expected ready, error, rejected and rdata 0x%08h", what,
            cap.raw, data));
      first_capture(cap);
      check(cap.raw == 0, $sformatf("%s: second capture shows 0x%015h, expected all zero", what,
                                    cap.raw));
    end
    expect_model(what);
    expect_fresh(what);
  endtask

  // APB WINDOW READ AHEAD OF A TAP WRITE
  // The window read is set up just ahead of the second rising TCK edge after the Update-DR, the
  // earliest start, and trst_n comes at_ps after the Update-DR falling edge while it is still in
  // progress
  task automatic ahead_trial(input int at_ps);
    string what;
    logic [31:0] value;
    logic [31:0] rdata;
    bit err;
    int unsigned waited;
    longint unsigned start_time;
    longint unsigned setup_time;
    longint unsigned reset_time;
    longint unsigned reset_cycle;
    longint unsigned apb_end;
    outcome_e outcome;
    amb_tap_cap_t prior;
    int lead = 3 * int'(env.vif.tck_half_ps) - 2 * int'(clk_ps);
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    value = 32'h0D00 + 32'(trials);
    what = $sformatf("trst_n %0d ps into a TAP write behind an APB window read", at_ps);
    prepare(ACC_WINDOW);
    env.tap.select_access();
    env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, value, prior, 1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the start shows 0x%015h", what,
                                    prior.raw));
    @(negedge env.vif.tck);  // the access starts; Run-Test/Idle next
    start_time = $time;
    env.vif.tms = 1'b0;
    fork
      begin
        #(lead);
        apb_at(1'b0, address(ACC_WINDOW), '0, rdata, err, setup_time, waited);
        apb_end = env.apb.last_access_cycle;
      end
      begin
        #(at_ps);
        env.vif.tms = 1'b1;
        env.vif.trst_n = 1'b0;
        reset_time = $time;
        reset_cycle = env.vif.cycle;
        repeat (TRST_LOW) @(negedge env.vif.clk);
        env.vif.trst_n = 1'b1;
        env.tap.note_reset();
      end
    join
    outcome = stated_outcome(start_time, reset_time);
    check(outcome != OUTCOME_EITHER, $sformatf("%s: reset between the stated bounds", what));
    check(setup_time < start_time + 3 * longint'(env.vif.tck_half_ps), $sformatf(
          "%s: APB window read set up %0d ps after the Update-DR, not ahead of the start", what,
          setup_time - start_time));
    check(apb_end >= reset_cycle, $sformatf(
          "%s: APB window read ended %0d cycles ahead of the reset, not in progress", what,
          reset_cycle - apb_end));
    check(!err && rdata == window_value, $sformatf(
          "%s: APB window read returned 0x%08h, error %0d, expected 0x%08h", what, rdata, err,
          window_value));
    check(waited <= window_wait, $sformatf(
          "%s: APB window read set up ahead of the start waited %0d cycles, %0d alone", what,
          waited, window_wait));
    info($sformatf("%s: APB window read waited %0d (alone %0d), stated %s", what, waited,
                   window_wait, outcome.name()));
    wait_clk(DRAIN);
    if (outcome == OUTCOME_ONCE) performed(KIND_WRITE, value);
    expect_capture(what, 1'b1);
    expect_model(what);
    expect_fresh(what);
  endtask

  // APB TRANSFERS AND A TAP ACCESS NOT STARTED
  // APB reads of ID back to back from the Update-DR falling edge, each set up before the second
  // rising TCK edge after it, while the TAP write is not yet started. With early, trst_n just
  // after the first rising edge drops the write before its start, and the reads go on until 12
  // cycles past the latest start.
  task automatic unstarted_trial(input bit early);
    string what;
    logic [31:0] value;
    logic [31:0] rdata;
    bit err;
    int unsigned waited;
    int unsigned reads = 0;
    longint unsigned start_time;
    longint unsigned setup_time;
    longint unsigned last_setup;
    amb_tap_cap_t prior;
    amb_tap_cap_t cap;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    value = 32'h0F00 + 32'(trials);
    what = early ? "APB reads after trst_n before the start of a TAP write" :
        "APB reads ahead of the start of a TAP write";
    env.tap.select_access();
    env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, value, prior, 1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the start shows 0x%015h", what,
                                    prior.raw));
    @(negedge env.vif.tck);
    start_time = $time;
    env.vif.tms = 1'b0;
    last_setup = start_time + 3 * longint'(env.vif.tck_half_ps);
    fork
      if (early) begin
        @(posedge env.vif.tck);
        #1000;
        env.tap.trst_low();
        repeat (TRST_LOW) @(negedge env.vif.clk);
        env.tap.trst_high();
      end
      begin
        if (early) last_setup += 16 * clk_ps;
        forever begin
          apb_at(1'b0, REG_ID, '0, rdata, err, setup_time, waited);
          if (setup_time >= last_setup) break;
          reads++;
          check(!err && rdata == ID_VALUE, $sformatf(
                "%s: APB read of ID %0d ps after the Update-DR returned 0x%08h, error %0d", what,
                setup_time - start_time, rdata, err));
          check(waited == idle_wait[0], $sformatf(
                "%s: APB read set up %0d ps after the Update-DR waited %0d cycles, %0d alone",
                what, setup_time - start_time, waited, idle_wait[0]));
        end
      end
    join
    check(reads >= 4, $sformatf("%s: only %0d APB reads", what, reads));
    if (early) begin
      wait_clk(DRAIN);
      expect_capture(what, 1'b1);
    end else begin
      env.tap.access_poll(cap);
      check(cap.ready && !cap.error && !cap.lost && !cap.rejected && cap.data == 0, $sformatf(
            "%s: TAP write ended with capture 0x%015h", what, cap.raw));
      performed(KIND_WRITE, value);
    end
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    access_e accesses[4] = '{ACC_POP, ACC_WRITE, ACC_READ, ACC_WINDOW};
    drop_e drops[3] = '{DROP_TAP_HELD, DROP_TAP_EARLY, DROP_CORE};
    int half = int'(env.vif.tck_half_ps);
    int cycle;
    setup(1'b1);
    cycle = int'(clk_ps);
    info($sformatf("APB waits alone: %0d local, %0d collar window", idle_wait[0], window_wait));

    foreach (accesses[a]) held_trial(accesses[a], 1'b0, 0);
    foreach (accesses[a]) held_trial(accesses[a], 1'b1, GAP);

    foreach (drops[d]) begin
      for (int core_pair = 0; core_pair < 2; core_pair++) begin
        for (int unsigned edges = 0; edges < GAP; edges++)
          pair_trial(drops[d], core_pair != 0, edges, edges % 2 == 0 ? ACC_WRITE : ACC_READ);
      end
    end

    for (int unsigned r = 0; r < 4; r++) rejected_trial(r);

    for (int p = 0; p < 3; p++) begin
      ahead_trial(3 * half - 100);
      ahead_trial(3 * half + 2 * cycle + 100);
      ahead_trial(3 * half + 3 * cycle);
      ahead_trial(3 * half + 4 * cycle + 100);
    end
    for (int p = 0; p < 3; p++) begin
      unstarted_trial(1'b0);
      unstarted_trial(1'b1);
    end
  endtask
endclass

function automatic amb_test_base amb_tap_reset_test_create(string name);
  case (name)
    "tap_capture_reset": begin
      amb_test_tap_capture_reset t = new();
      return t;
    end
    "tap_reset_sequence": begin
      amb_test_tap_reset_sequence t = new();
      return t;
    end
    "tap_reset_both": begin
      amb_test_tap_reset_both t = new();
      return t;
    end
    "tap_reset_started": begin
      amb_test_tap_reset_started t = new();
      return t;
    end
    "tap_reset_kept": begin
      amb_test_tap_reset_kept t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
