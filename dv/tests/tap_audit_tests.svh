// Top-level tests of single stated TAP capture outcomes under core resets, TAP resets and both.

// SHARED HELPERS
class amb_tap_audit_test extends amb_tap_reset_test;
  logic [31:0] window_value;  // collar window word that a TAP window read returns

  function logic [NET_ACCESS_W-1:0] cap_word(input bit ready, input bit error, input bit lost,
                                             input logic [31:0] data);
    return {data, 22'h0, lost, 1'b0, error, ready};
  endfunction

  task automatic expect_word(input string what, input string which, input amb_tap_cap_t cap,
                             input logic [NET_ACCESS_W-1:0] word);
    check(cap.raw == word, $sformatf(
          "%s: %s capture shows 0x%015h, expected 0x%015h", what, which, cap.raw, word));
  endtask

  // Error bit of a TAP POP that the core performs now
  function bit pop_error();
    return !(fifo_loaded && popped < expected.size());
  endfunction

  // Answer that a TAP access performed now is captured with
  task automatic held_answer(input kind_e kind, output bit error, output logic [31:0] data);
    error = kind == KIND_POP ? pop_error() : 1'b0;
    data  = '0;
    if (kind == KIND_WINDOW) begin
      reg_read(target(KIND_WINDOW), window_value);
      check(!last_err, "APB collar window read answered PSLVERR");
      data = window_value;
    end
  endtask

  // Start from the TAP and return at the falling TCK edge in Update-DR, where the access starts,
  // with TMS low so that Run-Test/Idle follows. The access SIB is open ahead of the start scan, so
  // the edge counts run from the Update-DR of the scan with REG_ACCESS on its path.
  task automatic launch(input kind_e kind, input logic [31:0] value, input string what,
                        output longint unsigned start_time);
    amb_tap_cap_t prior;
    env.tap.select_access();
    env.tap.access_scan(1'b1, kind != KIND_WINDOW, target(kind), value, prior, 1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the start shows 0x%015h", what, prior.raw
          ));
    @(negedge env.vif.tck);
    start_time  = $time;
    env.vif.tms = 1'b0;
  endtask

  // Latest take of a request by the core, from the Update-DR falling edge
  function longint unsigned take_bound();
    return 3 * longint'(env.vif.tck_half_ps) + 4 * clk_ps;
  endfunction

  task automatic release_core_after_edge();
    @(posedge env.vif.tck);
    #1000;
    env.vif.rst_n = 1'b1;
    note_core_reset();
  endtask
endclass

// CORE RESET ALONE ON A TAP ACCESS
// A request that is at the core, or that rises while the core is in reset, is answered lost when
// the core leaves reset: the capture shows ready 1, lost 1, error 0 and rdata 0, and the access is
// never performed. Captures during the reset show ready 0, or a result held before it with lost 0.
// A core reset during the shift of a capture changes neither the shifted word nor the IR.
class amb_test_tap_core_lost extends amb_tap_audit_test;
  localparam int unsigned CORE_LONG = 60;  // cycles of a core reset that a request rises in
  localparam int unsigned LOW = 8;  // cycles of a core reset pulse

  task automatic expect_lost_answer(input string what);
    amb_tap_cap_t cap;
    env.tap.select_access();
    first_capture(cap);
    expect_word(what, "first", cap, cap_word(1'b1, 1'b0, 1'b1, '0));
    first_capture(cap);
    expect_word(what, "second", cap, '0);
  endtask

  task automatic expect_state(input string what);
    expect_model(what);
    expect_fresh(what);
  endtask

  // Core reset 1 ns after the Update-DR falling edge, ahead of any take, for CORE_LONG cycles
  task automatic raised_trial(input kind_e kind);
    string what;
    longint unsigned start_time;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("TAP %s, core reset from 1 ns after its Update-DR for %0d cycles", kind.name(),
                     CORE_LONG);
    launch(kind, 32'h1200 + 32'(trials), what, start_time);
    #1000;
    env.assert_core_reset();
    wait_clk(CORE_LONG);
    release_core_after_edge();
    env.tap.idle_edges(GAP);
    expect_lost_answer(what);
    expect_state(what);
  endtask

  // The whole start scan and one capture scan while the core is in reset
  task automatic in_reset_trial(input kind_e kind);
    string what;
    longint unsigned start_time;
    amb_tap_cap_t cap;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("TAP %s started and polled while the core is in reset", kind.name());
    @(negedge env.vif.clk);
    env.assert_core_reset();
    launch(kind, 32'h1280 + 32'(trials), what, start_time);
    env.tap.idle_edges(1);
    first_capture(cap);
    check(env.vif.rst_n === 1'b0, $sformatf("%s: core left reset during the scans", what));
    check(
        !cap.ready && !cap.error && !cap.rejected && cap.zero == 0 && cap.data == 0,
        $sformatf("%s: capture in the core reset shows 0x%015h, expected ready 0", what, cap.raw));
    info($sformatf("%s: capture in the core reset shows lost %0d", what, cap.lost));
    release_core_after_edge();
    env.tap.idle_edges(GAP);
    expect_lost_answer(what);
    expect_state(what);
  endtask

  // A TAP window read that the core has taken and is still performing, since its wait states
  // last past the reset
  task automatic taken_trial(input int unsigned after_ps);
    string what;
    longint unsigned start_time;
    longint unsigned earliest_end;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("TAP window read, core reset %0d ps after its latest take", after_ps);
    launch(KIND_WINDOW, '0, what, start_time);
    earliest_end = start_time + 3 * longint'(env.vif.tck_half_ps) +
        (longint'(window_wait) - 1) * clk_ps;
    #(take_bound() + after_ps);
    env.assert_core_reset();
    check($time < earliest_end, $sformatf(
          "%s: reset after the earliest end of the window read", what));
    wait_clk(LOW);
    release_core_after_edge();
    env.tap.idle_edges(GAP);
    expect_lost_answer(what);
    expect_state(what);
  endtask

  // A result held at the TAP side, captured during a core reset
  task automatic held_trial(input kind_e kind);
    string what;
    bit error;
    logic [31:0] data;
    amb_tap_cap_t cap;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("held result of a TAP %s captured in a core reset", kind.name());
    held_answer(kind, error, data);
    hold_result(kind, 32'h12C0 + 32'(trials), what);
    @(posedge env.vif.tck);
    #1000;
    env.assert_core_reset();
    env.tap.select_access();
    first_capture(cap);
    expect_word(what, "first", cap, cap_word(1'b1, error, 1'b0, data));
    first_capture(cap);
    expect_word(what, "second", cap, '0);
    check(env.vif.rst_n === 1'b0, $sformatf("%s: core left reset during the scans", what));
    release_core_after_edge();
    env.tap.idle_edges(GAP);
    first_capture(cap);
    expect_word(what, "after the reset", cap, '0);
    expect_state(what);
  endtask

  // A core reset pulse in Shift-DR of the scan whose capture took a held result
  task automatic scan_trial(input kind_e kind);
    string what;
    bit error;
    logic [31:0] data;
    amb_tap_cap_t cap;
    longint unsigned reset_time;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf("core reset in Shift-DR of the capture of a held TAP %s", kind.name());
    held_answer(kind, error, data);
    hold_result(kind, 32'h1340 + 32'(trials), what);
    env.tap.select_access();
    fork
      first_capture(cap);
      begin
        // Select-DR, Capture-DR and Shift-DR take the first three edges. The scan is 61 bits,
        // the three root SIBs ahead of REG_ACCESS, so the reset falls in its REG_ACCESS bits.
        repeat (12) @(posedge env.vif.tck);
        #1000;
        reset_time = $time;
        env.assert_core_reset();
        wait_clk(LOW);
        env.vif.rst_n = 1'b1;
        note_core_reset();
      end
    join
    check(reset_time < $time - 30 * longint'(env.vif.tck_half_ps), $sformatf(
          "%s: core reset not inside the shift", what));
    expect_word(what, "shifted", cap, cap_word(1'b1, error, 1'b0, data));
    env.tap.idle_edges(GAP);
    first_capture(cap);
    expect_word(what, "next", cap, '0);
    expect_state(what);
  endtask

  // Two core resets edges apart, the request raised inside the first
  task automatic pair_trial(input kind_e kind, input int unsigned edges);
    string what;
    longint unsigned start_time;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf(
        "TAP %s, request raised in a core reset, second core reset %0d edges later",
        kind.name(),
        edges
    );
    launch(kind, 32'h1380 + 32'(trials), what, start_time);
    #1000;
    env.assert_core_reset();
    wait_clk(CORE_LONG);
    release_core_after_edge();
    repeat (edges) @(posedge env.vif.tck);
    #5000;
    env.assert_core_reset();
    wait_clk(LOW);
    release_core_after_edge();
    env.tap.idle_edges(GAP);
    expect_lost_answer(what);
    expect_state(what);
  endtask

  virtual task run();
    kind_e kinds[3] = '{KIND_POP, KIND_WRITE, KIND_WINDOW};
    setup(1'b0);
    info($sformatf("APB waits alone: %0d local, %0d collar window", idle_wait[0], window_wait));
    check(window_wait >= 7, $sformatf(
          "collar window read waits %0d cycles, too few to hold a core reset inside a TAP one",
          window_wait
          ));
    for (int p = 0; p < 2; p++) foreach (kinds[k]) raised_trial(kinds[k]);
    foreach (kinds[k]) in_reset_trial(kinds[k]);
    for (int p = 0; p < 3; p++) taken_trial(200 + 400 * p);
    foreach (kinds[k]) held_trial(kinds[k]);
    foreach (kinds[k]) scan_trial(kinds[k]);
    for (int unsigned edges = 0; edges < GAP; edges++)
      pair_trial(edges % 2 == 0 ? KIND_WRITE : KIND_POP, edges);
  endtask
endclass

// TRST_N AFTER THE CORE TOOK A TAP POP OR WRITE
// An APB collar window read set up just ahead of the second rising TCK edge after the Update-DR
// holds the TAP access at the core after its start. trst_n falls past the stated start bound and
// before the window read ends, so the core has started the access and not finished it. The access
// is performed exactly once, the next capture shows lost alone, the window read is not delayed,
// and an APB read of ID set up in the cycle after the window read waits for the TAP access and
// ends at most 3 cycles later than alone.
class amb_test_tap_reset_taken extends amb_tap_audit_test;
  int unsigned pair_alone[2];  // waits of the window read and of the ID read behind it, alone

  // An APB collar window read and, back to back in the cycle after it completes, a read of ID.
  // The first setup phase is at the next falling clock edge.
  task automatic apb_pair(output logic [31:0] rdata[2], output bit err[2],
                          output longint unsigned setup_time, output longint unsigned ends[2],
                          output int unsigned waited[2]);
    logic [15:0] addrs[2];
    addrs = '{target(KIND_WINDOW), REG_ID};
    for (int k = 0; k < 2; k++) begin
      longint unsigned setup_cycle;
      @(negedge env.vif.clk);
      if (k == 0) setup_time = $time;
      setup_cycle = env.vif.cycle;
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = 1'b0;
      env.vif.paddr = addrs[k];
      env.vif.pstrb = 4'h0;
      @(negedge env.vif.clk);
      env.vif.penable = 1'b1;
      forever begin
        #1;
        if (env.vif.pready === 1'b1) break;
        if (env.vif.cycle - setup_cycle > 200) begin
          error($sformatf("APB read of 0x%04h hung", addrs[k]));
          break;
        end
        @(negedge env.vif.clk);
      end
      rdata[k] = env.vif.prdata;
      err[k] = env.vif.pslverr;
      ends[k] = env.vif.cycle;
      waited[k] = int'(ends[k] - setup_cycle);
    end
    @(negedge env.vif.clk);
    env.apb.idle_pins();
  endtask

  task automatic measure_pair();
    logic [31:0] rdata[2];
    bit err[2];
    longint unsigned setup_time;
    longint unsigned ends[2];
    int unsigned waited[2];
    pair_alone = '{0, 0};
    repeat (4) begin
      apb_pair(rdata, err, setup_time, ends, waited);
      check(!err[0] && !err[1] && rdata[1] == ID_VALUE, "APB reads alone answered wrongly");
      if (pair_alone[1] != 0)
        check(waited[1] == pair_alone[1], $sformatf(
              "APB read of ID behind a window read waits %0d and %0d cycles alone",
              waited[1],
              pair_alone[1]
              ));
      foreach (waited[k]) if (waited[k] > pair_alone[k]) pair_alone[k] = waited[k];
    end
    check(pair_alone[0] <= window_wait, $sformatf(
          "window read of a pair waits %0d cycles, alone %0d", pair_alone[0], window_wait));
  endtask

  task automatic trial(input kind_e kind, input int unsigned after_edge_ps);
    string what;
    logic [31:0] value;
    logic [31:0] rdata[2];
    bit err[2];
    longint unsigned ends[2];
    int unsigned waited[2];
    longint unsigned start_time;
    longint unsigned setup_time;
    longint unsigned reset_time;
    longint unsigned reset_cycle;
    int lead = 3 * int'(env.vif.tck_half_ps) - 2 * int'(clk_ps);
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    value = 32'h1400 + 32'(trials);
    what = $sformatf(
        "trst_n %0d ps after the second TCK edge of a TAP %s held behind a window read",
        after_edge_ps,
        kind.name()
    );
    reg_read(target(KIND_WINDOW), window_value);
    check(!last_err, "APB collar window read answered PSLVERR");
    launch(kind, value, what, start_time);
    fork
      begin
        #(lead);
        apb_pair(rdata, err, setup_time, ends, waited);
      end
      begin
        #(3 * int'(env.vif.tck_half_ps) + int'(after_edge_ps));
        env.vif.tms = 1'b1;
        env.vif.trst_n = 1'b0;
        reset_time = $time;
        reset_cycle = env.vif.cycle;
        repeat (TRST_LOW) @(negedge env.vif.clk);
        env.vif.trst_n = 1'b1;
        env.tap.note_reset();
      end
    join

    // Placement: window read ahead of any take, reset after the stated start bound and before
    // the window read ends
    check(setup_time < start_time + 3 * longint'(env.vif.tck_half_ps), $sformatf(
          "%s: window read set up %0d ps after the Update-DR, not ahead of the start",
          what,
          setup_time - start_time
          ));
    check(stated_outcome(start_time, reset_time) == OUTCOME_ONCE, $sformatf(
          "%s: reset %0d ps after the Update-DR, not after the stated start",
          what,
          reset_time - start_time
          ));
    check(ends[0] > reset_cycle, $sformatf(
          "%s: window read ended %0d cycles ahead of the reset, TAP access not held",
          what,
          reset_cycle - ends[0]
          ));

    // APB: the window read goes first, the ID read waits for the TAP access
    check(!err[0] && rdata[0] == window_value && waited[0] <= pair_alone[0], $sformatf(
          "%s: window read returned 0x%08h, error %0d, in %0d cycles, expected 0x%08h in %0d",
          what,
          rdata[0],
          err[0],
          waited[0],
          window_value,
          pair_alone[0]
          ));
    check(!err[1] && rdata[1] == ID_VALUE, $sformatf(
          "%s: read of ID behind the window read returned 0x%08h, error %0d", what, rdata[1], err[1]
          ));
    check(waited[1] > pair_alone[1] && waited[1] <= pair_alone[1] + 3, $sformatf(
          "%s: read of ID behind the window read waited %0d cycles, alone %0d, expected %0d to %0d",
          what,
          waited[1],
          pair_alone[1],
          pair_alone[1] + 1,
          pair_alone[1] + 3
          ));
    info($sformatf(
         "%s: window read waited %0d, read of ID %0d (alone %0d and %0d)",
         what,
         waited[0],
         waited[1],
         pair_alone[0],
         pair_alone[1]
         ));

    wait_clk(DRAIN);
    performed(kind, value);
    expect_capture(what, 1'b1);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    kind_e kinds[2] = '{KIND_POP, KIND_WRITE};
    int cycle;
    setup(1'b1);
    measure_pair();
    cycle = int'(clk_ps);
    info($sformatf(
         "APB waits alone: %0d local, %0d window, pair %0d and %0d",
         idle_wait[0],
         window_wait,
         pair_alone[0],
         pair_alone[1]
         ));
    for (int p = 0; p < 3; p++) begin
      foreach (kinds[k]) begin
        trial(kinds[k], 2 * cycle + 200);
        trial(kinds[k], 3 * cycle);
        trial(kinds[k], 4 * cycle + 200);
      end
    end
    drain_and_check("at the end");
  endtask
endclass

// TAP RESET IN SHIFT-DR
// The capture takes the held result or the lost report at the rising edge that leaves
// Capture-DR, so trst_n after it, from 0 to 49 bits of REG_ACCESS into the shift, loses the
// shifted word without a report. The scan has REG_ACCESS on its path behind the three root SIBs,
// so the reset comes 3 bits later than in a scan of REG_ACCESS alone, and a reset before any bit
// is shifted is also tried. The REG_ACCESS bits shifted before the reset are the captured word.
// While trst_n is low tdo_en stays low, and TMS and TDI are ignored.
class amb_test_tap_shift_reset extends amb_tap_audit_test;
  // Capture-DR, the capture edge into Shift-DR, bits shifted, then trst_n held over two TCK
  // cycles with TMS and TDI toggling, and released with TMS high
  task automatic shift_then_trst(input int unsigned bits, input string what,
                                 output logic [63:0] dout);
    bit tdo_bit;
    env.tap.to_capture_dr();
    env.tap.step(1'b0);
    dout = '0;
    for (int unsigned i = 0; i < bits; i++) begin
      env.tap.tick(1'b0, 1'b0, tdo_bit);
      dout[i] = tdo_bit;
    end
    #1000;
    // tdo_en rises at the first falling edge in Shift-DR
    if (bits != 0) check(env.vif.tdo_en === 1'b1, $sformatf("%s: tdo_en low in Shift-DR", what));
    env.vif.trst_n = 1'b0;
    #1000;
    check(env.vif.tdo_en === 1'b0, $sformatf("%s: tdo_en high 1 ns into trst_n", what));
    for (int e = 0; e < 4; e++) begin
      @(negedge env.vif.tck);
      env.vif.tms = e[0] == 1'b0;
      env.vif.tdi = e[0];
      #1000;
      check(env.vif.tdo_en === 1'b0, $sformatf("%s: tdo_en high while trst_n is low", what));
    end
    @(negedge env.vif.tck);
    env.vif.tms = 1'b1;
    env.vif.tdi = 1'b0;
    #1000;
    env.vif.trst_n = 1'b1;
    env.tap.note_reset();
  endtask

  // bits counts REG_ACCESS bits, -1 a reset before the first bit of the scan
  task automatic trial(input kind_e kind, input hold_e hold, input int bits);
    string what;
    bit error;
    logic [31:0] data;
    logic [63:0] dout;
    logic [NET_ACCESS_W-1:0] word;
    logic [63:0] mask;
    int pos;
    int unsigned shifted;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf(
        "trst_n %0d bits of REG_ACCESS into the shift of a capture of %s of a TAP %s",
        bits,
        hold.name(),
        kind.name()
    );
    held_answer(kind, error, data);
    hold_result(kind, 32'h1500 + 32'(trials), what);
    word = cap_word(1'b1, error, 1'b0, data);
    if (hold == HOLD_REPORT) begin
      env.tap.trst_pulse();
      env.tap.idle_edges(GAP);
      word = cap_word(1'b0, 1'b0, 1'b1, '0);
    end
    env.tap.select_access();
    pos = env.tap.net.position(NET_ELEM_ACCESS, 0, 0);
    shifted = bits < 0 ? 0 : pos + bits;
    shift_then_trst(shifted, what, dout);
    if (bits > 0) begin
      dout = dout >> pos;
      mask = (64'h1 << bits) - 1;
      check(((dout ^ 64'(word)) & mask) == 0, $sformatf(
            "%s: shifted 0x%015h in the low %0d bits of REG_ACCESS, captured word 0x%015h",
            what,
            dout & mask,
            bits,
            word
            ));
    end
    env.tap.idle_edges(GAP);
    expect_capture(what, 1'b0);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    kind_e kinds[3] = '{KIND_POP, KIND_WRITE, KIND_WINDOW};
    int bits[5] = '{-1, 0, 1, 4, 49};
    setup(1'b1);
    foreach (bits[b]) foreach (kinds[k]) trial(kinds[k], HOLD_RESULT, bits[b]);
    trial(KIND_POP, HOLD_REPORT, -1);
    trial(KIND_POP, HOLD_REPORT, 0);
    trial(KIND_WRITE, HOLD_REPORT, 4);
    trial(KIND_WINDOW, HOLD_REPORT, 49);
    drain_and_check("at the end");
  endtask
endclass

// BOTH RESETS TOGETHER AFTER THE CORE TOOK THE ACCESS
// The orders of tap_reset_both, with the first reset from just after the latest take of a TAP
// POP or write to when its answer may be held. The next capture shows nothing, the access is not
// performed after the resets, and a fresh access works.
class amb_test_tap_reset_both_taken extends amb_test_tap_reset_both;
  task automatic taken_trial(input order_e order, input int unsigned edges,
                             input int unsigned after_ps, input kind_e kind);
    string what;
    amb_tap_cap_t prior;
    trials++;
    env.tap.tck_stretch(int'(clk_ps) / 7);
    what = $sformatf(
        "%s, %0d edges apart, first reset %0d ps after the latest take of a TAP %s",
        order.name(),
        edges,
        after_ps,
        kind.name()
    );
    env.tap.select_access();
    env.tap.access_scan(1'b1, 1'b1, target(kind), 32'h1600 + 32'(trials), prior, 1'b1);
    check(prior.raw == 0, $sformatf("%s: capture ahead of the start shows 0x%015h", what, prior.raw
          ));
    @(negedge env.vif.tck);
    env.vif.tms = 1'b0;
    // resets() waits 1 ns before the first reset
    #(3 * longint'(env.vif.tck_half_ps) + 4 * clk_ps + longint'(after_ps) - 1000);
    resets(order, edges);
    expect_capture(what, 1'b0);
    expect_model(what);
    expect_fresh(what);
  endtask

  virtual task run();
    int unsigned afters[4] = '{1000, 10000, 30000, 60000};
    order_e orders[5] = '{
        BOTH_SAME,
        BOTH_TRST_FIRST,
        BOTH_CORE_FIRST,
        BOTH_TRST_INSIDE,
        BOTH_CORE_INSIDE
    };
    setup(1'b0);
    foreach (afters[a]) begin
      foreach (orders[o])
      taken_trial(orders[o], 0, afters[a], (a + o) % 2 == 0 ? KIND_POP : KIND_WRITE);
      for (int unsigned edges = 0; edges < GAP; edges++) begin
        taken_trial(BOTH_CORE_AFTER_TRST, edges, afters[a], edges % 2 == 0 ? KIND_POP : KIND_WRITE);
        taken_trial(BOTH_TRST_AFTER_CORE, edges, afters[a], edges % 2 == 0 ? KIND_WRITE : KIND_POP);
      end
    end
  endtask
endclass

function automatic amb_test_base amb_tap_audit_test_create(string name);
  case (name)
    "tap_core_lost": begin
      amb_test_tap_core_lost t = new();
      return t;
    end
    "tap_reset_taken": begin
      amb_test_tap_reset_taken t = new();
      return t;
    end
    "tap_shift_reset": begin
      amb_test_tap_shift_reset t = new();
      return t;
    end
    "tap_reset_both_taken": begin
      amb_test_tap_reset_both_taken t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
