// Top-level tests of the access network, every TDO bit checked against the network model.

// SHARED HELPERS
// Scans of any length from Run-Test/Idle, Update or Test-Logic-Reset. The TAP driver's pin monitor
// checks every TDO bit of each NETWORK scan against the network model and applies its Update-DR
// and every TAP reset to it. REG_ACCESS expectations are set by each test from the register access
// protocol, results from COLLAR_STATUS as the model and the specification predict it.
class amb_network_test extends amb_test_reset_domains;
  localparam int unsigned ANSWERED = 300;  // clk cycles after a start by which the result is held

  typedef enum {
    EXIT_UPDATE,  // Exit1, Update-DR, Run-Test/Idle
    EXIT_TLR,  // TMS high from the last shift on: Exit1, Update-DR, Select-DR, Select-IR, TLR
    EXIT_TRST  // trst_n pulse in Shift-DR after the last shift
  } exit_e;

  amb_network_model net;
  longint unsigned tck_cycles = 0;  // rising TCK edges of the scans made here
  int unsigned net_scans = 0;
  int rst_fall_at = -1;  // next scan: rst_n falls this many rising edges before its capture edge
  logic [15:0] watch_regs[$];
  logic [31:0] watch_values[$];
  logic [NET_RESULT_W-1:0] result_now[];  // expected result per collar

  function void bind_model();
    net = env.tap.net;
    result_now = new[int'(cfg.num_collars)];
    foreach (result_now[c]) result_now[c] = '0;
    net.results_zero();
    net.status_unknown();
    access_expect(1'b0, 1'b0, 1'b0, 1'b0);
  endfunction

  virtual task body();
  endtask

  // Every scan made here went through the driver's monitor, which checked every TDO bit
  virtual task run();
    int unsigned monitored = env.tap.net_scans;
    body();
    info($sformatf("%0d network scans made here, %0d checked by the TAP monitor, %0d TDO bits",
                   net_scans, env.tap.net_scans, env.tap.net_bits));
    check(net_scans > 0 && env.tap.net_scans - monitored >= net_scans, $sformatf(
          "the TAP monitor checked %0d network scans of the %0d made here",
          env.tap.net_scans - monitored, net_scans));
  endtask

  function string pick(input bit cond, input string yes, input string no);
    return cond ? yes : no;
  endfunction

  // REG_ACCESS capture; ready, error and rdata can be left open. The model checks rdata 0
  // whenever the captured ready is 0.
  function void access_expect(input bit ready, input bit error, input bit rejected, input bit lost,
                              input logic [31:0] rdata = '0, input bit ready_open = 1'b0,
                              input bit error_open = 1'b0, input bit rdata_open = 1'b0);
    net.access_expect(ready, error, rejected, lost, rdata, !rdata_open);
    if (ready_open) net.access_known[NET_OUT_READY] = 1'b0;
    if (error_open) net.access_known[NET_OUT_ERROR] = 1'b0;
    if (rdata_open) net.access_known[NET_OUT_RDATA_LSB+:32] = '0;
  endfunction

  function bit payload_starts();
    return net.starts(net.last_payload, net.last_payload_known) == NET_YES;
  endfunction

  function bit payload_start_free();
    return net.starts(net.last_payload, net.last_payload_known) == NET_NO;
  endfunction

  // TAP STEPS
  task automatic step(input bit tms);
    env.tap.step(tms);
    tck_cycles++;
  endtask

  task automatic tick(input bit tms, input bit tdi, output bit tdo);
    env.tap.tick(tms, tdi, tdo);
    tck_cycles++;
  endtask

  task automatic drop_core_reset();
    #1000;
    env.vif.rst_n = 1'b0;
  endtask

  // Capture-DR and Shift-DR of NETWORK, din shifted LSB first, then the exit. The capture edge is
  // the rising edge that enters Shift-DR. With rst_fall_at >= 0, rst_n falls 1 ns after the
  // rising edge that lies that many edges before the capture edge (idle edges are added in
  // Run-Test/Idle for more than three).
  task automatic raw_scan(input amb_net_bits_t din, output amb_net_bits_t dout,
                          input exit_e how = EXIT_UPDATE, input string what = "");
    int unsigned n = din.size();
    int unsigned errors_before;
    string path = $sformatf("path %0d, %s", net.known() ? net.length() : 0, net.config_text());
    bit out_bit;
    env.tap.select_ir(IR_NETWORK);
    errors_before = amb_report::errors;
    if (rst_fall_at >= 3 && env.tap.state != TAP_RTI) step(1'b0);
    if (rst_fall_at >= 3) begin
      // From just after a rising edge in Run-Test/Idle, TMS still low
      @(posedge env.vif.tck);
      tck_cycles++;
      drop_core_reset();
      repeat (rst_fall_at - 3) step(1'b0);
      env.tap.state = TAP_RTI;
    end
    case (env.tap.state)
      TAP_TLR: begin
        step(1'b0);
        step(1'b1);
      end
      default: step(1'b1);
    endcase
    if (rst_fall_at == 2) drop_core_reset();
    step(1'b0);  // Capture-DR
    if (rst_fall_at == 1) drop_core_reset();
    rst_fall_at = -1;
    dout = new[n];
    if (n == 0) begin
      // Capture-DR, Exit1-DR, Update-DR with no shift
      step(1'b1);
      step(1'b1);
      step(1'b0);
      env.tap.state = TAP_RTI;
      net_scans++;
      if (amb_report::errors != errors_before)
        error($sformatf("%s: the scan with no shift above failed (%s)", what, path));
      return;
    end
    step(1'b0);  // capture edge, Shift-DR
    for (int unsigned i = 0; i < n; i++) begin
      tick(how != EXIT_TRST && i == n - 1, din[i], out_bit);
      if (env.vif.tdo_en !== 1'b1) error("TDO not enabled in Shift-DR of NETWORK");
      dout[i] = out_bit;
    end
    case (how)
      EXIT_UPDATE: begin
        step(1'b1);  // Update-DR
        step(1'b0);  // Run-Test/Idle, after the update at the falling edge
        env.tap.state = TAP_RTI;
      end
      EXIT_TLR: begin
        repeat (4) step(1'b1);
        env.tap.note_reset();
        step(1'b0);
        env.tap.state = TAP_RTI;
      end
      default: begin
        env.tap.trst_pulse();
        tck_cycles += 2;
      end
    endcase
    net_scans++;
    if (amb_report::errors != errors_before)
      error($sformatf("%s: the scan of %0d bits above failed (%s)", what, n, path));
  endtask

  // A scan whose last path-length bits load next and payload; extra random bits go first and must
  // leave at TDO right after the path, which checks its length
  task automatic net_scan(input amb_net_cfg_t next, input amb_net_access_t payload,
                          input string what, output amb_net_bits_t dout,
                          input int unsigned extra = 0);
    amb_net_bits_t body;
    amb_net_bits_t din;
    body = net.scan_bits(next, payload);
    din  = new[extra + body.size()];
    for (int unsigned i = 0; i < extra; i++) din[i] = $urandom_range(1, 0) != 0;
    foreach (body[i]) din[extra+i] = body[i];
    raw_scan(din, dout, EXIT_UPDATE, what);
  endtask

  // A scan of din as given (any length)
  task automatic free_scan(input amb_net_bits_t din, input string what,
                           output amb_net_bits_t dout, input exit_e how = EXIT_UPDATE);
    raw_scan(din, dout, how, what);
  endtask

  function amb_net_access_t idle_payload();
    return net.payload(1'b0, $urandom_range(1, 0) != 0, 16'($urandom), $urandom,
                       NET_KEY_W'($urandom));
  endfunction

  // Scans with start 0 until the configuration is reached; a capture of REG_ACCESS on the way
  // must match the expectation set before
  task automatic open_to(input amb_net_cfg_t target, input string what);
    amb_net_bits_t dout;
    for (int k = 0; k < 4 && !net.reached(target); k++)
      net_scan(net.step_toward(target), idle_payload(), what, dout);
    check(net.reached(target), $sformatf("%s: configuration not reached in four scans", what));
  endtask

  // REG_ACCESS EXPECTATIONS
  function void expect_access_idle();
    access_expect(1'b0, 1'b0, 1'b0, 1'b0);
  endfunction

  // A result may or may not be held yet: ready and error unknown, rdata unknown
  function void expect_access_pending();
    access_expect(1'b0, 1'b0, 1'b0, 1'b0, '0, 1'b1, 1'b1, 1'b1);
  endfunction

  function amb_net_access_t seen_access(input amb_net_bits_t dout);
    return net.access_seen(dout);
  endfunction

  // The access SIB open (other SIBs as they stand), then the capture of REG_ACCESS checked against
  // the expectation already set
  task automatic capture_access(input string what, output amb_net_access_t seen,
                                input amb_net_access_t payload = '0);
    amb_net_bits_t dout;
    if (!net.access_on()) open_to(net.with_roots(net.sib[NET_SIB_COLLAR], net.sib[NET_SIB_STATUS],
                                                 1'b1), what);
    net_scan(net.current(), payload, what, dout);
    seen = seen_access(dout);
  endtask

  // Poll with start 0 until ready; returns the capture that showed it
  task automatic poll_result(input string what, output amb_net_access_t seen);
    for (int k = 0; k < 200; k++) begin
      expect_access_pending();
      capture_access(what, seen);
      if (seen[NET_OUT_READY] === 1'b1) return;
    end
    error($sformatf("%s: no result after 200 polls", what));
  endtask

  // Start an access through the network in one scan (the access SIB must be open), with the
  // capture of that scan expected idle; next gives the configuration the scan loads
  task automatic start_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input string what, input amb_net_cfg_t next);
    amb_net_bits_t dout;
    check(net.access_on(), $sformatf("%s: access SIB closed at the start", what));
    expect_access_idle();
    net_scan(next, net.payload(1'b1, write, addr, wdata), what, dout);
    check(payload_starts(), $sformatf(
          "%s: model does not see the start it was given", what));
  endtask

  // A whole access through the network: start, then poll; checks ready, error 0, lost 0, and
  // returns rdata
  task automatic net_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, input string what);
    amb_net_access_t seen;
    if (!net.access_on()) open_to(net.with_roots(net.sib[NET_SIB_COLLAR], net.sib[NET_SIB_STATUS],
                                                 1'b1), what);
    start_access(write, addr, wdata, what, net.current());
    poll_result(what, seen);
    check(seen[NET_OUT_ERROR] === 1'b0 && seen[NET_OUT_LOST] === 1'b0 &&
          seen[NET_OUT_REJECTED] === 1'b0, $sformatf(
          "%s: result capture 0x%015h, expected error 0, rejected 0, lost 0", what, seen));
    rdata = seen[NET_OUT_RDATA_LSB+:32];
    expect_access_idle();
  endtask

  // COLLAR RESULTS
  function void set_result(input int unsigned c, input logic [NET_RESULT_W-1:0] value);
    result_now[c] = value;
    net.set_result(c, value);
  endfunction

  // Every collar's COLLAR_STATUS bits 3:0 over the APB against the expected results
  task automatic check_collar_status(input string what);
    logic [31:0] value;
    for (int unsigned c = 0; c < cfg.num_collars; c++) begin
      reg_read(REG_COLLAR_STATUS + 16'(4 * c), value);
      check(!last_err && value[3:0] == result_now[c], $sformatf(
            "%s: COLLAR_STATUS %0d reads 0x%0h over the APB, expected 0x%0h", what, c, value[3:0],
            result_now[c]));
    end
  endtask

  // Every collar result on the path, read in one scan; checked bit by bit by the model
  task automatic read_all_results(input string what, output amb_net_bits_t dout);
    open_to(net.all_results(net.sib[NET_SIB_STATUS], net.sib[NET_SIB_ACCESS]), what);
    net_scan(net.current(), idle_payload(), what, dout);
    for (int unsigned c = 0; c < cfg.num_collars; c++)
      check(net.result_on(c), $sformatf("%s: collar %0d result not on the path", what, c));
  endtask

  // RUNS
  // March C- on the groups of the mask; collars of other groups show done 0 and fail 0 after
  // it. Bits 3:2 change only on the collars of a raw run, to the model's allocation over the
  // fault map of its run. The caller's plan gives the bits that a collar's faults were chosen
  // for, and the model must agree with it.
  task automatic run_groups(input logic [MAX_GROUPS-1:0] groups, input amb_mode_e mode,
                            input logic [1:0] planned[int unsigned], input string what);
    logic [NET_RESULT_W-1:0] predicted[];
    bit pass;
    predicted = new[int'(cfg.num_collars)];
    for (int unsigned c = 0; c < cfg.num_collars; c++) begin
      string text;
      predicted[c] = result_now[c];
      predicted[c][1:0] = 2'b00;
      if (!groups[cfg.shape[c].group]) continue;
      if (mode == MODE_RAW) begin
        predicted[c] = predict_raw(c, text);
        info($sformatf("%s: collar %0d model result 0x%0h (%s)", what, c, predicted[c], text));
      end else predicted[c][1:0] = {predict_fail(c, mode), 1'b1};
    end
    foreach (planned[c])
      check(mode == MODE_RAW && groups[cfg.shape[c].group] && predicted[c][3:2] == planned[c],
            $sformatf("%s: collar %0d planned for repair bits %02b, model result 0x%0h", what, c,
                      planned[c], predicted[c]));
    set_groups(groups, PROG_MARCH_CM, mode);
    run_and_wait(4000000, pass);
    for (int unsigned c = 0; c < cfg.num_collars; c++) set_result(c, predicted[c]);
    info($sformatf("%s: run over, %s", what, results_text()));
  endtask

  function string results_text();
    string text = "results";
    foreach (result_now[c]) text = {text, $sformatf(" %0h", result_now[c])};
    return text;
  endfunction

  // APB WATCH
  // Registers that an access started by mistake would change or that show commands and the FIFO
  task automatic watch_take();
    watch_regs = '{REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS, REG_TOGGLE_BUDGET,
                   REG_HAMMER_COUNT, REG_PAUSE_CYCLES, REG_WALK_BASE, REG_GROUP_CFG,
                   REG_COLLAR_GROUP, REG_ONLINE_CTRL, REG_FIFO_OVERFLOW, REG_FIFO_STATUS};
    watch_values.delete();
    foreach (watch_regs[k]) begin
      logic [31:0] value;
      reg_read(watch_regs[k], value);
      watch_values.push_back(value);
    end
  endtask

  task automatic watch_expect(input string what);
    foreach (watch_regs[k]) begin
      logic [31:0] value;
      reg_read(watch_regs[k], value);
      check(value == watch_values[k], $sformatf(
            "%s: register 0x%04h reads 0x%08h over the APB, expected 0x%08h", what, watch_regs[k],
            value, watch_values[k]));
    end
  endtask

  function void set_watch(input logic [15:0] addr, input logic [31:0] value);
    foreach (watch_regs[k]) if (watch_regs[k] == addr) watch_values[k] = value;
  endfunction

  function amb_net_bits_t concat(input amb_net_bits_t a, input amb_net_bits_t b);
    amb_net_bits_t both = new[a.size() + b.size()];
    foreach (a[i]) both[i] = a[i];
    foreach (b[i]) both[a.size()+i] = b[i];
    return both;
  endfunction

  // The first n bits of din, or din with n - size random bits after it
  function amb_net_bits_t resize(input amb_net_bits_t din, input int unsigned n);
    amb_net_bits_t out = new[n];
    foreach (out[i]) out[i] = i < din.size() ? din[i] : ($urandom_range(1, 0) != 0);
    return out;
  endfunction
endclass

// RANDOM CONFIGURATIONS
// Random SIB values on the path of every scan, so that bank and collar SIBs are opened and
// closed under open parents and keep their values under closed ones. Results differ per collar
// after a short run, so a wrong order or a wrong collar shows. A parent that reopens over inner
// SIBs that are open must show them as they were left.
class amb_test_net_random_config extends amb_network_test;
  virtual task body();
    amb_net_bits_t dout;
    logic [MAX_GROUPS-1:0] groups;
    logic [1:0] none[int unsigned];
    int unsigned scans_to_do;
    int unsigned bank_reopen = 0;
    int unsigned root_reopen = 0;
    int unsigned banks = net_banks(int'(cfg.num_collars));
    bit bank_seen[];
    bit root_seen;

    bind_model();
    case (build)
      0: begin
        groups = 8'h88;  // collars 6, 7 in bank 0 and 14, 15 in bank 1
        stuck_cell(7);
        stuck_cell(14);
        scans_to_do = 70;
      end
      4: begin
        groups = 8'h80;  // collars 7, 15, ... 63, one per bank
        stuck_cell(23);
        stuck_cell(47);
        scans_to_do = 24;
      end
      default: begin
        groups = 8'h01;
        stuck_cell(0);
        scans_to_do = 40;
      end
    endcase
    run_groups(groups, MODE_REPAIRED, none, "results");
    check_collar_status("after the run");
    wait_clk(50);

    // First scan after power-up: every SIB closed
    net_scan(net.current(), '0, "first scan", dout, 2);

    bank_seen = new[banks];
    foreach (bank_seen[b]) bank_seen[b] = 1'b0;
    root_seen = 1'b0;
    for (int unsigned k = 0; k < scans_to_do; k++) begin
      amb_net_cfg_t next;
      string what = $sformatf("random scan %0d", k);
      if ($urandom_range(3, 0) == 0) begin
        // A random whole target, reached over up to three scans
        next = '0;
        for (int unsigned s = 0; s < NET_SIBS; s++)
          if (net.sib_exists(s)) next[s] = $urandom_range(99, 0) < 55;
        next[NET_SIB_STATUS] = $urandom_range(3, 0) == 0;
        next[NET_SIB_ACCESS] = $urandom_range(3, 0) == 0;
        next = net.step_toward(next);
      end else begin
        next = net.current();
        for (int unsigned s = 0; s < NET_SIBS; s++)
          if (net.sib_exists(s) && $urandom_range(2, 0) == 0) next[s] = ~next[s];
      end
      expect_access_idle();
      net_scan(next, idle_payload(), what, dout, $urandom_range(2, 0));

      // Segments that came back with inner SIBs open
      if (net.sib[NET_SIB_COLLAR] === 1'b1 && !root_seen) begin
        for (int unsigned b = 0; b < banks; b++)
          if (net.sib[net.bank_sib(b)] === 1'b1) begin
            root_reopen++;
            break;
          end
      end
      for (int unsigned b = 0; b < banks; b++) begin
        bit now_on = net.sib[NET_SIB_COLLAR] === 1'b1 && net.sib[net.bank_sib(b)] === 1'b1;
        if (now_on && !bank_seen[b])
          for (int unsigned c = b * NET_BANK_SIZE; c < cfg.num_collars && c < (b + 1) * NET_BANK_SIZE; c++)
            if (net.sib[net.collar_sib(c)] === 1'b1) begin
              bank_reopen++;
              break;
            end
        bank_seen[b] = now_on;
      end
      root_seen = net.sib[NET_SIB_COLLAR] === 1'b1;
    end

    // Every result in one scan, then everything closed from the top: the inner configuration
    // must come back when the collar SIB reopens
    begin
      amb_net_cfg_t inner;
      read_all_results("all results", dout);
      inner = net.current();
      net_scan(net.with_roots(1'b0, 1'b0, 1'b0), idle_payload(), "close from the top", dout, 1);
      net_scan(net.current(), '0, "closed", dout, 3);
      check(dout.size() == 6 && net.length() == 3, "closed network is not 3 bits");
      net_scan(net.with_roots(1'b1, 1'b0, 1'b0), '0, "reopen the collar SIB", dout);
      net_scan(net.current(), '0, "inner configuration back", dout, 1);
      check(net.current() >> NET_ROOT_SIBS == inner >> NET_ROOT_SIBS,
            "model lost the inner configuration");
      root_reopen++;
    end

    info($sformatf("%0d scans, %0d collar SIB and %0d bank SIB reopenings over open inner SIBs",
                   net_scans, root_reopen, bank_reopen));
    check(root_reopen >= 2, $sformatf("collar SIB reopened over open banks only %0d times",
                                      root_reopen));
    if (cfg.num_collars > 1)
      check(bank_reopen >= 2, $sformatf("bank SIBs reopened over open collars only %0d times",
                                        bank_reopen));
    check_collar_status("at the end");
  endtask
endclass

// COLLAR RESULTS AFTER A KEY-ON TEST AND RUNS
// Faults in several collars across the banks, a key-on test, then a raw run of a few groups
// whose faults need a spare, leave none usable, or leave the collar clean. After each, every
// collar result is read in one scan and compared with the model and COLLAR_STATUS. The repair
// bits of the raw run are the model's allocation over the fault map of its run.
class amb_test_net_results extends amb_network_test;
  virtual task body();
    amb_net_bits_t dout;
    int unsigned keyon_faults[$];
    logic [MAX_GROUPS-1:0] raw_groups;
    logic [1:0] planned[int unsigned];
    bit fail[];
    bit pass;

    bind_model();
    case (build)
      0: keyon_faults = '{3, 5, 8, 9};
      4: keyon_faults = '{3, 12, 22, 30, 46, 63};
      default: begin
        error($sformatf("net_results has no fault plan for build %0d", build));
        return;
      end
    endcase

    // KEY-ON TEST
    foreach (keyon_faults[k]) stuck_cell(keyon_faults[k]);
    fail = new[int'(cfg.num_collars)];
    for (int unsigned c = 0; c < cfg.num_collars; c++) fail[c] = predict_fail(c, MODE_REPAIRED);
    foreach (keyon_faults[k])
      check(fail[keyon_faults[k]], $sformatf(
            "model predicts no fail for the stuck cell of collar %0d", keyon_faults[k]));
    read_all_results("before the key-on test", dout);
    command(CMD_KEYON);
    check(!last_err, "KEYON rejected");
    wait_done(4000000, pass);
    check(!pass, "key-on test passed with faults injected");
    for (int unsigned c = 0; c < cfg.num_collars; c++) set_result(c, {2'b00, fail[c], 1'b1});
    wait_clk(50);
    net_scan(net.current(), idle_payload(), "every result after the key-on test", dout);
    check_collar_status("after the key-on test");

    // RAW RUN
    // Faults chosen to need a spare (01), to leave none usable (10) or none at all (00). The
    // expected bits are the model's allocation, and the plan is checked against it.
    case (build)
      0: begin
        raw_groups = 8'hE0;  // collars 10 to 15
        bad_io(10, 3);  // two spare IOs, no spare row: one column entry
        planned[10] = 2'b01;
        // 9 words, 8 CAM entries
        for (int unsigned w = 0; w < 9; w++) stuck_cell(13, w * 11, 1'b0);
        planned[13] = 2'b10;
        stuck_cell(15, 17, 1'b0);
        planned[15] = 2'b01;
        planned[11] = 2'b00;
        planned[12] = 2'b00;
        planned[14] = 2'b00;
      end
      default: begin
        raw_groups = 8'h20;  // collars 5, 13, ..., 61, each with spares and ESP
        bad_row(5, 9);  // one spare row
        planned[5] = 2'b01;
        bad_io(13, 2);  // one spare IO
        planned[13] = 2'b01;
        bad_io(21, 1);  // one spare IO, no spare row
        bad_io(21, 6);
        planned[21] = 2'b10;
        for (int unsigned c = 29; c < 64; c += 8) planned[c] = 2'b00;
      end
    endcase
    run_groups(raw_groups, MODE_RAW, planned, "raw run");
    wait_clk(50);
    net_scan(net.current(), idle_payload(), "every result after the raw run", dout);
    check_collar_status("after the raw run");

    // A repaired-mode run of one other group leaves the repair bits (not on the 64-collar build,
    // whose scans take most of its run time)
    if (cfg.num_collars <= 16) begin
      logic [1:0] none[int unsigned];
      run_groups(8'h02, MODE_REPAIRED, none, "repaired run of group 1");
      wait_clk(50);
      net_scan(net.current(), idle_payload(), "every result after the repaired run", dout, 2);
      check_collar_status("after the repaired run");
    end
    info($sformatf("collar results read in one scan of %0d bits", net.length()));
  endtask
endclass

// ACCESS SIB CLOSED IN THE SCAN THAT STARTS AN ACCESS
// The start is gated by the on-path flag of that scan, so the access is performed once, its
// result waits while the SIB is closed, and neither the reopening scan nor the capture after it
// starts it again. A scan that opens the access SIB with a start payload behind it starts
// nothing either.
class amb_test_net_close_on_start extends amb_network_test;
  task automatic trial(input bit write, input bit status_open);
    amb_net_bits_t dout;
    amb_net_access_t seen;
    logic [31:0] first = 32'h0000_0A00 + 32'($urandom_range(255, 1));
    logic [31:0] second = first ^ 32'h0000_0055;
    string what = $sformatf("%s closing the access SIB%s", pick(write, "write", "read"),
                            pick(status_open, ", status segment open", ""));
    amb_net_cfg_t closed;

    reg_write_ok(REG_WALK_BASE, write ? second : first);
    set_watch(REG_WALK_BASE, write ? second : first);
    open_to(net.with_roots(net.sib[NET_SIB_COLLAR], status_open, 1'b1), what);

    // Start and close in one scan
    closed = net.with_roots(net.sib[NET_SIB_COLLAR], status_open, 1'b0);
    start_access(write, REG_WALK_BASE, first, {what, ", starting scan"}, closed);
    check(!net.access_on(), "model left the access SIB open");
    wait_clk(ANSWERED);
    if (write) begin
      reg_expect(REG_WALK_BASE, first, '1, VIA_APB, {what, ": the write performed"});
      reg_write_ok(REG_WALK_BASE, second);  // a second performance would write first again
    end else begin
      reg_write_ok(REG_WALK_BASE, second);  // a second read would return second
    end
    set_watch(REG_WALK_BASE, second);

    // Scans with the access SIB closed, then the reopening scan, which starts nothing
    for (int k = 0; k < 3; k++) net_scan(net.current(), '0, {what, ", closed"}, dout, 1);
    net_scan(net.with_roots(net.sib[NET_SIB_COLLAR], status_open, 1'b1), '0,
             {what, ", reopening scan"}, dout);
    wait_clk(ANSWERED);
    watch_expect({what, ", after the reopening scan"});

    // The result, once, with lost 0
    access_expect(1'b1, 1'b0, 1'b0, 1'b0, write ? 32'h0 : first);
    net_scan(net.current(), '0, {what, ", capture after reopening"}, dout);
    seen = seen_access(dout);
    check(seen[NET_OUT_READY] === 1'b1 && seen[NET_OUT_LOST] === 1'b0, $sformatf(
          "%s: capture after reopening 0x%015h, expected ready 1, lost 0", what, seen));
    wait_clk(ANSWERED);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", capture after the result"}, dout, 2);
    watch_expect({what, ", at the end"});
  endtask

  // The access SIB closed, REG_ACCESS holding a start with the key from an earlier scan, and a
  // scan that opens the SIB while shifting a whole start payload as if the segment were open
  task automatic opening_scan_with_payload();
    amb_net_bits_t dout;
    amb_net_bits_t din;
    amb_net_bits_t sibs;
    amb_net_access_t payload;
    logic [31:0] value = 32'h0000_0C3C;
    string what = "opening scan with a start payload";
    logic [31:0] rdata;

    open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
    net_access(1'b1, REG_HAMMER_COUNT, value, rdata, {what, ", setup write"});
    set_watch(REG_HAMMER_COUNT, value);

    // Closed with start 0 in REG_ACCESS
    net_scan(net.with_roots(1'b0, 1'b0, 1'b0), net.payload(1'b0, 1'b1, REG_HAMMER_COUNT, 32'h77),
             {what, ", close"}, dout);
    reg_write_ok(REG_HAMMER_COUNT, 32'h0000_0123);
    set_watch(REG_HAMMER_COUNT, 32'h0000_0123);

    // Path of 3: the first 58 bits carry a start with the key for a write, then the SIB bits
    payload = net.payload(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h0000_0BAD);
    din = new[NET_ACCESS_W];
    foreach (din[i]) din[i] = payload[i];
    sibs = net.scan_bits(net.with_roots(1'b0, 1'b0, 1'b1), '0);
    din = concat(din, sibs);
    free_scan(din, {what, ", opening"}, dout);
    check(net.access_on(), "model did not open the access SIB");
    wait_clk(ANSWERED);
    watch_expect({what, ", after the opening scan"});
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", first capture"}, dout);
    watch_expect({what, ", at the end"});
  endtask

  virtual task body();
    amb_net_bits_t dout;
    bind_model();
    watch_take();
    trial(1'b0, 1'b0);
    trial(1'b1, 1'b0);
    trial(1'b1, 1'b1);
    trial(1'b0, 1'b1);
    opening_scan_with_payload();

    // A start with the key in the scan that closes the SIB while an access is outstanding is
    // rejected once, and the rejection waits for the reopening
    begin
      amb_net_access_t seen;
      int access_first;
      string what = "rejected start closing the SIB";
      open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
      start_access(1'b0, REG_ID, '0, {what, ", first start"}, net.current());
      access_expect(1'b0, 1'b0, 1'b0, 1'b0, '0, 1'b1, 1'b0, 1'b1);  // the result may be held
      // The closing scan's update reaches the model before net_scan returns, so REG_ACCESS is
      // found where it stood at the capture.
      access_first = net.position(NET_ELEM_ACCESS, 0, 0);
      net_scan(net.with_roots(1'b0, 1'b0, 1'b0),
               net.payload(1'b1, 1'b1, REG_WALK_BASE, 32'h0000_0ABC), {what, ", second start"}, dout);
      seen = net.access_at(dout, access_first);
      wait_clk(ANSWERED);
      net_scan(net.with_roots(1'b0, 1'b0, 1'b1), '0, {what, ", reopening"}, dout);
      if (seen[NET_OUT_READY] === 1'b1) begin
        // The second scan's capture took the result, so its start was accepted and performed
        info({what, ": the result was held at the second scan, whose start is then accepted"});
        reg_expect(REG_WALK_BASE, 32'h0000_0ABC, '1, VIA_APB, {what, ", second start performed"});
        set_watch(REG_WALK_BASE, 32'h0000_0ABC);
        access_expect(1'b1, 1'b0, 1'b0, 1'b0, 32'h0);
      end else begin
        watch_expect({what, ", second start not performed"});
        access_expect(1'b1, 1'b1, 1'b1, 1'b0, ID_VALUE);
      end
      net_scan(net.current(), '0, {what, ", capture"}, dout);
      expect_access_idle();
      net_scan(net.current(), '0, {what, ", after"}, dout);
    end
    watch_expect("at the end");
  endtask
endclass

// WRONG-LENGTH SCANS
// One and two bits short and long with the access SIB open and a start with the key, and a
// Test-Logic-Reset through TMS from the middle of Shift-DR. None may start an access. The FIFO
// holds records, so a POP shows, and the APB side is checked after each scan.
class amb_test_net_wrong_length extends amb_network_test;
  // The bits a host meant for a whole scan of the present path
  function amb_net_bits_t intended(input bit write, input logic [15:0] addr,
                                   input logic [31:0] wdata);
    return net.scan_bits(net.current(), net.payload(1'b1, write, addr, wdata));
  endfunction

  // One wrong-length scan; recovery either by scans that the model knows to be right or by a TAP
  // reset, then the capture that reports it
  task automatic trial(input int delta, input bit write, input logic [15:0] addr,
                       input bit by_reset);
    amb_net_bits_t din;
    amb_net_bits_t dout;
    amb_net_access_t seen;
    bit rejected;
    string what = $sformatf("scan %0d bit%s %s, %s of 0x%04h, recovery by %s",
                            delta < 0 ? -delta : delta, pick(delta == 1 || delta == -1, "", "s"),
                            pick(delta < 0, "short", "long"), pick(write, "write", "read"), addr,
                            pick(by_reset, "TAP reset", "scans"));
    open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
    expect_access_idle();
    din = resize(intended(write, addr, 32'h0000_5A5A), net.length() + delta);
    free_scan(din, what, dout);
    check(payload_start_free(), $sformatf(
          "%s: the model says REG_ACCESS holds start 1 with the key (payload 0x%015h)", what,
          net.last_payload));
    rejected = net.key_error(net.last_payload, net.last_payload_known) == NET_YES;
    check(net.key_error(net.last_payload, net.last_payload_known) != NET_UNKNOWN, $sformatf(
          "%s: the model cannot tell whether the start is rejected", what));
    info($sformatf("%s: REG_ACCESS payload 0x%015h, start %b, reported rejected %b, then %s", what,
                   net.last_payload, net.last_payload[NET_IN_START], rejected, net.config_text()));
    wait_clk(ANSWERED);
    watch_expect({what, ", APB side"});
    check_fifo({what, ", FIFO"});

    if (by_reset || !net.known()) begin
      env.tap.tms_reset();
      // A TAP reset clears the rejected flag and its error bit
      rejected = 1'b0;
    end
    access_expect(1'b0, rejected, rejected, 1'b0);
    capture_access({what, ", capture after recovery"}, seen);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
  endtask

  // Test-Logic-Reset through TMS from Shift-DR, cut bits short of the path, the access SIB open
  task automatic tlr_trial(input int unsigned cut, input bit collar_open);
    amb_net_bits_t din;
    amb_net_bits_t dout;
    amb_net_access_t seen;
    string what = $sformatf("Test-Logic-Reset from Shift-DR %0d bits short", cut);
    open_to(net.with_roots(collar_open, 1'b0, 1'b1), what);
    expect_access_idle();
    din = resize(intended(1'b1, REG_WALK_BASE, 32'h0000_5A5A), net.length() - cut);
    free_scan(din, what, dout, EXIT_TLR);
    check(payload_start_free(), $sformatf(
          "%s: the update it passes holds start 1 with the key (payload 0x%015h), trial not as planned",
          what, net.last_payload));
    check(net.length() == 3, {what, ": model not reset"});
    wait_clk(ANSWERED);
    watch_expect({what, ", APB side"});
    check_fifo({what, ", FIFO"});
    access_expect(1'b0, 1'b0, 1'b0, 1'b0);
    net_scan(net.current(), '0, {what, ", first scan after it"}, dout, 2);
    capture_access({what, ", capture after it"}, seen);
  endtask

  // A scan with no shift after a capture with ready 1: REG_ACCESS keeps the captured word, whose
  // ready bit is a start and whose bits 8:1 are never the key
  task automatic no_shift_trial();
    amb_net_bits_t din;
    amb_net_bits_t dout;
    amb_net_access_t seen;
    string what = "scan with no shift after a result";
    open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
    start_access(1'b0, REG_ID, '0, {what, ", start"}, net.current());
    wait_clk(ANSWERED);
    access_expect(1'b1, 1'b0, 1'b0, 1'b0, ID_VALUE);
    din = new[0];
    free_scan(din, what, dout);
    check(net.key_error(net.last_payload, net.last_payload_known) == NET_YES, $sformatf(
          "%s: the model does not see a rejected start (payload 0x%015h)", what, net.last_payload));
    wait_clk(ANSWERED);
    watch_expect({what, ", APB side"});
    check_fifo({what, ", FIFO"});
    access_expect(1'b0, 1'b1, 1'b1, 1'b0);
    net_scan(net.current(), '0, {what, ", next capture"}, dout);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
  endtask

  virtual task body();
    bind_model();
    load_fifo();
    wait_clk(200);
    watch_take();
    reg_write_ok(REG_WALK_BASE, 32'h0000_0013);
    set_watch(REG_WALK_BASE, 32'h0000_0013);

    // Write of WALK_BASE: a performed access would change it; read of SHAPE0 of collar 3, which
    // one bit short becomes a FIFO_POP address
    trial(-1, 1'b1, REG_WALK_BASE, 1'b0);
    trial(-2, 1'b1, REG_WALK_BASE, 1'b0);
    trial(1, 1'b1, REG_WALK_BASE, 1'b0);
    trial(2, 1'b1, REG_WALK_BASE, 1'b0);
    trial(-1, 1'b0, REG_SHAPE0 + 16'h18, 1'b0);
    trial(1, 1'b0, REG_SHAPE0 + 16'h18, 1'b0);
    trial(-1, 1'b1, REG_WALK_BASE, 1'b1);
    trial(2, 1'b1, REG_WALK_BASE, 1'b1);
    tlr_trial(1, 1'b0);
    tlr_trial(2, 1'b0);
    tlr_trial(3, 1'b1);
    tlr_trial(7, 1'b1);
    no_shift_trial();

    // A whole access still works, and the FIFO is as loaded
    begin
      logic [31:0] rdata;
      net_access(1'b1, REG_WALK_BASE, 32'h0000_0021, rdata, "write after the wrong scans");
      set_watch(REG_WALK_BASE, 32'h0000_0021);
      net_access(1'b0, REG_WALK_BASE, '0, rdata, "read after the wrong scans");
      check(rdata == 32'h21, $sformatf("read of WALK_BASE after the wrong scans returned 0x%08h",
                                       rdata));
    end
    watch_expect("at the end");
    check_fifo("at the end");
  endtask
endclass

// TAP RESETS IN SHIFT-DR WITH SEGMENTS OPEN
// Each kind of TAP reset in the middle of a long scan, with a result held and REG_ACCESS on or
// off the path of that scan. The first scan after it is 3 bits with every SIB closed, and the
// capture of REG_ACCESS then follows the register access protocol.
class amb_test_net_tap_reset extends amb_network_test;
  task automatic trial(input bit by_trst, input bit access_on_path, input bit write);
    amb_net_bits_t din;
    amb_net_bits_t dout;
    amb_net_access_t seen;
    amb_net_cfg_t target;
    logic [31:0] value = 32'h0000_0600 + 32'($urandom_range(255));
    logic [31:0] rdata;
    string what = $sformatf("%s in Shift-DR, result held, REG_ACCESS %s the path, %s",
                            pick(by_trst, "trst_n", "Test-Logic-Reset"), pick(access_on_path, "on", "off"),
                            pick(write, "write", "read"));

    // Segments open, then an access whose result is held at the TAP
    target = net.all_results(1'b1, 1'b1);
    for (int unsigned c = 0; c < cfg.num_collars; c++)
      if ($urandom_range(2, 0) == 0) target[net.collar_sib(c)] = 1'b0;
    open_to(target, what);
    reg_write_ok(REG_WALK_BASE, value ^ 32'h1);
    start_access(write, REG_WALK_BASE, value, {what, ", start"}, access_on_path ?
                 net.current() : net.with_roots(1'b1, 1'b1, 1'b0));
    wait_clk(ANSWERED);
    reg_expect(REG_WALK_BASE, write ? value : value ^ 32'h1, '1, VIA_APB, {what, ", performed"});

    // The long scan, reset after about half of it
    access_expect(1'b1, 1'b0, 1'b0, 1'b0, write ? 32'h0 : value ^ 32'h1);
    din = net.scan_bits(net.all_results(1'b1, 1'b1), net.payload(1'b1, 1'b1, REG_WALK_BASE, 32'h0));
    // trst_n halfway; Test-Logic-Reset 3 bits short, which its Update-DR keeps from a start
    din = resize(din, by_trst ? din.size() / 2 : din.size() - 3);
    free_scan(din, what, dout, by_trst ? EXIT_TRST : EXIT_TLR);
    check(by_trst || !access_on_path || payload_start_free(), $sformatf(
          "%s: the update it passes holds start 1 with the key, trial not as planned", what));
    check(net.length() == 3, "model not reset");

    // First scan after it: every SIB closed, 3 bits
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", first scan after the reset"}, dout, 3);

    // Captured in the reset scan: lost without a report; otherwise dropped and reported lost
    if (access_on_path) access_expect(1'b0, 1'b0, 1'b0, 1'b0);
    else access_expect(1'b0, 1'b0, 1'b0, 1'b1);
    capture_access({what, ", first capture of REG_ACCESS"}, seen);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
    reg_expect(REG_WALK_BASE, write ? value : value ^ 32'h1, '1, VIA_APB, {what, ", once"});

    // A fresh access works
    net_access(1'b0, REG_WALK_BASE, '0, rdata, {what, ", fresh read"});
    check(rdata == (write ? value : value ^ 32'h1), $sformatf(
          "%s: fresh read returned 0x%08h", what, rdata));
  endtask

  // An access outstanding at the core when the reset comes, REG_ACCESS off the reset scan's path:
  // the protocol gives performed once or never, and the next capture shows lost 1
  task automatic outstanding_trial(input bit by_trst);
    amb_net_bits_t din;
    amb_net_bits_t dout;
    amb_net_access_t seen;
    logic [31:0] now;
    string what = $sformatf("%s in Shift-DR of the scan after a start", pick(by_trst, "trst_n", "Test-Logic-Reset"));
    open_to(net.with_roots(1'b1, 1'b0, 1'b1), what);
    reg_write_ok(REG_WALK_BASE, 32'h0000_0011);
    start_access(1'b1, REG_WALK_BASE, 32'h0000_0022, {what, ", start"}, net.with_roots(1'b1, 1'b0,
                                                                                       1'b0));
    din = net.scan_bits(net.current(), '0);
    din = resize(din, 2);
    free_scan(din, what, dout, by_trst ? EXIT_TRST : EXIT_TLR);
    wait_clk(ANSWERED);
    // The reset comes more than two clk cycles after the second rising edge after the start
    reg_read(REG_WALK_BASE, now);
    check(now == 32'h22, $sformatf("%s: WALK_BASE 0x%08h, the write not performed", what, now));
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", first scan after the reset"}, dout, 1);
    access_expect(1'b0, 1'b0, 1'b0, 1'b1);
    capture_access({what, ", first capture"}, seen);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
    reg_expect(REG_WALK_BASE, now, '1, VIA_APB, {what, ", no second performance"});
  endtask

  virtual task body();
    bind_model();
    trial(1'b1, 1'b1, 1'b0);
    trial(1'b0, 1'b0, 1'b0);

    // The 64-collar build takes the two long trials above only, to keep its run short
    if (cfg.num_collars > 16) return;
    trial(1'b0, 1'b1, 1'b1);
    trial(1'b1, 1'b0, 1'b1);
    outstanding_trial(1'b0);
    outstanding_trial(1'b1);
  endtask
endclass

// CORE RESET WITH THE COLLAR SEGMENT OPEN
// Results nonzero from a run, then rst_n falls a few TCK edges before a capture: inside the window
// each collar shows its old value or 0, from the fifth rising edge on 0. The network keeps its
// configuration, STATUS bit 31 shows the reset, and a start in the first scan that reaches
// REG_ACCESS after the reset is performed.
class amb_test_net_core_reset extends amb_network_test;
  task automatic trial(input int unsigned edges, input logic [MAX_GROUPS-1:0] groups,
                       input int unsigned fault_collar);
    amb_net_bits_t dout;
    amb_net_access_t seen;
    logic [1:0] none[int unsigned];
    logic [NET_STATUS_W-1:0] status;
    logic [31:0] rdata;
    amb_net_cfg_t open_all;
    string what = $sformatf("rst_n %0d rising TCK edges before the capture", edges);

    stuck_cell(fault_collar);
    run_groups(groups, MODE_REPAIRED, none, what);
    array_of(fault_collar).clear_faults();
    wait_clk(50);
    open_all = net.all_results(1'b1, 1'b1);
    open_to(open_all, what);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", before the reset"}, dout);
    check(net.result_seen(dout, fault_collar) == result_now[fault_collar] &&
          result_now[fault_collar] != 0, $sformatf("%s: collar %0d result 0x%0h before the reset",
                                                   what, fault_collar, result_now[fault_collar]));

    // The capture edge is the edges-th rising edge after rst_n falls
    if (edges < 5) net.results_reset_window();
    else net.results_zero();
    net.status_unknown();
    rst_fall_at = edges;
    net_scan(net.current(), '0, {what, ", capture"}, dout);
    begin
      string shown = "";
      for (int unsigned c = 0; c < cfg.num_collars; c++)
        shown = {shown, $sformatf(" %0h", net.result_seen(dout, c))};
      info($sformatf("%s: captured results%s", what, shown));
    end
    status = net.status_seen(dout);
    if (edges >= 5)
      check(status[31] === 1'b0, $sformatf("%s: STATUS bit 31 is %b, core in reset", what,
                                           status[31]));
    for (int unsigned c = 0; c < cfg.num_collars; c++) result_now[c] = '0;

    // Still in reset: every result 0, STATUS bit 31 low
    net.results_zero();
    net_scan(net.current(), '0, {what, ", in reset"}, dout, 1);
    status = net.status_seen(dout);
    check(status[31] === 1'b0, $sformatf("%s: STATUS bit 31 is %b in reset", what, status[31]));
    env.release_core();
    wait_clk(40);

    // The first scan reaching REG_ACCESS after the reset starts a read
    net.status_unknown();
    start_access(1'b0, REG_ID, '0, {what, ", start after the reset"}, net.current());
    poll_result({what, ", result after the reset"}, seen);
    check(seen[NET_OUT_ERROR] === 1'b0 && seen[NET_OUT_LOST] === 1'b0 &&
          seen[NET_OUT_RDATA_LSB+:32] === ID_VALUE, $sformatf(
          "%s: read of ID after the reset captured 0x%015h", what, seen));
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", after the read"}, dout);
    status = net.status_seen(dout);
    check(status[31] === 1'b1, $sformatf("%s: STATUS bit 31 is %b after the reset", what,
                                         status[31]));
    check_collar_status({what, ", APB after the reset"});
    net_access(1'b1, REG_WALK_BASE, 32'h0000_0042, rdata, {what, ", write"});
    reg_expect(REG_WALK_BASE, 32'h42, '1, VIA_APB, {what, ", write performed"});
  endtask

  virtual task body();
    bind_model();
    measure_clk();
    trial(1, 8'h80, 14);
    trial(2, 8'hC0, 13);
    trial(4, 8'h80, 15);
    trial(5, 8'h80, 14);
    trial(7, 8'h40, 12);
  endtask
endclass

// INSTRUCTION CHANGES WITH SEGMENTS OPEN
// IDCODE, BYPASS and the freed codes 1000 and 1001, which act as BYPASS, each with DR scans while
// the network is open. The network keeps its configuration, its REG_ACCESS bits start nothing
// under another instruction, and a result waits across the changes.
class amb_test_net_ir_change extends amb_network_test;
  task automatic bypass_scan(input logic [IR_W-1:0] code, input string what);
    logic [63:0] din;
    logic [63:0] dout;
    amb_net_bits_t bits;
    env.tap.select_ir(code);
    din = {$urandom, $urandom};
    env.tap.dr_scan(40, env.tap.bits_of(din, 40), bits);
    dout = env.tap.word_of(bits);
    check(dout[0] == 1'b0 && dout[39:1] == din[38:0], $sformatf(
          "%s: IR %b DR scan shows 0x%010h for 0x%010h in, expected BYPASS", what, code,
          dout[39:0], din[39:0]));
  endtask

  virtual task body();
    amb_net_bits_t dout;
    amb_net_cfg_t target;
    logic [63:0] idcode;
    logic [31:0] rdata;
    string what;
    logic [IR_W-1:0] codes[5] = '{IR_IDCODE, IR_BYPASS, 4'b1000, 4'b1001, 4'b0000};

    bind_model();
    watch_take();
    target = net.all_results(1'b1, 1'b1);
    target[net.bank_sib(0)] = 1'b0;
    target[net.collar_sib(3)] = 1'b0;
    target[net.collar_sib(9)] = 1'b0;
    open_to(target, "open");
    net_scan(net.with_roots(1'b1, 1'b1, 1'b1), '0, "open, check", dout, 1);

    foreach (codes[k]) begin
      what = $sformatf("IR %b", codes[k]);

      // A write, then a read whose start stays in REG_ACCESS across the change
      net_access(1'b1, REG_WALK_BASE, 32'h0000_0100 + 32'(k), rdata, {what, ", write"});
      reg_write_ok(REG_WALK_BASE, 32'h0000_0200 + 32'(k));
      set_watch(REG_WALK_BASE, 32'h0000_0200 + 32'(k));

      start_access(1'b0, REG_WALK_BASE, '0, {what, ", read"}, net.current());
      if (codes[k] == IR_IDCODE) begin
        env.tap.read_idcode(idcode[31:0]);
        check(idcode[31:0] == cfg.idcode, $sformatf("IDCODE 0x%08h", idcode[31:0]));
        bypass_scan(IR_BYPASS, what);
        env.tap.read_idcode(idcode[31:0]);
        check(idcode[31:0] == cfg.idcode, $sformatf("IDCODE 0x%08h", idcode[31:0]));
      end else begin
        bypass_scan(codes[k], what);
        bypass_scan(codes[k], what);
        env.tap.ir_scan(codes[k]);  // Update-IR again with the same code
        bypass_scan(codes[k], what);
      end
      wait_clk(ANSWERED);
      watch_expect({what, ", nothing started"});

      // Back under NETWORK: the configuration as left and the read's result
      access_expect(1'b1, 1'b0, 1'b0, 1'b0, 32'h0000_0200 + 32'(k));
      net_scan(net.current(), '0, {what, ", back to NETWORK"}, dout, 2);
      expect_access_idle();
      net_scan(net.current(), '0, {what, ", second capture"}, dout);

      // Change a SIB inside the collar segment before the next instruction
      target = net.current();
      target[net.collar_sib(k)] = ~target[net.collar_sib(k)];
      open_to(target, {what, ", inner SIB changed"});
    end
    watch_expect("at the end");
  endtask
endclass

// SCAN TIME
// TCK cycles to read every collar's result by network scans against one REG_ACCESS read of
// COLLAR_STATUS per collar, both from Run-Test/Idle with NETWORK loaded and every SIB closed, in
// the sequences that the specification counts. Each result is checked on the way.
class amb_test_net_scan_time extends amb_network_test;
  localparam int unsigned POLL_IDLE = 3;  // Run-Test/Idle cycles ahead of each polling scan

  virtual task body();
    amb_net_bits_t dout;
    longint unsigned start;
    longint unsigned open_cycles;
    longint unsigned read_cycles;
    longint unsigned access_open_cycles;
    longint unsigned access_cycles;
    longint unsigned stated[4];
    int unsigned open_scans;
    int unsigned repeats = 0;
    int unsigned read_len;
    int unsigned n = int'(cfg.num_collars);
    int unsigned banks = net_banks(n);
    logic [1:0] none[int unsigned];

    bind_model();
    stuck_cell(n - 1);
    run_groups(8'h80, MODE_REPAIRED, none, "results");
    wait_clk(50);
    env.tap.select_ir(IR_NETWORK);
    env.tap.idle_edges(1);

    // Network: three opening scans, then the reading scan
    start = tck_cycles;
    open_scans = net_scans;
    open_to(net.all_results(1'b0, 1'b0), "opening scans");
    open_cycles = tck_cycles - start;
    open_scans = net_scans - open_scans;
    start = tck_cycles;
    read_len = net.length();
    net_scan(net.current(), '0, "reading scan", dout);
    read_cycles = tck_cycles - start;
    for (int unsigned c = 0; c < n; c++)
      check(net.result_seen(dout, c) == result_now[c], $sformatf(
            "collar %0d result 0x%0h in the reading scan, expected 0x%0h", c,
            net.result_seen(dout, c), result_now[c]));

    // REG_ACCESS: the access SIB opened, a start scan, then one polling scan per collar that
    // returns its COLLAR_STATUS and starts the read of the next collar
    env.tap.tms_reset();
    env.tap.select_ir(IR_NETWORK);
    env.tap.idle_edges(1);
    start = tck_cycles;
    open_to(net.with_roots(1'b0, 1'b0, 1'b1), "open the access SIB");
    access_open_cycles = tck_cycles - start;
    start = tck_cycles;
    expect_access_idle();
    net_scan(net.current(), net.payload(1'b1, 1'b0, REG_COLLAR_STATUS, '0), "start scan", dout);
    for (int unsigned c = 0; c < n; c++) begin
      amb_net_access_t payload = '0;
      amb_net_access_t seen;
      if (c + 1 < n) payload = net.payload(1'b1, 1'b0, REG_COLLAR_STATUS + 16'(4 * (c + 1)), '0);
      repeat (POLL_IDLE) step(1'b0);
      access_expect(1'b1, 1'b0, 1'b0, 1'b0, 32'(result_now[c]), 1'b1);
      net_scan(net.current(), payload, $sformatf("polling scan of collar %0d", c), dout);
      seen = net.access_seen(dout);
      if (seen[NET_OUT_READY] !== 1'b1) begin
        // Not held yet: the start in this scan was rejected; poll again without a start
        repeats++;
        wait_clk(ANSWERED);
        access_expect(1'b1, 1'b1, 1'b1, 1'b0, 32'(result_now[c]));
        net_scan(net.current(), '0, $sformatf("repeated polling scan of collar %0d", c), dout);
        if (c + 1 < n) begin
          expect_access_idle();
          net_scan(net.current(), payload, $sformatf("start of collar %0d again", c + 1), dout);
        end
      end
    end
    access_cycles = tck_cycles - start;

    $display("SCAN TIME build %0d, %0d collars, TCK cycles: network opening scans %0d (%0d scans), network reading scan %0d (%0d bits), REG_ACCESS opening scan %0d, REG_ACCESS start and polling scans %0d (%0d polls repeated)",
             build, n, open_cycles, open_scans, read_cycles, read_len, access_open_cycles,
             access_cycles, repeats);

    // The figures of the specification's scan-time table, from its rules
    stated[0] = 3 + 5 + (3 + banks + 5) + (3 + banks + n + 5);
    stated[1] = 3 + banks + 5 * n + 5;
    stated[2] = 3 + 5;
    stated[3] = (61 + 5) + n * (61 + 5 + POLL_IDLE);
    if (build == 0)
      check(stated[0] == 44 && stated[1] == 90 && stated[2] == 8 && stated[3] == 1170,
            "build 0 figures differ from the scan-time table");
    if (build == 4)
      check(stated[0] == 104 && stated[1] == 336 && stated[2] == 8 && stated[3] == 4482,
            "build 4 figures differ from the scan-time table");
    check(open_cycles == stated[0] && open_scans == 3, $sformatf(
          "network opening scans took %0d TCK cycles in %0d scans, stated %0d in 3", open_cycles,
          open_scans, stated[0]));
    check(read_cycles == stated[1], $sformatf("network reading scan took %0d TCK cycles, stated %0d",
                                              read_cycles, stated[1]));
    check(access_open_cycles == stated[2], $sformatf(
          "REG_ACCESS opening scan took %0d TCK cycles, stated %0d", access_open_cycles, stated[2]));
    check(access_cycles == stated[3] && repeats == 0, $sformatf(
          "REG_ACCESS start and polling scans took %0d TCK cycles with %0d polls repeated, stated %0d",
          access_cycles, repeats, stated[3]));
  endtask
endclass

// WRONG KEYS ON WHOLE SCANS
// A start with any value but the key in bits 8:1, on a scan of the path's own length, performs
// nothing and is a rejected start. The next capture shows rejected and error, an outstanding
// access goes on, the report waits across scans without REG_ACCESS and across other
// instructions, a TAP reset of either kind clears it and a core reset alone keeps it.
class amb_test_net_wrong_key extends amb_network_test;
  function amb_net_cfg_t access_open();
    return net.with_roots(net.sib[NET_SIB_COLLAR], net.sib[NET_SIB_STATUS], 1'b1);
  endfunction

  // One start with a wrong key; the scan loads next, which may close the access SIB
  task automatic wrong_start(input logic [NET_KEY_W-1:0] key, input bit write,
                             input amb_net_cfg_t next, input string what);
    amb_net_bits_t dout;
    logic [15:0] addr = write ? REG_WALK_BASE : REG_ID;
    check(key != NET_ACCESS_KEY, {what, ": trial not as planned, the key is right"});
    net_scan(next, net.payload(1'b1, write, addr, 32'h0000_0BAD, key), what, dout);
    check(net.key_error(net.last_payload, net.last_payload_known) == NET_YES, $sformatf(
          "%s: the model does not see a rejected start (payload 0x%015h)", what,
          net.last_payload));
    wait_clk(ANSWERED);
    watch_expect({what, ", APB side"});
  endtask

  // Rejected start, then the capture that reports it and one that shows it cleared
  task automatic trial(input logic [NET_KEY_W-1:0] key, input bit write);
    amb_net_bits_t dout;
    string what = $sformatf("%s start with key 0x%02h", pick(write, "write", "read"), key);
    open_to(access_open(), what);
    expect_access_idle();
    wrong_start(key, write, net.current(), what);
    access_expect(1'b0, 1'b1, 1'b1, 1'b0);
    net_scan(net.current(), '0, {what, ", capture"}, dout);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout, 1);
  endtask

  // A wrong key in the scan right after a start: the first access is performed once, the second
  // never, and the capture that follows holds the rejection (with the result if it was not held
  // at the second scan's capture)
  task automatic outstanding_trial();
    amb_net_bits_t dout;
    amb_net_access_t seen;
    string what = "wrong key while a write is outstanding";
    open_to(access_open(), what);
    reg_write_ok(REG_WALK_BASE, 32'h0000_0031);
    start_access(1'b1, REG_WALK_BASE, 32'h0000_0032, {what, ", start"}, net.current());
    access_expect(1'b0, 1'b0, 1'b0, 1'b0, '0, 1'b1);  // the result may be held already
    net_scan(net.current(), net.payload(1'b1, 1'b1, REG_WALK_BASE, 32'h0000_0033,
                                        NET_ACCESS_KEY ^ 8'h10), {what, ", wrong key"}, dout);
    seen = seen_access(dout);
    wait_clk(ANSWERED);
    reg_expect(REG_WALK_BASE, 32'h0000_0032, '1, VIA_APB, {what, ", first write only"});
    set_watch(REG_WALK_BASE, 32'h0000_0032);
    info($sformatf("%s: the result %s held at the wrong key's capture", what,
                   pick(seen[NET_OUT_READY] === 1'b1, "was", "was not")));
    if (seen[NET_OUT_READY] === 1'b1) access_expect(1'b0, 1'b1, 1'b1, 1'b0);
    else access_expect(1'b1, 1'b1, 1'b1, 1'b0, 32'h0);
    net_scan(net.current(), '0, {what, ", capture"}, dout);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
    watch_expect({what, ", at the end"});
  endtask

  // The rejection made in a scan that closes the access SIB waits across status scans, IDCODE
  // and BYPASS until REG_ACCESS is captured again
  task automatic waits_trial();
    amb_net_bits_t dout;
    amb_net_bits_t bits;
    amb_net_access_t seen;
    logic [31:0] idcode;
    string what = "rejection across other scans and instructions";
    open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
    expect_access_idle();
    wrong_start(8'h00, 1'b1, net.with_roots(1'b0, 1'b1, 1'b0), {what, ", closing scan"});
    check(!net.access_on() && net.status_on(), {what, ": model did not close the access SIB"});
    for (int k = 0; k < 2; k++) net_scan(net.current(), '0, {what, ", status scan"}, dout, 1);
    env.tap.read_idcode(idcode);
    check(idcode == cfg.idcode, $sformatf("%s: IDCODE 0x%08h", what, idcode));
    env.tap.select_ir(IR_BYPASS);
    env.tap.dr_scan(8, env.tap.bits_of(64'h5A, 8), bits);
    check(env.tap.word_of(bits) == 64'hB4, $sformatf("%s: BYPASS shifted out 0x%02h", what,
                                                      env.tap.word_of(bits)));
    access_expect(1'b0, 1'b1, 1'b1, 1'b0);
    capture_access({what, ", first capture"}, seen);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
  endtask

  // A TAP reset of either kind after the rejection clears the flag and its error bit
  task automatic tap_reset_trial(input bit by_trst);
    amb_net_access_t seen;
    string what = $sformatf("rejection, then %s", pick(by_trst, "trst_n", "Test-Logic-Reset"));
    open_to(access_open(), what);
    expect_access_idle();
    wrong_start(NET_ACCESS_KEY ^ 8'h80, 1'b0, net.current(), what);
    if (by_trst) env.tap.trst_pulse();
    else env.tap.tms_reset();
    check(net.length() == 3, {what, ": model not reset"});
    expect_access_idle();
    capture_access({what, ", capture after the reset"}, seen);
  endtask

  // A core reset alone after the rejection keeps the flag and its error bit
  task automatic core_reset_trial();
    amb_net_bits_t dout;
    string what = "rejection, then a core reset";
    open_to(access_open(), what);
    expect_access_idle();
    wrong_start(NET_ACCESS_KEY ^ 8'h01, 1'b1, net.current(), what);
    env.core_reset(20);
    wait_clk(40);
    access_expect(1'b0, 1'b1, 1'b1, 1'b0);
    net_scan(net.current(), '0, {what, ", capture after the reset"}, dout);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
  endtask

  virtual task body();
    logic [NET_KEY_W-1:0] keys[$];
    logic [NET_KEY_W-1:0] reversed;
    logic [31:0] rdata;
    bind_model();
    watch_take();
    for (int unsigned i = 0; i < NET_KEY_W; i++) reversed[i] = NET_ACCESS_KEY[NET_KEY_W-1-i];
    reg_write_ok(REG_WALK_BASE, 32'h0000_0013);
    set_watch(REG_WALK_BASE, 32'h0000_0013);

    // Every one-bit error, all zeros, all ones, the complement, the bit-reversed key and both
    // one-place rotations
    for (int unsigned k = 0; k < NET_KEY_W; k++) keys.push_back(NET_ACCESS_KEY ^ (8'h01 << k));
    keys.push_back(8'h00);
    keys.push_back(8'hFF);
    keys.push_back(~NET_ACCESS_KEY);
    keys.push_back(reversed);
    keys.push_back({NET_ACCESS_KEY[6:0], NET_ACCESS_KEY[7]});
    keys.push_back({NET_ACCESS_KEY[0], NET_ACCESS_KEY[7:1]});
    foreach (keys[k]) trial(keys[k], k % 2 == 0);

    outstanding_trial();
    waits_trial();
    tap_reset_trial(1'b1);
    tap_reset_trial(1'b0);

    // The key still opens an access
    net_access(1'b1, REG_WALK_BASE, 32'h0000_0021, rdata, "write with the key");
    set_watch(REG_WALK_BASE, 32'h0000_0021);
    watch_expect("at the end");
    core_reset_trial();
  endtask
endclass

// SIB RULES AWAY FROM THE ACCESS SEGMENT
// A TAP reset away from Shift-DR closes SIBs that sit under closed parents, a scan that closes a
// parent still updates the SIBs that were on its path, the scan that opens the collar SIB leaves
// the bank SIBs as they were, a lost report waits across other scans and instructions, and a core
// reset in the middle of Shift-DR leaves the scan and the configuration alone.
class amb_test_net_sib_rules extends amb_network_test;
  int unsigned banks;

  function int unsigned bank_end(input int unsigned b);
    return (b + 1) * NET_BANK_SIZE < cfg.num_collars ? (b + 1) * NET_BANK_SIZE : cfg.num_collars;
  endfunction

  // Inner SIBs open under a closed bank SIB and under the closed collar SIB, then a TAP reset in
  // Run-Test/Idle; reopening the parents shows every inner SIB closed
  task automatic reset_off_path(input bit by_trst);
    amb_net_bits_t dout;
    amb_net_cfg_t target;
    string what = $sformatf("%s with inner SIBs open under closed parents", pick(
                            by_trst, "trst_n", "Test-Logic-Reset"));
    open_to(net.all_results(1'b1, 1'b0), what);
    target = net.current();
    target[net.bank_sib(0)] = 1'b0;
    net_scan(target, '0, {what, ", close bank 0"}, dout);
    net_scan(net.with_roots(1'b0, 1'b1, 1'b0), '0, {what, ", close the collar SIB"}, dout, 1);
    check(net.sib[net.collar_sib(0)] && !net.sib[net.bank_sib(0)] && !net.sib[NET_SIB_COLLAR] &&
          (banks < 2 || net.sib[net.bank_sib(1)]), {what, ": trial not as planned"});
    if (by_trst) env.tap.trst_pulse();
    else env.tap.tms_reset();
    check(net.current() == '0, {what, ": model not reset"});

    // The collar SIB, then every bank SIB, then the captures of the collar SIBs
    net_scan(net.with_roots(1'b1, 1'b0, 1'b0), '0, {what, ", reopen the collar SIB"}, dout, 2);
    target = net.current();
    for (int unsigned b = 0; b < banks; b++) target[net.bank_sib(b)] = 1'b1;
    net_scan(target, '0, {what, ", bank SIBs closed, open them"}, dout, 2);
    net_scan(net.current(), '0, {what, ", collar SIBs closed"}, dout, 2);
    check(net.length() == 3 + banks + cfg.num_collars, $sformatf(
          "%s: path %0d after reopening, expected %0d", what, net.length(),
          3 + banks + cfg.num_collars));
  endtask

  // A scan that closes a bank SIB changes the collar SIBs of that bank in the same scan, and one
  // that closes the collar SIB reopens that bank and changes the other banks' collar SIBs
  task automatic closing_updates();
    amb_net_bits_t dout;
    amb_net_cfg_t target;
    amb_net_cfg_t inner;
    string what = "scans that close a parent and change its segment";
    open_to(net.all_results(1'b0, 1'b0), what);
    target = net.current();
    target[net.bank_sib(0)] = 1'b0;
    for (int unsigned c = 0; c < bank_end(0); c++) target[net.collar_sib(c)] = c % 2 == 1;
    net_scan(target, '0, {what, ", close bank 0"}, dout);
    check(net.current() == target, {what, ": model did not take the closing scan of bank 0"});

    target = net.current();
    target[NET_SIB_COLLAR] = 1'b0;
    target[net.bank_sib(0)] = 1'b1;
    for (int unsigned b = 1; b < banks; b++)
      for (int unsigned c = b * NET_BANK_SIZE; c < bank_end(b); c++)
        target[net.collar_sib(c)] = c % 3 != 0;
    if (banks > 1) target[net.bank_sib(banks-1)] = 1'b0;
    net_scan(target, '0, {what, ", close the collar SIB"}, dout);
    check(net.current() == target, {what, ": model did not take the closing scan of the collar SIB"});
    inner = target;

    // The segment comes back as the closing scans left it
    net_scan(net.with_roots(1'b1, 1'b0, 1'b0), '0, {what, ", reopen the collar SIB"}, dout);
    net_scan(net.current(), '0, {what, ", segment as left"}, dout, 2);
    target = net.current();
    target[net.bank_sib(banks-1)] = 1'b1;
    net_scan(target, '0, {what, ", reopen the last bank"}, dout);
    net_scan(net.current(), '0, {what, ", last bank as left"}, dout, 2);
    inner[NET_SIB_COLLAR] = 1'b1;
    inner[net.bank_sib(banks-1)] = 1'b1;
    check(net.current() == inner, {what, ": model lost the inner configuration"});
  endtask

  // Every SIB closed, then a scan of 3 + B bits whose first B bits are ones, as a host would shift
  // to open every bank with the collar SIB: the collar segment is not on that scan's path, so the
  // ones leave at TDO and the bank SIBs stay closed
  task automatic opening_scan();
    amb_net_bits_t dout;
    amb_net_bits_t din;
    amb_net_bits_t sibs;
    string what = "opening scan of the collar SIB with bank bits behind it";
    env.tap.tms_reset();
    din = new[banks];
    foreach (din[i]) din[i] = 1'b1;
    sibs = net.scan_bits(net.with_roots(1'b1, 1'b0, 1'b0), '0);
    free_scan(concat(din, sibs), what, dout);
    check(net.sib[NET_SIB_COLLAR] && net.length() == 3 + banks, {what, ": model not as planned"});
    net_scan(net.current(), '0, {what, ", bank SIBs closed"}, dout, 2);
  endtask

  // A result held at the TAP side, dropped by Test-Logic-Reset with REG_ACCESS off the path; the
  // lost report waits across IDCODE, BYPASS and scans without REG_ACCESS
  task automatic lost_waits();
    amb_net_bits_t dout;
    amb_net_bits_t bits;
    amb_net_access_t seen;
    logic [31:0] idcode;
    string what = "lost report across other scans and instructions";
    open_to(net.with_roots(1'b0, 1'b0, 1'b1), what);
    reg_write_ok(REG_WALK_BASE, 32'h0000_0051);
    start_access(1'b1, REG_WALK_BASE, 32'h0000_0052, {what, ", start"}, net.with_roots(1'b0, 1'b1,
                                                                                       1'b0));
    wait_clk(ANSWERED);
    reg_expect(REG_WALK_BASE, 32'h0000_0052, '1, VIA_APB, {what, ", performed"});
    env.tap.tms_reset();
    env.tap.read_idcode(idcode);
    check(idcode == cfg.idcode, $sformatf("%s: IDCODE 0x%08h", what, idcode));
    env.tap.select_ir(IR_BYPASS);
    env.tap.dr_scan(8, env.tap.bits_of(64'hC3, 8), bits);
    check(env.tap.word_of(bits) == 64'h86, $sformatf("%s: BYPASS shifted out 0x%02h", what,
                                                      env.tap.word_of(bits)));
    net_scan(net.with_roots(1'b1, 1'b1, 1'b0), '0, {what, ", 3-bit scan"}, dout, 1);
    net_scan(net.current(), '0, {what, ", collar and status scan"}, dout);
    access_expect(1'b0, 1'b0, 1'b0, 1'b1);
    capture_access({what, ", first capture"}, seen);
    expect_access_idle();
    net_scan(net.current(), '0, {what, ", second capture"}, dout);
    reg_expect(REG_WALK_BASE, 32'h0000_0052, '1, VIA_APB, {what, ", performed once"});
  endtask

  // rst_n falls in the middle of Shift-DR of a scan that opens every bank and collar SIB; the
  // scan shifts and updates as usual, and the configuration stays through the reset
  task automatic core_reset_in_scan();
    amb_net_bits_t dout;
    amb_net_cfg_t target;
    bit in_shift = 1'b0;
    int unsigned edges;
    string what = "core reset in Shift-DR";
    open_to(net.with_roots(1'b1, 1'b1, 1'b1), what);
    target = net.all_results(1'b1, 1'b1);
    target = net.step_toward(target);
    edges = 3 + net.length() / 2;
    fork
      begin
        repeat (edges) @(posedge env.vif.tck);
        #1000;
        in_shift = env.tap.pin_state == TS_SHIFT_DR;
        env.vif.rst_n = 1'b0;
      end
    join_none
    expect_access_idle();
    net.status_unknown();
    net_scan(target, '0, {what, ", scan opening the banks"}, dout);
    check(in_shift && env.vif.rst_n === 1'b0, {what, ": rst_n did not fall inside Shift-DR"});
    check(net.current() == target, {what, ": model did not take the scan"});
    net_scan(net.step_toward(net.all_results(1'b1, 1'b1)), '0, {what, ", in reset"}, dout, 1);
    env.release_core();
    wait_clk(40);
    net_scan(net.current(), '0, {what, ", after the reset"}, dout, 2);
    check(net.reached(net.all_results(1'b1, 1'b1)), {what, ": configuration not reached"});
  endtask

  virtual task body();
    banks = net_banks(int'(cfg.num_collars));
    bind_model();
    reset_off_path(1'b1);
    reset_off_path(1'b0);
    closing_updates();
    opening_scan();
    lost_waits();
    core_reset_in_scan();
  endtask
endclass

function automatic amb_test_base amb_network_test_create(string name);
  case (name)
    "net_random_config": begin
      amb_test_net_random_config test = new();
      return test;
    end
    "net_results": begin
      amb_test_net_results test = new();
      return test;
    end
    "net_close_on_start": begin
      amb_test_net_close_on_start test = new();
      return test;
    end
    "net_wrong_length": begin
      amb_test_net_wrong_length test = new();
      return test;
    end
    "net_tap_reset": begin
      amb_test_net_tap_reset test = new();
      return test;
    end
    "net_core_reset": begin
      amb_test_net_core_reset test = new();
      return test;
    end
    "net_ir_change": begin
      amb_test_net_ir_change test = new();
      return test;
    end
    "net_scan_time": begin
      amb_test_net_scan_time test = new();
      return test;
    end
    "net_wrong_key": begin
      amb_test_net_wrong_key test = new();
      return test;
    end
    "net_sib_rules": begin
      amb_test_net_sib_rules test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
