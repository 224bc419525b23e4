// FAIL COUNTER TESTS
// Every count word of a collar is compared with amb_count_model, fed with the fail records that
// the reference model predicts for the run. FAIL_COUNT in the collar window is compared with the
// number of those records too, so a wrong prediction shows apart from a wrong count.
class amb_count_test_base extends amb_march_test_base;
  localparam int unsigned COUNT_WORDS = 128;

  amb_count_model expected[];  // per collar, the counts the window must show now
  bit ran[int unsigned];  // collars of the last run

  virtual task at_start();
  endtask

  function int unsigned rows_of(int unsigned c);
    return shape_rows(cfg.shape[c]);
  endfunction

  // Distinct random values below limit
  function void distinct(int unsigned count, int unsigned limit, output int unsigned values[$]);
    bit used[int unsigned];
    values.delete();
    while (values.size() < count) begin
      int unsigned v = $urandom_range(limit - 1);
      if (!used.exists(v)) begin
        used[v] = 1'b1;
        values.push_back(v);
      end
    end
  endfunction

  function logic [15:0] count_addr(int unsigned c, int unsigned r);
    return REG_COLLAR_COUNT + 16'(512 * c + 4 * r);
  endfunction

  function logic [15:0] window_addr(int unsigned c, int unsigned r);
    return REG_COLLAR_WINDOW + 16'(256 * c + 4 * r);
  endfunction

  function void reset_expected();
    expected = new[cfg.num_collars];
    foreach (expected[c]) expected[c] = new(cfg.shape[c], MODE_REPAIRED);
  endfunction

  // FAULTS
  function amb_fault io_stuck(int unsigned c, int unsigned io, bit value);
    amb_fault_io_stuck fault;
    fault = new(io, value);
    main_array(c).inject(fault);
    info($sformatf("collar %0d: %s", c, fault.describe()));
    return fault;
  endfunction

  function amb_fault row_stuck(int unsigned c, int unsigned row);
    amb_fault_row_stuck fault;
    amb_fault_array array = main_array(c);
    fault = new(row, array.mux, array.io_w);
    array.inject(fault);
    info($sformatf("collar %0d: %s", c, fault.describe()));
    return fault;
  endfunction

  // Stuck cell in a random word of physical row r of the main macro, or of spare row r
  function void stuck_cell(int unsigned c, int unsigned row, int unsigned io, bit spare = 1'b0);
    amb_fault_array array = spare ? spare_array(c) : main_array(c);
    amb_fault_stuck fault;
    string where = "row";
    if (spare) where = "spare row";
    fault = new(row * array.mux + $urandom_range(array.mux - 1), io, random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s (%s %0d)", c, fault.describe(), where, row));
  endfunction

  function void remove(int unsigned c, amb_fault fault);
    amb_fault_array array = main_array(c);
    foreach (array.faults[k])
      if (array.faults[k] == fault) begin
        array.faults.delete(k);
        info($sformatf("collar %0d: %s removed", c, fault.describe()));
        return;
      end
    error($sformatf("collar %0d: fault %s not found", c, fault.describe()));
  endfunction

  // RUNS
  // Groups of the collars in their modes, one program, then the model's counts per collar.
  // at_start runs between the RUN and the first STATUS poll of a run without collection.
  task automatic run_groups(bit collars[int unsigned], amb_mode_e mode[int unsigned],
                            logic [PROG_ID_W-1:0] prog_id, amb_march_prog prog, bit diag,
                            bit collect, output bit pass);
    logic [MAX_GROUPS-1:0] groups = groups_of(collars);
    longint unsigned longest = 0;
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) begin
      amb_mode_e group_mode = MODE_REPAIRED;
      foreach (collars[c]) if (cfg.shape[c].group == g) group_mode = mode[c];
      set_group(g, groups[g], prog_id, group_mode, diag);
    end
    ran.delete();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      longint unsigned cycles;
      if (!groups[cfg.shape[c].group]) continue;
      ran[c] = 1'b1;
      cycles = longint'(shape_raw_words(cfg.shape[c])) * 64;
      if (cycles > longest) longest = cycles;
    end
    write_run_param();
    if (collect) begin
      run_collect(diag ? 50 * longest + 400000 : longest + 40000, pass);
    end else begin
      snapshot();
      start_run();
      at_start();
      wait_done(longest + 40000, pass);
    end
    foreach (ran[c]) begin
      amb_mode_e collar_mode = MODE_REPAIRED;
      amb_march_interp model = interp(c);
      foreach (collars[k]) if (cfg.shape[k].group == cfg.shape[c].group) collar_mode = mode[k];
      model.run(prog, collar_mode);
      expected[c] = new(cfg.shape[c], collar_mode);
      expected[c].add_records(model);
      if (collars.exists(c) || model.records.size() != 0)
        info($sformatf("collar %0d %s: model %s", c, collar_mode.name(), expected[c].describe()));
    end
  endtask

  // CHECKS
  // Every count word of collar c, all 128 when full, else the status, row and IO words
  task automatic expect_counts(int unsigned c, string what, bit full = 1'b1);
    int unsigned last = full ? COUNT_WORDS : COUNT_IO_WORD + (MAX_IO_W + 3) / 4;
    int unsigned wrong = 0;
    for (int unsigned r = 0; r < last; r++) begin
      logic [31:0] value;
      bit [31:0] want = expected[c].word(r);
      reg_read(count_addr(c, r), value);
      check(!last_err, $sformatf("collar %0d %s: count word %0d answered an error", c, what, r));
      if (value !== want) begin
        wrong++;
        if (wrong <= 12)
          error($sformatf("collar %0d %s: count word %0d reads 0x%08h, model 0x%08h", c, what,
                          r, value, want));
      end
    end
    check(wrong == 0, $sformatf("collar %0d %s: %0d of %0d count words differ from the model", c,
                                what, wrong, last));
  endtask

  // FAIL_COUNT against the number of failing read operations the model predicts
  task automatic expect_fail_count(int unsigned c, string what);
    reg_expect(window_addr(c, 1), expected[c].fails, '1, VIA_APB,
               $sformatf("collar %0d FAIL_COUNT %s", c, what));
  endtask
endclass

// COUNTS OF A MARCH C- RUN AND A SATURATING PROGRAM
// Run 1, March C-: collar 0 (4096x72, mux 8, 4 spare rows and IOs) in raw mode with a stuck IO,
// a bad row and stuck cells in main rows and a spare row, so more than eight rows fail and the
// IO count saturates; collar 10 (scrambled rows, 2 spare IOs) and collar 14 (no spares) in
// repaired mode with the same kinds of faults. Their group partners run fault-free and every
// other collar stays idle; all of them must read 0.
// Run 2, a loadable program of five elements of eight reads and a hammer read, on groups 0 and 7
// only: collar 0 without its stuck IO tracks fewer than eight rows and saturates the bad row's
// count, collar 1 with a stuck IO saturates the untracked count, and collar 10, which does not
// run, keeps its counts from run 1. Every count of collar 0 reads 0 once it has started.
// Run 3, March C- in diagnostic mode on group 7 with the FIFO drained slowly: collar 14 stalls
// and reruns, and neither its records nor its counts may count a suppressed read. An online test
// of collar 14 afterwards finds its faults and changes none of its counts.
class amb_test_count_march extends amb_count_test_base;
  int unsigned stuck_io0;
  bit check_start = 1'b0;

  // Collar 0 writes its 4,128 words before its first read, so every count must read 0 from its
  // start until then
  virtual task at_start();
    logic [31:0] value;
    longint unsigned start = env.vif.cycle;
    if (!check_start) return;
    do begin
      wait_clk(8);
      reg_read(window_addr(0, 0), value);
    end while (!value[0] && env.vif.cycle - start < 2000);
    check(value[0] == 1'b1, "run 2: collar 0 never showed busy");
    reg_expect(count_addr(0, 0), 0, '1, VIA_APB, "collar 0 COUNT_STATUS at the start of run 2");
    reg_expect(count_addr(0, COUNT_ROW_WORD), 0, '1, VIA_APB,
               "collar 0 COUNT_ROW 0 at the start of run 2");
    reg_expect(count_addr(0, COUNT_IO_WORD + stuck_io0 / 4), 0, '1, VIA_APB,
               "collar 0 count of the former stuck IO at the start of run 2");
    check(env.vif.cycle - start < 4000, "run 2: the start checks of collar 0 came too late");
  endtask

  virtual task run();
    bit collars[int unsigned];
    amb_mode_e mode[int unsigned];
    amb_fault stuck0;
    int unsigned rows[$];
    bit pass;
    amb_march_prog saturate;

    begin
      int count_errors;
      count_errors = amb_count_model::self_check();
      check(count_errors == 0, $sformatf("fail counter model: %0d hand-worked words wrong",
                                         count_errors));
    end
    reset_expected();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_counts(c, "after reset", c == 0 || c == 14);

    // RUN 1
    stuck_io0 = $urandom_range(71);
    stuck0 = io_stuck(0, stuck_io0, random_bit());
    distinct(5, rows_of(0), rows);
    void'(row_stuck(0, rows[0]));
    for (int k = 1; k < 5; k++) stuck_cell(0, rows[k], $urandom_range(75));
    stuck_cell(0, $urandom_range(3), $urandom_range(75), 1'b1);
    void'(io_stuck(10, $urandom_range(31), random_bit()));
    distinct(4, rows_of(10), rows);
    void'(row_stuck(10, rows[0]));
    for (int k = 1; k < 4; k++) stuck_cell(10, rows[k], $urandom_range(31));
    void'(io_stuck(14, $urandom_range(31), 1'b1));
    distinct(4, rows_of(14), rows);
    void'(row_stuck(14, rows[0]));
    for (int k = 1; k < 4; k++) stuck_cell(14, rows[k], $urandom_range(31));
    collars[0] = 1'b1;
    collars[10] = 1'b1;
    collars[14] = 1'b1;
    mode[0] = MODE_RAW;
    mode[10] = MODE_REPAIRED;
    mode[14] = MODE_REPAIRED;
    run_groups(collars, mode, PROG_MARCH_CM, amb_march_prog::march_cm(), 1'b0, 1'b0, pass);
    check(!pass, "run 1 with faults passed");
    check(expected[0].overflow && expected[0].io_count[stuck_io0] == 255,
          "run 1: the model does not overflow the row table or saturate the stuck IO of collar 0");
    foreach (collars[c]) begin
      expect_counts(c, "after March C-");
      expect_fail_count(c, "after March C-");
    end
    foreach (ran[c]) if (!collars.exists(c)) expect_counts(c, "after March C-, no faults", 1'b0);
    reg_expect(count_addr(0, 0), expected[0].word(0), '1, VIA_TAP, "collar 0 COUNT_STATUS");
    reg_expect(count_addr(0, COUNT_IO_WORD + stuck_io0 / 4), expected[0].word(
               COUNT_IO_WORD + stuck_io0 / 4), '1, VIA_TAP, "collar 0 count of the stuck IO");
    reg_expect(count_addr(14, COUNT_ROW_WORD), expected[14].word(COUNT_ROW_WORD), '1, VIA_TAP,
               "collar 14 COUNT_ROW 0");

    // Writes are refused and change nothing; collars the build lacks read 0
    reg_write(REG_ERR_STATUS, '1);
    reg_write(count_addr(0, 0), '1);
    check(last_err, "a write to COUNT_STATUS of collar 0 was not answered with an error");
    reg_expect(REG_ERR_STATUS, 32'h1 << ERR_ILLEGAL_WRITE, '1, VIA_APB,
               "ERR_STATUS after a count window write");
    reg_write_ok(REG_ERR_STATUS, '1);
    reg_expect(count_addr(0, 0), expected[0].word(0), '1, VIA_APB,
               "collar 0 COUNT_STATUS after a refused write");
    if (cfg.num_collars < MAX_COLLARS) begin
      reg_expect(count_addr(cfg.num_collars, 0), 0, '1, VIA_APB,
                 "COUNT_STATUS of a collar the build lacks");
      reg_expect(count_addr(MAX_COLLARS - 1, COUNT_IO_WORD), 0, '1, VIA_APB,
                 "COUNT_IO 0 of a collar the build lacks");
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (!ran.exists(c)) begin
        reg_expect(count_addr(c, 0), 0, '1, VIA_APB, $sformatf("collar %0d COUNT_STATUS, idle", c));
        reg_expect(count_addr(c, COUNT_ROW_WORD), 0, '1, VIA_APB,
                   $sformatf("collar %0d COUNT_ROW 0, idle", c));
        reg_expect(count_addr(c, COUNT_IO_WORD), 0, '1, VIA_APB,
                   $sformatf("collar %0d COUNT_IO 0, idle", c));
      end

    // RUN 2
    wait_clk(1100);
    remove(0, stuck0);
    void'(io_stuck(1, $urandom_range(75), 1'b1));
    saturate = new("eight reads per element");
    saturate.add(ORDER_EITHER, "w0");
    for (int k = 0; k < 5; k++) saturate.add(ORDER_UP, "r0,r0,r0,r0,r0,r0,r0,r0");
    saturate.add(ORDER_UP, "h0");
    load_model_program(0, 0, saturate);
    run_param.hammer_count = 4;
    collars.delete();
    mode.delete();
    collars[0] = 1'b1;
    collars[1] = 1'b1;
    collars[14] = 1'b1;
    mode[0] = MODE_RAW;
    mode[1] = MODE_RAW;
    mode[14] = MODE_REPAIRED;
    check_start = 1'b1;
    run_groups(collars, mode, PROG_USER0, saturate, 1'b0, 1'b0, pass);
    check_start = 1'b0;
    check(expected[0].row.size() < COUNT_ROWS && !expected[0].overflow,
          "run 2: the model fills the row table of collar 0");
    check(expected[1].untracked == 16'hFFFF, "run 2: the model does not saturate collar 1");
    begin
      bit saturated = 1'b0;
      foreach (expected[0].row_count[k]) if (expected[0].row_count[k] == 255) saturated = 1'b1;
      check(saturated, "run 2: the model saturates no row count of collar 0");
    end
    foreach (collars[c]) begin
      expect_counts(c, "after the saturating program");
      expect_fail_count(c, "after the saturating program");
    end
    expect_counts(10, "held from run 1");

    // RUN 3
    wait_clk(1100);
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR rejected");
    run_param.hammer_count = 16;
    pop_gap = 40;
    watch_collar = 14;
    collars.delete();
    mode.delete();
    collars[14] = 1'b1;
    mode[14] = MODE_REPAIRED;
    run_groups(collars, mode, PROG_MARCH_CM, amb_march_prog::march_cm(), 1'b1, 1'b1, pass);
    begin
      amb_march_interp model = interp(14);
      int errors;
      model.run(amb_march_prog::march_cm(), MODE_REPAIRED);
      errors = amb_compare_records("collar 14", model.records, seen[14]);
      check(errors == 0, $sformatf("collar 14: %0d diagnostic records differ from the model (%0d expected, %0d seen)",
                                   errors, model.records.size(), seen[14].size()));
      check(seen[15].size() == 0, $sformatf("collar 15: %0d records without faults", seen[15].size()));
    end
    expect_no_overflow();
    check(saw_full, "run 3: the FIFO was never seen full");
    check(saw_stall, "run 3: collar 14 was never seen stalled");
    check(expected[14].fails > 2 * int'(cfg.fifo_depth), "run 3: too few fails to fill the FIFO");
    expect_counts(14, "after the diagnostic run");
    expect_fail_count(14, "after the diagnostic run");
    expect_counts(15, "after the diagnostic run, no faults", 1'b0);
    expect_counts(0, "held from run 2", 1'b0);

    // ONLINE TEST
    // Two passes over collar 14 meet its faults, and its counts stay as the diagnostic run left
    // them
    reg_write_ok(REG_ONLINE_CTRL, 32'h0004_0004);
    reg_write_ok(REG_ONLINE_MASK_LO, 32'h1 << 14);
    reg_write_ok(REG_ONLINE_MASK_HI, 0);
    command(CMD_ONLINE_START);
    check(!last_err, "ONLINE_START rejected");
    begin
      logic [31:0] state;
      longint unsigned start = env.vif.cycle;
      do begin
        wait_clk(200);
        reg_read(window_addr(14, 40), state);
      end while (state[31:16] < 2 && env.vif.cycle - start < 40000);
      check(state[31:16] >= 2, $sformatf("collar 14: ONLINE_STATE 0x%08h, two passes expected",
                                         state));
      check(state[1], "collar 14: the online test found none of its faults");
      command(CMD_ONLINE_STOP);
      check(!last_err, "ONLINE_STOP rejected");
      start = env.vif.cycle;
      do begin
        wait_clk(16);
        reg_read(REG_STATUS, state);
      end while (state[ST_ONLINE_ACTIVE] && env.vif.cycle - start < 20000);
      check(!state[ST_ONLINE_ACTIVE], "online test still active after ONLINE_STOP");
    end
    expect_counts(14, "after the online test");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_count_test_create(string name);
  case (name)
    "count_march": begin
      amb_test_count_march test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
