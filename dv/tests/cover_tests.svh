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
    default: return null;
  endcase
endfunction
