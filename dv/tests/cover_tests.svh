// Top-level tests for cover points that the other tests leave unhit on the default build.

// COMMANDS FROM BOTH MASTERS
// Every command from the TAP, taken while idle and rejected while a run is busy, the commands
// that only a busy run rejects from the APB, an illegal write and ABORT from the TAP, APB and
// TAP commands around one cycle, and a W1C of OVERFLOW while records are being dropped.
class amb_test_cover_commands extends amb_test_cmd_same_cycle;
  localparam int unsigned FUSE_WAIT = 20000;

  task automatic wait_fuse_idle(input string what);
    logic [31:0] value;
    longint unsigned start = env.vif.cycle;
    forever begin
      reg_read(REG_FUSE_STATUS, value);
      if (!value[2]) break;
      if (env.vif.cycle - start > FUSE_WAIT) begin
        error($sformatf("%s: fuse controller busy after %0d cycles", what, FUSE_WAIT));
        break;
      end
      wait_clk(16);
    end
    check(value[7:4] == FUSE_ERR_NONE, $sformatf("%s: FUSE_STATUS 0x%08h shows an error", what,
                                                  value));
  endtask

  task automatic wait_idle(input longint unsigned max_cycles, input string what);
    logic [31:0] value;
    longint unsigned start = env.vif.cycle;
    forever begin
      status(value);
      if (!value[ST_BUSY]) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("%s: still busy after %0d cycles", what, max_cycles));
        break;
      end
      wait_clk(64);
    end
  endtask

  task automatic taken(input amb_cmd_e cmd, input amb_via_e via);
    command(cmd, via);
    check(!last_err, $sformatf("%s through %s while idle answered an error", cmd.name(),
                               via.name()));
  endtask

  task automatic refused(input amb_cmd_e cmd, input amb_via_e via);
    command(cmd, via);
    check(last_err, $sformatf("%s through %s while busy answered no error", cmd.name(),
                              via.name()));
  endtask

  // TAP commands while idle
  task automatic tap_taken();
    logic [31:0] value;
    taken(CMD_FIFO_CLEAR, VIA_TAP);
    taken(CMD_REPAIR_APPLY, VIA_TAP);
    wait_fuse_idle("REPAIR_APPLY from the TAP");
    taken(CMD_FUSE_PROGRAM, VIA_TAP);
    wait_fuse_idle("FUSE_PROGRAM from the TAP");
    taken(CMD_FUSE_LOAD, VIA_TAP);
    wait_fuse_idle("FUSE_LOAD from the TAP");
    reg_write_ok(REG_ONLINE_CTRL, 32'h0001_0002);
    reg_write_ok(REG_ONLINE_MASK_LO, 32'(1) << (cfg.num_collars - 1));
    reg_write_ok(REG_ONLINE_MASK_HI, 32'h0);
    taken(CMD_ONLINE_START, VIA_TAP);
    status(value);
    check(value[ST_ONLINE_ACTIVE], $sformatf("STATUS 0x%08h after a TAP ONLINE_START", value));
    wait_clk(2000);
    taken(CMD_ONLINE_STOP, VIA_TAP);
    wait_clk(200);
    status(value);
    check(!value[ST_ONLINE_ACTIVE], $sformatf("STATUS 0x%08h after a TAP ONLINE_STOP", value));
    taken(CMD_KEYON, VIA_TAP);
    wait_idle(200000, "key-on from the TAP");
    status(value);
    check(value[ST_KEYON_DONE] && value[ST_KEYON_PASS], $sformatf(
          "STATUS 0x%08h after a fault-free key-on from the TAP", value));
  endtask

  // Every command from the TAP and the two busy-only ones from the APB, during a long run
  task automatic busy_refused();
    logic [31:0] value;
    logic [31:0] prior;
    bit pass;
    amb_cmd_e cmds[$] = '{CMD_RUN, CMD_KEYON, CMD_FIFO_CLEAR, CMD_REPAIR_APPLY, CMD_FUSE_PROGRAM,
                          CMD_FUSE_LOAD, CMD_ONLINE_START, CMD_ONLINE_STOP};
    load_long_program(60000);
    set_group(0, 1'b1, PROG_USER0);
    reg_read(REG_PROG_DESC_LO + 16'(8 * 20), prior);
    start_run();
    foreach (cmds[k]) refused(cmds[k], VIA_TAP);
    refused(CMD_FIFO_CLEAR, VIA_APB);
    refused(CMD_ONLINE_STOP, VIA_APB);
    reg_write(REG_PROG_DESC_LO + 16'(8 * 20), ~prior);
    check(last_err, "program store write while busy answered without PSLVERR");
    reg_read(REG_ERR_STATUS, value);
    check(value[3:0] == ((1 << ERR_APB_CMD_REJECTED) | (1 << ERR_TAP_CMD_REJECTED) |
                         (1 << ERR_ILLEGAL_WRITE)), $sformatf(
          "ERR_STATUS 0x%0h after rejected commands from both masters and an illegal write",
          value));
    status(value);
    check(value[ST_BUSY], "the run ended before the busy checks were done");
    command(CMD_ABORT, VIA_TAP);
    check(!last_err, "TAP ABORT while busy reported an error");
    wait_done(2000, pass);
    check(!pass, "an aborted run reports pass");
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_ABORTED), 32'h7, VIA_APB, "group 0 after TAP ABORT");
    reg_write_ok(REG_ERR_STATUS, 32'(1) << ERR_ILLEGAL_WRITE);
    expect_err_status((1 << ERR_APB_CMD_REJECTED) | (1 << ERR_TAP_CMD_REJECTED),
                      "after W1C of the illegal-write error");
    clear_err_status();
  endtask

  // FIFO_CLEAR from both masters with the APB write stepped through the TAP command's arrival.
  // The TAP command reaches the core with a jitter of one core cycle, so the sweep runs twice.
  task automatic collisions();
    bit tap_err;
    bit apb_err;
    logic [31:0] value;
    int unsigned apb_rejected = 0;
    for (int trial_no = 0; trial_no < 48; trial_no++) begin
      int offset = trial_no % 24;
      trial(CMD_FIFO_CLEAR, CMD_FIFO_CLEAR, offset, tap_err, apb_err);
      check(!tap_err, $sformatf("TAP FIFO_CLEAR rejected at offset %0d", offset));
      reg_read(REG_ERR_STATUS, value);
      check(!value[ERR_TAP_CMD_REJECTED], "TAP command flagged as rejected");
      check(value[ERR_APB_CMD_REJECTED] == apb_err, $sformatf(
            "APB PSLVERR %0d but ERR_APB_CMD_REJECTED %0d", apb_err, value[ERR_APB_CMD_REJECTED]));
      if (apb_err) apb_rejected++;
      clear_err_status();
    end
    check(apb_rejected >= 1 && apb_rejected <= 4, $sformatf(
          "APB FIFO_CLEAR rejected in %0d of 48 trials, expected one cycle's worth per sweep",
          apb_rejected));
  endtask

  // Production drops on the last group while OVERFLOW is written back to back
  task automatic w1c_during_drops();
    logic [MAX_DATA_W-1:0] data[$];
    logic [31:0] value;
    logic [31:0] overflow;
    int unsigned produced = 0;
    int unsigned count;
    int unsigned writes = 0;
    int unsigned g = cfg.num_groups - 1;
    bit pass;
    load_read_program(8);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (cfg.shape[c].group != g) continue;
      fill_words(c, data);
      produced += 8 * data.size();
    end
    for (int unsigned k = 0; k < int'(cfg.num_groups); k++) set_group(k, k == g, PROG_USER0);
    command(CMD_FIFO_CLEAR);
    reg_write_ok(REG_INT_STATUS, 32'h3F);
    start_run();
    do begin
      reg_write_ok(REG_INT_STATUS, 32'(1) << INT_OVERFLOW);
      writes++;
      if (writes % 16 == 0) status(value);
    end while (value[ST_BUSY] || writes < 16);
    wait_done(200000, pass);
    check(!pass, "a run of failing reads reports pass");
    wait_clk(1100);  // records trailing the run
    fifo_count(count);
    reg_read(REG_FIFO_OVERFLOW, overflow);
    check(count + overflow == produced, $sformatf(
          "FIFO count %0d plus overflow %0d differs from %0d failing reads", count, overflow,
          produced));
    check(overflow != 0, "no record was dropped");
    reg_write_ok(REG_INT_STATUS, 32'(1) << INT_OVERFLOW);
    wait_clk(100);
    reg_read(REG_INT_STATUS, value);
    check(!value[INT_OVERFLOW], "OVERFLOW set again with no record dropped");
    info($sformatf("%0d W1C writes during the run, %0d records dropped", writes, overflow));
    command(CMD_FIFO_CLEAR);
    reg_write_ok(REG_INT_STATUS, 32'h3F);
  endtask

  virtual task run();
    tap_taken();
    busy_refused();
    collisions();
    w1c_during_drops();
  endtask
endclass

// EVERY ADDRESS ORDER ON EVERY COLLAR
// Each order up and down, the complement order row-fast and column-fast, in raw and in repaired
// mode on every collar, with the macro accesses compared with the model.
class amb_test_cover_orders extends amb_march_test_base;
  static function amb_march_prog orders_prog();
    amb_march_prog p = new("every order");
    p.add(ORDER_UP, "w0", BG_SOLID, AMODE_BINARY, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_GRAY, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_GRAY, 1'b1);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_LFSR, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_LFSR, 1'b1);
    p.add(ORDER_UP, "r0,w0", BG_SOLID, AMODE_WALKING, 1'b0);
    p.add(ORDER_DOWN, "r0,w0", BG_SOLID, AMODE_WALKING, 1'b1);
    p.add(ORDER_DOWN, "r0", BG_SOLID, AMODE_BINARY, 1'b1);
    return p;
  endfunction

  virtual task run();
    amb_march_prog prog = orders_prog();
    amb_mode_e modes[2] = '{MODE_RAW, MODE_REPAIRED};
    run_param.walk_base = 17'd5;
    write_run_param();
    load_model_program(0, 0, prog);
    foreach (modes[m]) begin
      bit pass;
      int unsigned records = 0;
      set_groups(all_groups(), PROG_USER0, modes[m]);
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) port_log(c, 1'b1);
      run_collect(budget_cycles(prog, modes[m], all_groups()), pass);
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
        records += compare_collar(c, prog, modes[m]);
        check_port_log(c, prog, modes[m]);
        port_log(c, 1'b0);
      end
      check(pass && records == 0, $sformatf("%s: STATUS.PASS %0d and %0d records on fault-free macros",
                                            modes[m].name(), pass, records));
      expect_no_overflow();
    end
  endtask
endclass

// ANALYSIS OUTCOMES
// Not repairable and table overflow under each row and column scheme: a collar with single-cell
// faults in many rows, each in its own IO, so no line is must-repair and the table fills, and
// an RM collar with one bad row more than it has spare rows.
class amb_test_cover_analysis extends amb_repair_test_base;
  localparam int unsigned SCATTERED = 16;

  // Collar of a scheme with spare rows and spare IOs and the fewest of them, other than skip
  function int pick(amb_bira_e scheme, int skip);
    int best = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (s.bira != scheme || s.spare_rows == 0 || s.spare_cols == 0 || deep(c) || int'(c) == skip
          || shape_rows(s) < SCATTERED || s.data_bits < SCATTERED)
        continue;
      if (best < 0 || int'(s.spare_rows) + int'(s.spare_cols) <
          int'(cfg.shape[best].spare_rows) + int'(cfg.shape[best].spare_cols))
        best = c;
    end
    return best;
  endfunction

  function void scatter(int unsigned c);
    int unsigned rows[$];
    int unsigned ios[$];
    distinct(SCATTERED, rows_of(c), rows);
    distinct(SCATTERED, cfg.shape[c].data_bits, ios);
    foreach (rows[k]) stuck_cell(c, rows[k], ios[k]);
  endfunction

  virtual task run();
    int esp = pick(BIRA_ESP, -1);
    int rm = pick(BIRA_RM, -1);
    int rm_rows = pick(BIRA_RM, rm);
    int unsigned collars[$];
    int unsigned rows[$];
    amb_result_t result;
    bit pass;
    if (esp < 0 || rm < 0 || rm_rows < 0) begin
      error("the build lacks an ESP collar and two RM collars with spare rows and spare IOs");
      return;
    end
    collars = '{esp, rm, rm_rows};
    scatter(esp);
    scatter(rm);
    distinct(cfg.shape[rm_rows].spare_rows + 1, rows_of(rm_rows), rows);
    foreach (rows[k]) bad_row(rm_rows, rows[k]);
    march(collars, MODE_RAW, pass);
    check(!pass, "raw run with faults reports pass");
    model_maps();
    foreach (collars[k]) begin
      check_result(collars[k], 0, result);
      info($sformatf("collar %0d (%s): table overflow %0d", collars[k],
                     cfg.shape[collars[k]].bira.name(), result.overflow));
    end
  endtask
endclass

// TAP RESET WITH A TAP ACCESS OUTSTANDING AT THE CORE (DR-03)
// A POP, a write and a collar window read started from the TAP are dropped by trst_n from 0 to 32
// cycles after the start, every cycle from 12 to 24, and by Test-Logic-Reset through TMS from the
// Update-DR of the start, with and without an APB window read ahead. A trst_n asserted before the
// second rising TCK edge after the Update-DR falling edge comes before the start, and the access is
// never performed. One asserted more than 2 cycles after that edge, and every Test-Logic-Reset,
// comes after it, and the access is performed once. In between it is one or the other, and an APB
// transfer that waits shows that it was started. The APB transfer presented in the first cycle
// after each reset waits at most 2 cycles plus the wait states of the dropped access, and each
// reset must find the dropped access in progress at least once.
class amb_test_tap_reset_outstanding extends amb_test_reset_domains;
  typedef enum {
    KIND_POP,
    KIND_WRITE,
    KIND_WINDOW
  } kind_e;

  localparam int unsigned TRST_LOW = 2;  // core cycles
  localparam int unsigned DRAIN = 300;  // cycles for the dropped handshake to end
  localparam int AHEAD_NONE = -1;

  logic [15:0] state_regs[$];
  int unsigned idle_wait[2];  // read, write: APB wait with no TAP access in progress
  int unsigned window_wait;  // APB wait of a collar window read alone
  int unsigned witnessed[2][kind_e];  // trst_n, TMS: trials that found the access in progress
  int unsigned outcomes[outcome_e];  // trst_n trials by stated outcome
  int unsigned trial_no = 0;

  // Wait states of the dropped access if it came from the APB
  function int unsigned access_waits(input kind_e kind);
    return kind == KIND_WINDOW ? window_wait - idle_wait[0] + 1 : 1;
  endfunction

  // Clock period and the APB wait of a window read alone (the most of four)
  task automatic measure_alone();
    logic [31:0] rdata;
    bit err;
    int unsigned waited;
    measure_clk();
    window_wait = 0;
    repeat (4) begin
      apb_timed(1'b0, target(KIND_WINDOW), '0, rdata, err, waited);
      check(!err, "APB collar window read answered PSLVERR");
      if (waited > window_wait) window_wait = waited;
    end
  endtask

  function logic [15:0] target(input kind_e kind);
    case (kind)
      KIND_POP: return REG_FIFO_POP;
      KIND_WRITE: return REG_HAMMER_COUNT;
      default: return collar_reg(cfg.num_collars - 1, 0);
    endcase
  endfunction

  // APB transfer set up at the next falling clock edge, and the cycles from there to its end
  task automatic apb_timed(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err, output int unsigned waited);
    longint unsigned setup;
    fork
      begin
        @(negedge env.vif.clk);
        setup = env.vif.cycle;
      end
      env.apb.transfer(write, addr, wdata, 4'hF, rdata, err, 0);
    join
    waited = int'(env.apb.last_access_cycle - setup);
  endtask

  // Read of ID or write of WALK_BASE in the first cycle after a reset
  task automatic apb_first(input bit write, input logic [31:0] walk, input string what,
                           output int unsigned waited);
    logic [31:0] rdata;
    bit err;
    apb_timed(write, write ? REG_WALK_BASE : REG_ID, walk, rdata, err, waited);
    check(!err, $sformatf("%s: APB %s in the first cycle after answered PSLVERR", what,
                          write ? "write" : "read"));
    if (!write)
      check(rdata == ID_VALUE, $sformatf(
            "%s: APB read of ID in the first cycle after returned 0x%08h", what, rdata));
  endtask

  task automatic snapshot(ref logic [31:0] values[$]);
    values.delete();
    foreach (state_regs[k]) begin
      logic [31:0] value;
      reg_read(state_regs[k], value);
      check(!last_err, $sformatf("APB read of 0x%04h answered PSLVERR", state_regs[k]));
      values.push_back(value);
    end
  endtask

  // One access started from the TAP and dropped by a TAP reset. For trst_n, offset is the
  // number of cycles from the start to the reset, or at_ps the time from the start when it is not
  // negative; for Test-Logic-Reset offset is the cycle of the APB window read ahead, or
  // AHEAD_NONE.
  task automatic trial(input bit by_tms, input int offset, input kind_e kind,
                       input int at_ps = -1);
    string what;
    logic [31:0] state_before[$];
    logic [31:0] state_after[$];
    logic [31:0] hammer_new;
    logic [31:0] walk_new;
    logic [31:0] pause_new;
    logic [31:0] rdata;
    bit err;
    bit apb_write;
    bit tap_write;
    bit in_progress;
    bit performed = 1'b0;
    int unsigned waited = 0;
    int unsigned gone;
    longint unsigned start_time;
    outcome_e outcome = OUTCOME_ONCE;
    amb_tap_cap_t prior;
    amb_tap_cap_t cap;

    trial_no++;
    if (by_tms)
      what = $sformatf("Test-Logic-Reset on a TAP %s, APB ahead at %0d", kind.name(), offset);
    else if (at_ps >= 0) what = $sformatf("trst_n %0d ps into a TAP %s", at_ps, kind.name());
    else what = $sformatf("trst_n %0d cycles into a TAP %s", offset, kind.name());
    hammer_new = 32'h0200 + 32'(trial_no);
    walk_new = 32'(trial_no % 64);
    pause_new = 32'h0300 + 32'(trial_no);
    apb_write = trial_no % 2 == 0;
    tap_write = trial_no % 3 == 0;
    snapshot(state_before);

    // Start, then the reset. The access SIB is opened ahead of the start scan, so the edges are
    // counted from the Update-DR of the scan with REG_ACCESS on its path.
    env.tap.select_access();
    env.tap.access_scan(1'b1, kind != KIND_WINDOW, target(kind), hammer_new, prior, 1'b1);
    check(!prior.ready && !prior.lost && !prior.rejected, $sformatf(
          "%s: capture ahead of the start shows 0x%015h", what, prior.raw));
    if (by_tms) begin
      bit tlr = 1'b0;
      fork
        env.tap.tms_reset();
        begin
          @(negedge env.vif.tck);  // the access starts
          repeat (3) @(posedge env.vif.tck);
          tlr = 1'b1;
        end
        begin
          @(negedge env.vif.tck);
          if (offset != AHEAD_NONE) begin
            repeat (offset) @(negedge env.vif.clk);
            env.apb.read(collar_reg(0, 0), rdata, err, 0);
            check(!err && !tlr, $sformatf("%s: APB read ahead ended after the reset", what));
          end
          wait (tlr);
          apb_first(apb_write, walk_new, what, waited);
        end
      join
    end else begin
      @(negedge env.vif.tck);  // the access starts; Run-Test/Idle next
      start_time = $time;
      env.vif.tms = 1'b0;
      if (at_ps >= 0) begin
        #(at_ps);
      end else begin
        repeat (offset) @(negedge env.vif.clk);
        #100;
      end
      env.vif.tms = 1'b1;
      env.vif.trst_n = 1'b0;
      outcome = stated_outcome(start_time, $time);
      outcomes[outcome]++;
      repeat (TRST_LOW - 1) @(negedge env.vif.clk);
      fork
        begin
          @(negedge env.vif.clk);
          env.vif.trst_n = 1'b1;
        end
        apb_first(apb_write, walk_new, what, waited);
      join
      env.tap.note_reset();
    end
    in_progress = waited > idle_wait[apb_write];
    if (in_progress) witnessed[by_tms][kind]++;
    check(waited <= idle_wait[apb_write] + 2 + access_waits(kind), $sformatf(
          "%s: APB transfer after the reset waited %0d cycles, %0d alone, bound %0d more", what,
          waited, idle_wait[apb_write], 2 + access_waits(kind)));
    if (outcome == OUTCOME_NEVER)
      check(!in_progress, $sformatf(
            "%s: access never started, but the APB transfer after it waited %0d cycles, %0d alone",
            what, waited, idle_wait[apb_write]));
    wait_clk(DRAIN);

    // The first scan with REG_ACCESS on its path after the reset shows the loss and starts the next
    // access. The reset closed the access SIB, and the scan that opens it captures nothing.
    env.tap.select_access();
    env.tap.access_scan(1'b1, tap_write, tap_write ? REG_PAUSE_CYCLES : REG_ID, pause_new, cap);
    check(cap.lost && !cap.ready && !cap.rejected && !cap.error && cap.data == 0 &&
          cap.zero == 0, $sformatf(
          "%s: first capture after the reset shows 0x%015h, expected lost alone", what, cap.raw));
    env.tap.access_poll(cap);
    check(cap.ready && !cap.error && !cap.lost && !cap.rejected &&
          cap.data == (tap_write ? 32'h0 : ID_VALUE), $sformatf(
          "%s: next TAP %s ended with capture 0x%015h", what, tap_write ? "write" : "read",
          cap.raw));

    // Core state: the dropped access performed at most once, nothing else changed
    snapshot(state_after);
    foreach (state_regs[k]) begin
      logic [31:0] expected_value = state_before[k];
      case (state_regs[k])
        REG_WALK_BASE: if (apb_write) expected_value = walk_new;
        REG_PAUSE_CYCLES: if (tap_write) expected_value = pause_new;
        default: ;
      endcase
      if (state_regs[k] == REG_HAMMER_COUNT && kind == KIND_WRITE) begin
        check(state_after[k] == hammer_new || state_after[k] == state_before[k], $sformatf(
              "%s: HAMMER_COUNT 0x%0h from 0x%0h, TAP write of 0x%0h", what, state_after[k],
              state_before[k], hammer_new));
        performed = state_after[k] == hammer_new;
      end else if (state_regs[k] == REG_FIFO_STATUS) begin
        gone = state_before[k][7:0] - state_after[k][7:0];
        check(kind == KIND_POP ? gone <= 1 : gone == 0, $sformatf(
              "%s: FIFO count %0d from %0d", what, state_after[k][7:0], state_before[k][7:0]));
        if (kind == KIND_POP) performed = gone == 1;
      end else begin
        check(state_after[k] == expected_value, $sformatf(
              "%s: register 0x%04h reads 0x%08h, expected 0x%08h", what, state_regs[k],
              state_after[k], expected_value));
      end
    end
    // The stated outcome; between the bounds a wait at the APB shows the start
    if (kind != KIND_WINDOW) begin
      case (outcome)
        OUTCOME_NEVER:
        check(!performed, $sformatf("%s: access performed, but the reset came before the start",
                                    what));
        OUTCOME_ONCE:
        check(performed, $sformatf("%s: access never performed, but the reset came after the start",
                                   what));
        default:
        check(performed || !in_progress, $sformatf(
              "%s: the APB transfer waited for the access, which was then never performed", what));
      endcase
    end
    popped = expected.size() - state_after[state_regs.size()-1][7:0];
    check_fifo(what);
    info($sformatf("%s: APB wait %0d (idle %0d), in progress %0d, performed %0d, stated %s", what,
                   waited, idle_wait[apb_write], in_progress, performed, outcome.name()));
  endtask

  virtual task run();
    logic [31:0] rdata;
    bit err;
    kind_e kinds[3] = '{KIND_POP, KIND_WRITE, KIND_WINDOW};
    int ahead[$] = '{AHEAD_NONE, 0, 2, 4, 6, 8, 10};
    int offsets[$] = '{0, 4, 8, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 28, 32};

    load_fifo();
    reg_write_ok(REG_INT_ENABLE, 32'h2A);
    reg_write_ok(REG_HAMMER_COUNT, 32'h0155);
    reg_write_ok(REG_PAUSE_CYCLES, 32'h1357);
    reg_write_ok(REG_WALK_BASE, 32'h21);
    state_regs = '{REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS, REG_TOGGLE_BUDGET,
                   REG_HAMMER_COUNT, REG_PAUSE_CYCLES, REG_WALK_BASE, REG_GROUP_CFG,
                   REG_COLLAR_GROUP, REG_FUSE_STATUS, REG_ONLINE_CTRL, REG_FIFO_OVERFLOW,
                   REG_FIFO_STATUS};
    apb_timed(1'b0, REG_ID, '0, rdata, err, idle_wait[0]);
    apb_timed(1'b1, REG_WALK_BASE, 32'h21, rdata, err, idle_wait[1]);
    check(idle_wait[0] == idle_wait[1], $sformatf(
          "APB read and write of local registers wait %0d and %0d cycles", idle_wait[0],
          idle_wait[1]));
    measure_alone();

    foreach (offsets[o]) foreach (kinds[k]) trial(1'b0, offsets[o], kinds[k]);
    foreach (ahead[a]) foreach (kinds[k]) trial(1'b1, ahead[a], kinds[k]);

    foreach (kinds[k])
      info($sformatf("%s: found in progress after %0d trst_n and %0d Test-Logic-Reset trials",
                     kinds[k].name(), witnessed[0][kinds[k]], witnessed[1][kinds[k]]));
    foreach (witnessed[r]) begin
      string reset_name = r ? "Test-Logic-Reset" : "trst_n";
      int unsigned total = 0;
      foreach (witnessed[r][k]) total += witnessed[r][k];
      check(total > 0, {"no ", reset_name,
                        " trial found the dropped access in progress at the core"});
    end
    foreach (outcomes[o]) info($sformatf("%0d trst_n trials with the stated outcome %s",
                                          outcomes[o], o.name()));
    for (outcome_e o = o.first(); ; o = o.next()) begin
      check(outcomes.exists(o), {"no trst_n trial with the stated outcome ", o.name()});
      if (o == o.last()) break;
    end
  endtask
endclass

// TWO TAP RESETS BEFORE THE FIRST CAPTURE
// The first reset drops a TAP write after the core started it (trst_n 20 cycles after the
// Update-DR, or Test-Logic-Reset), so the write is performed once. The second comes after the
// dropped handshake has ended. The lost bit reports a drop since the last capture, so the capture
// after both resets shows it.
class amb_test_tap_reset_twice extends amb_test_tap_reset_outstanding;
  task automatic trst_after_start(input int unsigned offset);
    @(negedge env.vif.tck);  // the access starts; Run-Test/Idle next
    env.vif.tms = 1'b0;
    repeat (offset) @(negedge env.vif.clk);
    #100;
    env.vif.tms = 1'b1;
    env.vif.trst_n = 1'b0;
    repeat (TRST_LOW) @(negedge env.vif.clk);
    env.vif.trst_n = 1'b1;
    env.tap.note_reset();
  endtask

  virtual task run();
    amb_tap_cap_t prior;
    amb_tap_cap_t cap;
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] now;
    string what;
    string names[2] = '{"trst_n", "Test-Logic-Reset"};
    reg_write_ok(REG_HAMMER_COUNT, 32'h0155);
    for (int first_tms = 0; first_tms < 2; first_tms++) begin
      for (int second_tms = 0; second_tms < 2; second_tms++) begin
        what = {names[first_tms], ", then ", names[second_tms]};
        reg_read(REG_HAMMER_COUNT, value);
        written = 32'h0400 + 32'(2 * first_tms + second_tms);
        env.tap.select_access();
        env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, written, prior, 1'b1);
        if (first_tms != 0) env.tap.tms_reset();
        else trst_after_start(20);
        wait_clk(DRAIN);
        if (second_tms != 0) env.tap.tms_reset();
        else env.tap.trst_pulse();
        wait_clk(20);
        first_capture(cap);
        check(cap.lost && !cap.ready && !cap.rejected && !cap.error, $sformatf(
              "%s: first capture shows 0x%015h, expected lost from the first reset", what,
              cap.raw));
        // Both first resets come after the core started the write, so it is performed once
        reg_read(REG_HAMMER_COUNT, now);
        check(now == written, $sformatf(
              "%s: HAMMER_COUNT 0x%0h from 0x%0h, TAP write of 0x%0h", what, now, value, written));
        reg_expect(REG_ID, ID_VALUE, '1, VIA_TAP, $sformatf("after %s", what));
        check(!last_cap.lost, $sformatf("%s: the TAP read after the first capture shows lost",
                                        what));
      end
    end
  endtask
endclass

function automatic amb_test_base amb_cover_test_create(string name);
  case (name)
    "cover_commands": begin
      amb_test_cover_commands t = new();
      return t;
    end
    "cover_orders": begin
      amb_test_cover_orders t = new();
      return t;
    end
    "cover_analysis": begin
      amb_test_cover_analysis t = new();
      return t;
    end
    "tap_reset_outstanding": begin
      amb_test_tap_reset_outstanding t = new();
      return t;
    end
    "tap_reset_twice": begin
      amb_test_tap_reset_twice t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
