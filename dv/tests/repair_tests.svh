import amb_model_pkg::*;

// REPAIR TEST BASE
// Fault maps come from the reference model run over a copy of each collar's arrays taken just
// before the raw run. A claimed repair is checked against the map cell by cell: no cell that
// still carries data (a data IO of a main row not replaced, or of a spare row in use) may be
// faulty, and every failing word of a WORD collar must be in the CAM.
typedef struct {
  bit valid;
  bit repairable;
  bit overflow;
  int unsigned rows_used;
  int unsigned cols_used;
  int unsigned words_used;
  amb_repair_t state;
} amb_result_t;

class amb_repair_test_base extends amb_test_base;
  amb_chain_map map;
  amb_fault_array main_start[];
  amb_fault_array spare_start[];
  amb_word_t fault_rows[][int unsigned];  // physical row (spare rows after the main rows) to IOs
  int unsigned fault_words[][$];  // WORD collars: failing words in first-fail order
  int unsigned fail_ops[];  // failing read operations the model predicts
  amb_repair_map maps[];  // the same fails as a repair map
  longint unsigned ready_cycles;  // rst_n release to every functional ready, last power-up

  // ARRAYS
  function amb_fault_array main_array(int unsigned c);
    amb_fault_array array = sram_get(c, 1'b0);
    if (array == null) error($sformatf("no SRAM model registered for collar %0d", c));
    return array;
  endfunction

  function amb_fault_array spare_array(int unsigned c);
    return sram_get(c, 1'b1);
  endfunction

  function void snapshot();
    main_start = new[cfg.num_collars];
    spare_start = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array spare = spare_array(c);
      main_start[c] = main_array(c).clone();
      spare_start[c] = spare != null ? spare.clone() : null;
    end
  endfunction

  function amb_march_interp interp(int unsigned c);
    amb_march_interp model = new(cfg.shape[c], c, main_start[c], spare_start[c]);
    return model;
  endfunction

  function bit random_bit();
    bit value;
    value = $urandom_range(1, 0) != 0;
    return value;
  endfunction

  // FAULTS
  // Physical cell (main row, IO) of collar c, stuck at a random value
  function void stuck_cell(int unsigned c, int unsigned row, int unsigned io);
    amb_fault_array array = main_array(c);
    amb_fault_stuck fault;
    fault = new(row * array.mux + $urandom_range(array.mux - 1), io, random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s (row %0d)", c, fault.describe(), row));
  endfunction

  function void stuck_word(int unsigned c, int unsigned word);
    amb_fault_array array = main_array(c);
    amb_fault_stuck fault;
    fault = new(word, $urandom_range(int'(cfg.shape[c].data_bits) - 1), random_bit());
    array.inject(fault);
  endfunction

  function void bad_row(int unsigned c, int unsigned row);
    amb_fault_array array = main_array(c);
    amb_fault_row_stuck fault;
    fault = new(row, array.mux, array.io_w);
    array.inject(fault);
    info($sformatf("collar %0d: %s", c, fault.describe()));
  endfunction

  function void bad_io(int unsigned c, int unsigned io);
    amb_fault_array array = main_array(c);
    amb_fault_io_stuck fault;
    fault = new(io, random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s", c, fault.describe()));
  endfunction

  function void spare_cell(int unsigned c, int unsigned spare_row, int unsigned io);
    amb_fault_array array = spare_array(c);
    amb_fault_stuck fault;
    if (array == null) begin
      error($sformatf("collar %0d has no spare-row macro", c));
      return;
    end
    fault = new(spare_row * array.mux + $urandom_range(array.mux - 1), io, random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: spare row %0d %s", c, spare_row, fault.describe()));
  endfunction

  // Coupling pair in neighbour columns across a column-mux boundary of one main row
  function void straddle(int unsigned c, amb_cf_kind_e kind);
    amb_fault_array array = main_array(c);
    amb_fault_coupling fault;
    int unsigned row = $urandom_range(array.rows() - 1);
    int unsigned column = $urandom_range(int'(cfg.shape[c].data_bits) - 2) * array.mux +
        array.mux - 1;
    fault = new(kind, array.word_of(row, column), array.bit_of(column),
                array.word_of(row, column + 1), array.bit_of(column + 1), random_bit(),
                random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s (columns %0d and %0d of row %0d)", c, fault.describe(), column,
                   column + 1, row));
  endfunction

  function int unsigned rows_of(int unsigned c);
    return shape_rows(cfg.shape[c]);
  endfunction

  // COLLARS OF THE BUILD
  // Kind of a collar as far as repair goes: which spares it has, its scheme, port, latency and
  // row scramble
  function string repair_kind(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    return $sformatf("%0d%0d%0d %s %s %0d %0d", s.spare_rows != 0, s.spare_cols != 0,
                     s.spare_words != 0, s.bira.name(), s.port.name(), s.read_lat,
                     s.scramble_bits != 0);
  endfunction

  // The first collar of every kind that has spares, at most limit of them: first one of each
  // combination of spare rows, spare IOs and spare words, then the other kinds, in collar order
  function void collars_by_kind(int unsigned limit, output int unsigned list[$]);
    bit seen[string];
    bit taken[int unsigned];
    list.delete();
    for (int pass = 0; pass < 2; pass++)
      for (int unsigned c = 0; c < int'(cfg.num_collars) && list.size() < limit; c++) begin
        string kind = repair_kind(c);
        if (pass == 0) kind = kind.substr(0, 2);
        if (shape_entries(cfg.shape[c]) == 0 || seen.exists(kind) || taken.exists(c)) continue;
        seen[kind] = 1'b1;
        seen[repair_kind(c)] = 1'b1;
        taken[c] = 1'b1;
        list.push_back(c);
      end
    list.sort();
  endfunction

  // Collar with spare rows and spare IOs and the fewest of them, the lowest number on a tie;
  // -1 when the build has none
  function int fewest_row_col_spares();
    int best = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (s.spare_rows == 0 || s.spare_cols == 0) continue;
      if (best < 0 || int'(s.spare_rows) * int'(s.spare_cols) <
                      int'(cfg.shape[best].spare_rows) * int'(cfg.shape[best].spare_cols))
        best = c;
    end
    return best;
  endfunction

  // A repairable mix for the collar's spares: a bad row while it has a spare row, a bad data IO
  // while it has a spare IO, then up to two stuck cells in rows of their own and, except on deep
  // collars, a coupling pair across a mux boundary while spares are left for them. Every fault then has a spare line of
  // its own, so the map is repairable. WORD collars get up to five failing words.
  function void repairable_faults(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    int unsigned rows[$];
    int unsigned left = int'(s.spare_rows) + int'(s.spare_cols);
    int io = -1;
    int unsigned cells;
    if (s.spare_words != 0) begin
      int unsigned words[$];
      distinct(s.spare_words < 5 ? s.spare_words : 5, s.words, words);
      foreach (words[k]) stuck_word(c, words[k]);
      info($sformatf("collar %0d: %0d failing words", c, words.size()));
      return;
    end
    distinct(3, rows_of(c), rows);
    if (s.spare_rows != 0) begin
      bad_row(c, rows[0]);
      left--;
    end
    if (s.spare_cols != 0) begin
      io = $urandom_range(int'(s.data_bits) - 1);
      bad_io(c, io);
      left--;
    end
    cells = left < 2 ? left : 2;
    for (int unsigned k = 0; k < cells; k++) begin
      int unsigned cell_io;
      do cell_io = $urandom_range(shape_io_w(s) - 1); while (int'(cell_io) == io);
      stuck_cell(c, rows[1+k], cell_io);
    end
    // The checkerboard of deep collars is not meant for coupling faults
    if (s.mux > 1 && left > cells && !deep(c))
      straddle(c, amb_cf_kind_e'(c % 2 == 0 ? CF_IDEMPOTENT : CF_INVERSION));
  endfunction

  // Most cycles a power-up load may take: the specification's limit on the default build, and
  // only a hang limit on the others, whose loads are measured
  function longint unsigned load_limit();
    return build == BUILD_DEFAULT ? 4096 : 65536;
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

  // REGISTERS
  function logic [15:0] window(int unsigned c, int unsigned r);
    return REG_COLLAR_WINDOW + 16'(256 * c + 4 * r);
  endfunction

  task automatic read_result(int unsigned c, output amb_result_t result);
    logic [31:0] word;
    reg_read(window(c, 5), word);
    result.valid = word[0];
    result.repairable = word[1];
    result.overflow = word[2];
    result.rows_used = word[6:4];
    result.cols_used = word[10:8];
    result.words_used = word[15:12];
    result.state = '0;
    for (int k = 0; k < 4; k++) begin
      reg_read(window(c, 8 + k), word);
      result.state.row_valid[k] = word[31];
      result.state.row[k] = word[15:0];
      reg_read(window(c, 12 + k), word);
      result.state.col_valid[k] = word[31];
      result.state.col[k] = word[7:0];
    end
    for (int k = 0; k < 8; k++) begin
      reg_read(window(c, 16 + k), word);
      result.state.word_valid[k] = word[31];
      result.state.word[k] = word[15:0];
    end
  endtask

  // Active state as the window shows it, with the raw words
  task automatic read_active(int unsigned c, output amb_repair_t state, output bit [31:0] words[16],
                             output bit [31:0] valid_word);
    logic [31:0] word;
    state = '0;
    reg_read(window(c, 6), word);
    valid_word = word;
    for (int k = 0; k < 16; k++) begin
      reg_read(window(c, 24 + k), word);
      words[k] = word;
    end
    for (int k = 0; k < 4; k++) begin
      state.row_valid[k] = words[k][31];
      state.row[k] = words[k][15:0];
      state.col_valid[k] = words[4+k][31];
      state.col[k] = words[4+k][7:0];
    end
    for (int k = 0; k < 8; k++) begin
      state.word_valid[k] = words[8+k][31];
      state.word[k] = words[8+k][15:0];
    end
  endtask

  // Window ACTIVE words against a state. With exact, entries without their valid bit must read
  // 0 as well (after a load, which pushes zeros for unused spares); otherwise only the valid
  // entries and the valid bits are compared.
  task automatic expect_active(int unsigned c, amb_repair_t expected, bit exact, string what);
    amb_repair_t seen;
    bit [31:0] words[16];
    bit [31:0] valid_word;
    bit [31:0] rows[4];
    bit [31:0] cols[4];
    bit [31:0] cam[8];
    bit same = 1'b1;
    read_active(c, seen, words, valid_word);
    amb_state_words(expected, rows, cols, cam);
    for (int k = 0; k < 16; k++) begin
      bit [31:0] want = k < 4 ? rows[k] : (k < 8 ? cols[k-4] : cam[k-8]);
      if (exact || want[31]) begin
        if (words[k] != want) same = 1'b0;
      end else if (words[k][31]) begin
        same = 1'b0;
      end
    end
    check(same, $sformatf("collar %0d %s: ACTIVE words%s, expected%s", c, what,
                          amb_state_text(seen), amb_state_text(expected)));
    check(valid_word[15:0] == {expected.word_valid, expected.col_valid, expected.row_valid},
          $sformatf("collar %0d %s: REPAIR_ACTIVE 0x%04h, expected 0x%04h", c, what,
                    valid_word[15:0],
                    {expected.word_valid, expected.col_valid, expected.row_valid}));
  endtask

  task automatic wait_fuse_idle(longint unsigned max_cycles, string what);
    logic [31:0] value;
    longint unsigned start = env.vif.cycle;
    forever begin
      reg_read(REG_FUSE_STATUS, value);
      if (!value[2]) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("%s: fuse controller busy after %0d cycles (FUSE_STATUS 0x%08h)", what,
                        max_cycles, value));
        break;
      end
      wait_clk(16);
    end
  endtask

  task automatic expect_fuse(amb_fuse_state_e state, amb_fuse_err_e err, int records,
                             string what);
    logic [31:0] value;
    reg_read(REG_FUSE_STATUS, value);
    check(value[1:0] == state && !value[2] && value[7:4] == err &&
          (records < 0 || value[25:16] == records), $sformatf(
          "%s: FUSE_STATUS 0x%08h, expected state %s, error %0d, %0d records", what, value,
          state.name(), err, records));
    reg_read(REG_STATUS, value);
    check(value[9:8] == state && !value[10], $sformatf(
          "%s: STATUS 0x%08h, expected FUSE_STATE %0d and FUSE_BUSY 0", what, value, state));
  endtask

  task automatic expect_int(int unsigned bit_index, bit value, string what);
    logic [31:0] status;
    reg_read(REG_INT_STATUS, status);
    check(status[bit_index] == value, $sformatf("%s: INT_STATUS 0x%02h, bit %0d should be %0d",
                                                what, status, bit_index, value));
  endtask

  // RESETS
  // Both resets low from time 0; the TAP released first, then the core at a falling edge.
  // Counts the cycles from the rst_n release to every functional ready high.
  task automatic release_and_measure(longint unsigned limit);
    longint unsigned release_cycle;
    bit all_ready;
    env.release_core();
    release_cycle = env.vif.cycle;
    all_ready = 1'b0;
    while (!all_ready) begin
      @(negedge env.vif.clk);
      #1;
      all_ready = 1'b1;
      foreach (env.func[c])
        if (env.vif.func_rsp[c].rd_ready !== 1'b1 || env.vif.func_rsp[c].wr_ready !== 1'b1)
          all_ready = 1'b0;
      if (env.vif.cycle - release_cycle > limit + 5000) break;
    end
    ready_cycles = env.vif.cycle - release_cycle;
    check(all_ready, $sformatf("functional ready not high %0d cycles after rst_n rose",
                               limit + 5000));
    check(ready_cycles <= limit, $sformatf("functional ready %0d cycles after rst_n rose, limit %0d",
                                           ready_cycles, limit));
  endtask

  task automatic power_up_measure(longint unsigned limit);
    env.vif.keyon_req = 1'b0;
    env.vif.tms = 1'b1;
    wait_clk(4);
    @(negedge env.vif.tck);
    #1000;
    env.vif.trst_n = 1'b1;
    env.tap.note_reset();
    wait_clk(3);
    release_and_measure(limit);
  endtask

  task automatic core_reset_measure(longint unsigned limit, int unsigned low_cycles = 5);
    @(negedge env.vif.clk);
    #100;
    env.vif.rst_n = 1'b0;
    wait_clk(low_cycles);
    release_and_measure(limit);
  endtask

  // RUNS
  // A March C- pass over a collar deeper than DEEP_WORDS is some 650,000 cycles on the
  // 65,536-word shape, so runs whose groups hold such a collar use the 4N checkerboard instead.
  // It writes and reads both values in every cell, so it finds every stuck cell, row and IO the
  // repair tests place, in a third of the time, and the model's fault map follows the same program.
  localparam int unsigned DEEP_WORDS = 16384;
  logic [PROG_ID_W-1:0] raw_prog = PROG_MARCH_CM;  // program of the last raw run

  function bit deep(int unsigned c);
    return cfg.shape[c].words > DEEP_WORDS;
  endfunction

  task automatic set_only_groups(logic [MAX_GROUPS-1:0] mask, amb_mode_e mode,
                                 logic [PROG_ID_W-1:0] prog = PROG_MARCH_CM);
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) set_group(g, mask[g], prog, mode);
  endtask

  function logic [MAX_GROUPS-1:0] groups_of(int unsigned collars[$]);
    logic [MAX_GROUPS-1:0] mask = '0;
    foreach (collars[k]) mask[cfg.shape[collars[k]].group] = 1'b1;
    return mask;
  endfunction

  // March C- (the checkerboard where a group holds a deep collar) on the groups of the collars,
  // then the FIFO is cleared. Returns STATUS.PASS.
  task automatic march(int unsigned collars[$], amb_mode_e mode, output bit pass);
    logic [MAX_GROUPS-1:0] groups = groups_of(collars);
    logic [PROG_ID_W-1:0] prog = PROG_MARCH_CM;
    longint unsigned words = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (groups[cfg.shape[c].group]) begin
        words += shape_raw_words(cfg.shape[c]);
        if (deep(c)) prog = PROG_CHECKER;
      end
    if (mode == MODE_RAW) raw_prog = prog;
    set_only_groups(groups, mode, prog);
    snapshot();
    run_and_wait(20 * words + 20000, pass);
    wait_clk(1100);
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR after a run rejected");
  endtask

  // Fault map of collar c from the model's run of the last raw program
  function void model_map(int unsigned c);
    amb_march_interp model = interp(c);
    model.run(amb_march_prog::builtin(raw_prog), MODE_RAW);
    fault_rows[c].delete();
    fault_words[c].delete();
    fail_ops[c] = model.records.size();
    maps[c] = new(cfg.shape[c]);
    foreach (model.records[k]) begin
      int unsigned addr = model.records[k].addr;
      int unsigned row = model.phys_row(addr);
      amb_word_t bits = model.records[k].fail_bits;
      bit known = 1'b0;
      maps[c].add_fail(addr, bits);
      fault_rows[c][row] = (fault_rows[c].exists(row) ? fault_rows[c][row] : '0) | bits;
      foreach (fault_words[c][j]) if (fault_words[c][j] == addr) known = 1'b1;
      if (!known) fault_words[c].push_back(addr);
    end
  endfunction

  function void model_maps();
    fault_rows = new[cfg.num_collars];
    fault_words = new[cfg.num_collars];
    fail_ops = new[cfg.num_collars];
    maps = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) model_map(c);
  endfunction

  // IOs that carry data bits under a repair: the first W IOs not listed in the column entries
  function amb_word_t data_ios(int unsigned c, amb_repair_t state);
    amb_word_t ios = '0;
    int unsigned taken = 0;
    for (int unsigned io = 0; io < shape_io_w(cfg.shape[c]) && taken < cfg.shape[c].data_bits;
         io++) begin
      bit listed = 1'b0;
      for (int k = 0; k < int'(cfg.shape[c].spare_cols); k++)
        if (state.col_valid[k] && state.col[k] == io) listed = 1'b1;
      if (!listed) begin
        ios[io] = 1'b1;
        taken++;
      end
    end
    return ios;
  endfunction

  // Cells of the map left carrying data under a repair; 0 when the repair covers the map
  function int unsigned uncovered(int unsigned c, amb_repair_t state, output string report);
    amb_shape_t s = cfg.shape[c];
    amb_word_t ios = data_ios(c, state);
    int unsigned main_rows = shape_rows(s);
    int unsigned count = 0;
    report = "";
    if (s.bira == BIRA_WORD) begin
      foreach (fault_words[c][j]) begin
        bit in_cam = 1'b0;
        for (int k = 0; k < int'(s.spare_words); k++)
          if (state.word_valid[k] && state.word[k] == fault_words[c][j]) in_cam = 1'b1;
        if (!in_cam) begin
          count++;
          report = {report, $sformatf(" word %0d", fault_words[c][j])};
        end
      end
      return count;
    end
    foreach (fault_rows[c][row]) begin
      bit in_use;
      if (row < main_rows) begin
        in_use = 1'b1;
        for (int k = 0; k < int'(s.spare_rows); k++)
          if (state.row_valid[k] && state.row[k] == row) in_use = 1'b0;
      end else begin
        in_use = state.row_valid[row-main_rows];
      end
      if (in_use && (fault_rows[c][row] & ios) != 0) begin
        count++;
        report = {report, $sformatf(" row %0d IOs %0h", row, fault_rows[c][row] & ios)};
      end
    end
    // Two spare rows for one main row, or a spare word for the same address twice, would hide a
    // spare of the map's own count
    for (int k = 0; k < int'(s.spare_rows); k++)
      if (state.row_valid[k] && state.row[k] >= main_rows) begin
        count++;
        report = {report, $sformatf(" row entry %0d names row %0d", k, state.row[k])};
      end
    return count;
  endfunction

  // Analysis result against the map: the counts agree with the entries, the claim covers the
  // map, and the expectation holds (1 repairable, 0 not repairable, -1 either)
  task automatic check_result(int unsigned c, int expect_repairable, output amb_result_t result);
    string report;
    int unsigned missed;
    logic [31:0] status;
    bit spare_used;
    read_result(c, result);
    check(result.valid, $sformatf("collar %0d: no analysis result after a raw run", c));
    reg_expect(window(c, 1), fail_ops[c], '1, VIA_APB, $sformatf("collar %0d FAIL_COUNT", c));
    check(result.rows_used == $countones(result.state.row_valid) &&
          result.cols_used == $countones(result.state.col_valid) &&
          result.words_used == $countones(result.state.word_valid), $sformatf(
          "collar %0d: REPAIR_RESULT counts %0d/%0d/%0d do not match its entries%s", c,
          result.rows_used, result.cols_used, result.words_used, amb_state_text(result.state)));
    if (result.repairable) begin
      string problems[$];
      bit covered = amb_repair_check::covers(maps[c], result.state, problems);
      missed = uncovered(c, result.state, report);
      foreach (problems[k]) report = {report, " ", problems[k], ";"};
      check(covered && missed == 0, $sformatf("collar %0d: claimed repair%s does not cover the map:%s",
                                   c, amb_state_text(result.state), report));
      check(!result.overflow, $sformatf("collar %0d: repairable with table overflow", c));
    end
    begin
      amb_repair_t any;
      bit possible = amb_repair_alloc::allocate(maps[c], any);
      if (expect_repairable >= 0)
        check(possible == expect_repairable[0], $sformatf(
              "collar %0d: the exhaustive allocator says %srepairable, the test expects %srepairable (%s)",
              c, possible ? "" : "not ", expect_repairable != 0 ? "" : "not ", maps[c].describe()));
      if (!possible)
        check(!result.repairable, $sformatf("collar %0d: repair claimed where the exhaustive allocator finds none", c));
    end
    if (expect_repairable >= 0)
      check(result.repairable == expect_repairable[0], $sformatf(
            "collar %0d: analysis says %srepairable, expected %srepairable (%0d faulty rows, %0d words)",
            c, result.repairable ? "" : "not ", expect_repairable != 0 ? "" : "not ",
            fault_rows[c].size(), fault_words[c].size()));
    spare_used = amb_fuse_image::used_entries(result.state) != 0;
    reg_read(REG_COLLAR_STATUS + 16'(4 * c), status);
    check(status[2] == (result.valid && result.repairable && spare_used) &&
          status[3] == (result.valid && !result.repairable), $sformatf(
          "collar %0d: COLLAR_STATUS 0x%0h, repair needed %0d and not repairable %0d expected",
          c, status, result.valid && result.repairable && spare_used,
          result.valid && !result.repairable));
    begin
      string verdict = "repairable";
      if (!result.repairable) verdict = "not repairable";
      info($sformatf("collar %0d: %0d failing reads, %0d faulty rows, result %s%s", c,
                     fail_ops[c], fault_rows[c].size(), verdict, amb_state_text(result.state)));
    end
  endtask

  task automatic repair_apply();
    command(CMD_REPAIR_APPLY);
    check(!last_err, "REPAIR_APPLY rejected");
    wait_fuse_idle(20000, "REPAIR_APPLY");
  endtask

  // FUNCTIONAL TRAFFIC ON REPAIRED COLLARS
  // Logical addresses of main physical row r
  function void row_addresses(int unsigned c, int unsigned row, output int unsigned addrs[$]);
    amb_march_interp model = new(cfg.shape[c], c, main_array(c), spare_array(c));
    addrs.delete();
    for (int unsigned lr = 0; lr < rows_of(c); lr++)
      if (model.scramble_row(lr) == row)
        for (int unsigned m = 0; m < cfg.shape[c].mux; m++) addrs.push_back(lr * cfg.shape[c].mux + m);
  endfunction

  // Random traffic, then writes and reads of every word the repair moves, then a read of every
  // word written. The macro accesses are logged meanwhile: none may reach a replaced main row or
  // a word held in the CAM.
  task automatic traffic_check(int unsigned collars[$], amb_repair_t states[]);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      amb_fault_array spare = spare_array(c);
      env.func[c].forget();
      main_array(c).access_log.delete();
      main_array(c).access_log_on = 1'b1;
      if (spare != null) spare.reads = 0;
      env.func[c].addr_lo = 0;
      env.func[c].addr_hi = env.func[c].words - 1;
      env.func[c].util_pct = 90;
    end
    wait_clk(3000);
    foreach (collars[k]) env.func[collars[k]].stop(5000);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      amb_repair_t st = states[c];
      for (int j = 0; j < int'(cfg.shape[c].spare_rows); j++) begin
        int unsigned addrs[$];
        if (!st.row_valid[j]) continue;
        row_addresses(c, st.row[j], addrs);
        foreach (addrs[a]) env.func[c].push_write(addrs[a], {5{$urandom}});
        foreach (addrs[a]) env.func[c].push_read(addrs[a]);
      end
      for (int j = 0; j < int'(cfg.shape[c].spare_words); j++) begin
        if (!st.word_valid[j]) continue;
        env.func[c].push_write(st.word[j], {5{$urandom}});
        env.func[c].push_read(st.word[j]);
        env.func[c].push_write(st.word[j], {5{$urandom}}, 18'h5);
        env.func[c].push_read(st.word[j]);
      end
      for (int unsigned a = 0; a < env.func[c].words; a++)
        if (env.func[c].mem_known.exists(a)) env.func[c].push_read(a);
    end
    foreach (collars[k]) env.func[collars[k]].wait_idle(400000);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      amb_repair_t st = states[c];
      amb_fault_array main = main_array(c);
      amb_fault_array spare = spare_array(c);
      bit barred[int unsigned];  // 1 for a CAM word, 0 for a word of a replaced row
      int unsigned row_hits[2] = '{0, 0};  // reads, writes
      int unsigned cam_hits[2] = '{0, 0};
      for (int j = 0; j < int'(cfg.shape[c].spare_rows); j++)
        if (st.row_valid[j])
          for (int unsigned m = 0; m < cfg.shape[c].mux; m++) barred[st.row[j] * cfg.shape[c].mux + m] = 1'b0;
      for (int j = 0; j < int'(cfg.shape[c].spare_words); j++)
        if (st.word_valid[j]) begin
          amb_online_model mapping = new(cfg.shape[c], c);
          barred[mapping.phys_word(st.word[j])] = 1'b1;
        end
      foreach (main.access_log[i]) begin
        int unsigned word = main.access_log[i].word;
        if (!barred.exists(word)) continue;
        if (barred[word]) cam_hits[main.access_log[i].write]++;
        else row_hits[main.access_log[i].write]++;
      end
      main.access_log_on = 1'b0;
      main.access_log.delete();
      check(row_hits[0] + row_hits[1] == 0, $sformatf(
            "collar %0d: %0d reads and %0d writes reached a replaced row at the main macro", c,
            row_hits[0], row_hits[1]));
      check(cam_hits[0] + cam_hits[1] == 0, $sformatf(
            "collar %0d: %0d reads and %0d writes of CAM words reached the main macro", c,
            cam_hits[0], cam_hits[1]));
      if (st.row_valid != 0 && spare != null)
        check(spare.reads != 0, $sformatf("collar %0d: a spare row is in use and never read", c));
      check(env.func[c].checked_known > 20, $sformatf(
            "collar %0d: only %0d reads of known data", c, env.func[c].checked_known));
    end
  endtask

  // Repaired-mode March C- (or checkerboard) on the collars must pass where the repair holds
  task automatic retest(int unsigned collars[$], bit expect_fail[int unsigned]);
    bit pass;
    march(collars, MODE_REPAIRED, pass);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      bit fail = expect_fail.exists(c) && expect_fail[c];
      reg_expect(REG_COLLAR_STATUS + 16'(4 * c), {30'd0, fail, 1'b1}, 32'h3, VIA_APB,
                 $sformatf("COLLAR_STATUS %0d after the repaired-mode retest", c));
    end
  endtask

  function void image_states(bit [31:0] image[$], output amb_repair_t states[]);
    bit [31:0] fuse[];
    amb_fuse_err_e err;
    int unsigned records;
    fuse = new[FUSE_WORDS];
    foreach (image[w]) fuse[w] = image[w];
    void'(amb_fuse_image::decode(map, fuse, states, err, records));
  endfunction
endclass

// REPAIR OF MIXED FAULTS
// Raw March C- with a bad row, a bad IO, stuck cells and a coupling pair across a mux boundary,
// as each collar's spares allow, on the first collar of every repair kind of the build (spares,
// scheme, port, latency, scramble); WORD collars get five failing words. Each result of the
// run's groups is checked against the model's fault map, applied, and the faulty collars pass a
// repaired-mode March C- and serve functional traffic without error. On the 65,536-word shape
// the raw run and the retest are whole checkerboard passes (see DEEP_WORDS), about 520,000
// cycles together.
class amb_test_repair_apply_retest extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$];
    int unsigned ran[$];
    logic [MAX_GROUPS-1:0] groups;
    amb_result_t results[];
    amb_repair_t states[];
    bit pass;
    bit none[int unsigned];
    collars_by_kind(10, collars);
    if (collars.size() == 0) begin
      error("the build has no collar with spares");
      return;
    end
    foreach (collars[k]) repairable_faults(collars[k]);
    groups = groups_of(collars);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (groups[cfg.shape[c].group] && shape_entries(cfg.shape[c]) != 0) ran.push_back(c);

    march(collars, MODE_RAW, pass);
    check(!pass, "raw run with faults reports pass");
    model_maps();
    results = new[cfg.num_collars];
    states = new[cfg.num_collars];
    foreach (ran[k]) begin
      int unsigned c = ran[k];
      bit faulty = 0;
      foreach (collars[j]) if (collars[j] == c) faulty = 1'b1;
      check_result(c, 1, results[c]);
      if (!faulty)
        check(amb_fuse_image::used_entries(results[c].state) == 0,
              $sformatf("collar %0d: fault-free collar allocated spares", c));
      states[c] = results[c].state;
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      logic [31:0] status;
      if (groups[cfg.shape[c].group]) continue;
      reg_read(REG_COLLAR_STATUS + 16'(4 * c), status);
      check(status[3:2] == 0, $sformatf("collar %0d outside the run: COLLAR_STATUS 0x%0h", c, status));
    end

    repair_apply();
    foreach (ran[k]) expect_active(ran[k], states[ran[k]], 1'b0, "after REPAIR_APPLY");
    retest(collars, none);
    traffic_check(collars, states);
  endtask
endclass

// DR-05: MUST-REPAIR ROW AND A FAULT IN SPARE ROW 0
// Collar 2 keeps a good spare row for its bad row. Collar 7 has one spare row, faulty in two IOs
// against one spare column, so nothing is left and the map is not repairable.
class amb_test_dr05_spare_fault extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$] = '{2, 7};
    int unsigned ios[$];
    amb_result_t results[];
    amb_repair_t states[];
    bit pass;
    bit expect_fail[int unsigned];
    bad_row(2, $urandom_range(rows_of(2) - 1));
    spare_cell(2, 0, $urandom_range(65));
    bad_row(7, $urandom_range(rows_of(7) - 1));
    distinct(2, 33, ios);
    spare_cell(7, 0, ios[0]);
    spare_cell(7, 0, ios[1]);
    march(collars, MODE_RAW, pass);
    model_maps();
    results = new[cfg.num_collars];
    states = new[cfg.num_collars];
    check_result(2, 1, results[2]);
    check_result(7, 0, results[7]);
    check(results[2].rows_used == 1, "collar 2: one spare row for the bad row");
    states[2] = results[2].state;
    states[7] = '0;
    repair_apply();
    expect_active(2, states[2], 1'b0, "after REPAIR_APPLY");
    expect_active(7, states[7], 1'b1, "not repairable, after REPAIR_APPLY");
    expect_fail[7] = 1'b1;
    retest(collars, expect_fail);
    begin
      int unsigned two[$] = '{2};
      traffic_check(two, states);
    end
  endtask
endclass

// DR-14: A WORD-LINE FAULT THROUGH THE SPARE IO
// The collar with spare rows and spare IOs and the fewest of them (R rows, C IOs): a bad row
// fails every IO including the spare IOs, and each of C data IOs fails in R + 1 further rows.
// The bad row has more faulty IOs than C and each of those IOs more faulty rows than R, so the
// only repair is spare row 0 for the bad row and the C IOs taken out, and every spare IO must
// then carry data although it is faulty in the replaced row.
class amb_test_bira_spare_io_row_fault extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$];
    int unsigned rows[$];
    int unsigned ios[$];
    int c = fewest_row_col_spares();
    amb_result_t result;
    amb_repair_t expected = '0;
    amb_repair_t states[];
    int unsigned spare_rows;
    int unsigned spare_cols;
    bit pass;
    bit none[int unsigned];
    if (c < 0) begin
      error("the build has no collar with spare rows and spare IOs");
      return;
    end
    spare_rows = cfg.shape[c].spare_rows;
    spare_cols = cfg.shape[c].spare_cols;
    collars.push_back(c);
    distinct(1 + spare_cols * (spare_rows + 1), rows_of(c), rows);
    distinct(spare_cols, cfg.shape[c].data_bits, ios);
    ios.sort();
    info($sformatf("collar %0d: %0d spare rows and %0d spare IOs", c, spare_rows, spare_cols));
    bad_row(c, rows[0]);
    foreach (ios[j])
      for (int unsigned k = 0; k <= spare_rows; k++)
        stuck_cell(c, rows[1+j*(spare_rows+1)+k], ios[j]);
    march(collars, MODE_RAW, pass);
    model_maps();
    check_result(c, 1, result);
    expected.row_valid[0] = 1'b1;
    expected.row[0] = MAX_ROW_W'(rows[0]);
    foreach (ios[j]) begin
      expected.col_valid[j] = 1'b1;
      expected.col[j] = IO_IDX_W'(ios[j]);
    end
    check(result.state == expected, $sformatf("collar %0d: result%s, the only repair is%s", c,
                                              amb_state_text(result.state),
                                              amb_state_text(expected)));
    repair_apply();
    expect_active(c, result.state, 1'b0, "after REPAIR_APPLY");
    retest(collars, none);
    states = new[cfg.num_collars];
    states[c] = result.state;
    traffic_check(collars, states);
  endtask
endclass

// FAULTS IN SPARE ROWS
// The collar with the most spare rows (the lowest number on a tie) gets faulty spare rows 0, 2,
// ... and as many bad main rows as it has good spare rows; any claimed repair must use the good
// spare rows or take the faulty IOs of a used spare row out. With one spare row and a spare IO,
// the spare row is faulty in one IO and must be used with that IO taken out. Another collar with
// spare rows gets a fault in its last spare row alone: repairable, no spare used, nothing to
// apply (skipped when the build has one collar).
class amb_test_repair_spare_row_fault extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$];
    int unsigned rows[$];
    int most = -1;
    int alone = -1;
    int unsigned faulty_spares = 0;
    amb_result_t results[];
    amb_repair_t states[];
    bit pass;
    bit none[int unsigned];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (s.spare_rows == 0) continue;
      if (s.spare_rows == 1 && s.spare_cols == 0) continue;
      if (most < 0 || s.spare_rows > cfg.shape[most].spare_rows) most = c;
    end
    if (most < 0) begin
      error("the build has no collar with two spare rows or a spare row and a spare IO");
      return;
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars) && alone < 0; c++)
      if (int'(c) != most && cfg.shape[c].spare_rows != 0) alone = c;
    collars.push_back(most);
    begin
      amb_shape_t s = cfg.shape[most];
      int unsigned bad_rows;
      for (int unsigned k = 0; k < s.spare_rows; k += 2) begin
        spare_cell(most, k, $urandom_range(shape_io_w(s) - 1));
        faulty_spares++;
      end
      bad_rows = s.spare_rows == 1 ? 1 : int'(s.spare_rows) - faulty_spares;
      distinct(bad_rows, rows_of(most), rows);
      foreach (rows[k]) bad_row(most, rows[k]);
    end
    if (alone >= 0) begin
      collars.push_back(alone);
      spare_cell(alone, cfg.shape[alone].spare_rows - 1,
                 $urandom_range(shape_io_w(cfg.shape[alone]) - 1));
    end else info("no second collar with spare rows: the lone spare-row fault is skipped");
    march(collars, MODE_RAW, pass);
    check(!pass, "raw run with spare-row faults reports pass");
    model_maps();
    results = new[cfg.num_collars];
    states = new[cfg.num_collars];
    check_result(most, 1, results[most]);
    states[most] = results[most].state;
    if (alone >= 0) begin
      check_result(alone, 1, results[alone]);
      check(amb_fuse_image::used_entries(results[alone].state) == 0, $sformatf(
            "collar %0d: a spare-row fault alone allocates a spare", alone));
      states[alone] = '0;
    end
    repair_apply();
    expect_active(most, states[most], 1'b0, "after REPAIR_APPLY");
    if (alone >= 0) expect_active(alone, states[alone], 1'b1, "after REPAIR_APPLY");
    retest(collars, none);
    traffic_check(collars, states);
  endtask
endclass

// WORD REPAIR THROUGH THE CAM
// Collars 9, 11, 12 and 15 get 8, 5, 8 and 3 failing words, each repaired by CAM entries in
// first-fail order. Collar 13 gets 9 and is not repairable.
class amb_test_repair_word_cam extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$] = '{9, 11, 12, 13, 15};
    int unsigned counts[$] = '{8, 5, 8, 9, 3};
    amb_result_t results[];
    amb_repair_t states[];
    bit pass;
    bit expect_fail[int unsigned];
    int unsigned good[$] = '{9, 11, 12, 15};
    foreach (collars[k]) begin
      int unsigned words[$];
      distinct(counts[k], cfg.shape[collars[k]].words, words);
      foreach (words[j]) stuck_word(collars[k], words[j]);
    end
    march(collars, MODE_RAW, pass);
    model_maps();
    results = new[cfg.num_collars];
    states = new[cfg.num_collars];
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      amb_repair_t expected = '0;
      check_result(c, counts[k] <= 8, results[c]);
      if (counts[k] > 8) begin
        states[c] = '0;
        continue;
      end
      foreach (fault_words[c][j]) begin
        expected.word_valid[j] = 1'b1;
        expected.word[j] = MAX_WORD_ADDR_W'(fault_words[c][j]);
      end
      check(fault_words[c].size() == counts[k] && results[c].state == expected, $sformatf(
            "collar %0d: result%s, the words in first-fail order are%s", c,
            amb_state_text(results[c].state), amb_state_text(expected)));
      states[c] = results[c].state;
    end
    repair_apply();
    foreach (collars[k]) expect_active(collars[k], states[collars[k]], 1'b0, "after REPAIR_APPLY");
    expect_fail[13] = 1'b1;
    retest(collars, expect_fail);
    traffic_check(good, states);
  endtask
endclass

// FUSE LOAD OF A BLANK ARRAY
class amb_test_fuse_blank_load extends amb_repair_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  virtual task run();
    logic [31:0] value;
    // The core leaves reset at the third rising edge after rst_n rises at the latest
    power_up_measure(19);
    info($sformatf("blank load: functional ready %0d cycles after rst_n rose", ready_cycles));
    check(ready_cycles <= 19, $sformatf("ready %0d cycles after rst_n rose, limit 16 + 3",
                                        ready_cycles));
    expect_fuse(FUSE_BLANK, FUSE_ERR_NONE, 0, "blank array");
    reg_read(REG_FUSE_CYCLES, value);
    check(value <= 16, $sformatf("FUSE_CYCLES %0d for a blank array", value));
    expect_int(INT_FUSE_ERR, 1'b0, "blank array");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t empty = '0;
      expect_active(c, empty, 1'b1, "after a blank load");
    end
    // A FUSE_LOAD of the still blank array ends the same way
    command(CMD_FUSE_LOAD);
    check(!last_err, "FUSE_LOAD rejected");
    wait_fuse_idle(5000, "FUSE_LOAD");
    expect_fuse(FUSE_BLANK, FUSE_ERR_NONE, 0, "blank array after FUSE_LOAD");
  endtask
endclass

// FUSE LOAD OF A FULL IMAGE
// Every spare of every collar in use. The load ends applied, the window shows the image exactly,
// and functional traffic reaches neither a replaced row nor a CAM word, with faults placed on
// every replaced row, IO and word. A FUSE_LOAD with a slow array repeats it. The default build's
// load must end within 4,096 cycles; on the other builds its length is measured and reported.
// The chain moves one bit per cycle, so no full load can be shorter than the chain.
class amb_test_fuse_load_applied extends amb_repair_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  virtual task run();
    amb_repair_t states[];
    bit [31:0] image[$];
    logic [31:0] value;
    int unsigned collars[$];
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b1);
    amb_fuse_image::encode(map, states, image);
    env.fuse_burn(image);
    info($sformatf("image of %0d words, chain of %0d bits and %0d entries", image.size(),
                   map.bits, map.num_entries()));
    power_up_measure(load_limit() + 3 + 64);
    info($sformatf("full image: functional ready %0d cycles after rst_n rose", ready_cycles));
    check(ready_cycles <= load_limit() + 3, $sformatf(
          "power-up load of a full image took %0d cycles from rst_n, limit %0d from the core leaving reset",
          ready_cycles, load_limit()));
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, "full image");
    reg_read(REG_FUSE_CYCLES, value);
    begin
      string limit_text = "measured only";
      if (build == BUILD_DEFAULT) limit_text = "limit 4,096";
      info($sformatf({"build %0d: FUSE_CYCLES %0d with every spare in use (%0d-bit chain, %0d ",
                      "records, fuse read latency 4), %s"}, build, value, map.bits,
                     image.size() - 2, limit_text));
    end
    check(value <= load_limit() && value <= ready_cycles, $sformatf("FUSE_CYCLES %0d", value));
    check(value >= map.bits, $sformatf(
          "FUSE_CYCLES %0d is shorter than the %0d-bit chain, which moves one bit per cycle", value,
          map.bits));
    expect_int(INT_FUSE_ERR, 1'b0, "full image");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after the power-up load");

    // Faults on what the image replaces: the spares must hide them
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (amb_fuse_image::used_entries(states[c]) == 0) continue;
      collars.push_back(c);
      for (int k = 0; k < int'(s.spare_rows); k++) if (states[c].row_valid[k]) bad_row(c, states[c].row[k]);
      for (int k = 0; k < int'(s.spare_cols); k++) if (states[c].col_valid[k]) bad_io(c, states[c].col[k]);
      for (int k = 0; k < int'(s.spare_words); k++)
        if (states[c].word_valid[k]) begin
          amb_online_model mapping = new(s, c);
          amb_fault_stuck fault;
          fault = new(mapping.phys_word(states[c].word[k]), $urandom_range(int'(s.data_bits) - 1),
                      random_bit());
          main_array(c).inject(fault);
        end
    end
    traffic_check(collars, states);

    env.fuse_stall(30);
    command(CMD_FUSE_LOAD);
    check(!last_err, "FUSE_LOAD rejected");
    wait_fuse_idle(20000, "FUSE_LOAD");
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, "FUSE_LOAD with a slow array");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after FUSE_LOAD");
    env.fuse_stall(0);
  endtask
endclass

// DR-01: CORRUPT IMAGES
// Each image breaks one rule. The load ends within its budget with ready released, FUSE_STATE
// corrupt, the error code, INT_FUSE_ERR and no repair. A FUSE_LOAD of a corrupt image leaves an
// applied state as it was. A programming cut short by a core reset leaves a blank header.
class amb_test_fuse_corrupt_image extends amb_repair_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  task automatic expect_corrupt(amb_fuse_err_e err, string what);
    logic [31:0] value;
    info($sformatf("%s: functional ready %0d cycles after rst_n rose", what, ready_cycles));
    check(ready_cycles <= 4096 + 3, $sformatf("%s: ready after %0d cycles", what, ready_cycles));
    expect_fuse(FUSE_CORRUPT, err, -1, what);
    expect_int(INT_FUSE_ERR, 1'b1, what);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_FUSE_ERR);
    wait_clk(2);
    check(env.vif.irq === 1'b1, $sformatf("%s: irq low with INT_FUSE_ERR enabled", what));
    reg_write_ok(REG_INT_ENABLE, 32'h0);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t empty = '0;
      expect_active(c, empty, 1'b1, what);
    end
  endtask

  // Image from the states, then a change of word index to value and a fresh CRC when reseal
  task automatic load_case(amb_repair_t states[], int index, bit [31:0] value, bit reseal,
                           int crc_flip, amb_fuse_err_e err, string what);
    bit [31:0] image[$];
    amb_fuse_image::encode(map, states, image);
    if (index >= 0) begin
      void'(image.pop_back());
      image[index] = value;
      if (reseal) amb_fuse_image::seal(image);
      else image.push_back(0);
    end
    if (crc_flip >= 0) image[image.size()-1] ^= 32'h1 << crc_flip;
    env.fuse_blank();
    env.fuse_burn(image);
    core_reset_measure(4096 + 64);
    expect_corrupt(err, what);
  endtask

  virtual task run();
    amb_repair_t states[];
    bit [31:0] image[$];
    bit [31:0] fuse[];
    int unsigned n;
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b0);
    amb_fuse_image::encode(map, states, image);
    n = image.size() - 2;
    check(n >= 4, "the random image has too few records for the cases");
    power_up_measure(19);

    // CRC bit
    load_case(states, -1, 0, 0, $urandom_range(31), FUSE_ERR_CRC, "CRC bit flipped");
    // Header without the magic
    load_case(states, 0, {16'h4D43, 16'(n)}, 1, -1, FUSE_ERR_HEADER, "bad magic");
    // Count above the chain's entries, then above the array
    load_case(states, 0, {FUSE_MAGIC, 16'(map.num_entries() + 1)}, 1, -1, FUSE_ERR_COUNT,
              "count above the chain");
    load_case(states, 0, {FUSE_MAGIC, 16'hFFFF}, 1, -1, FUSE_ERR_COUNT, "count 65535");
    // Record 2 not above record 1
    load_case(states, 2, image[1], 1, -1, FUSE_ERR_ORDER, "repeated entry index");
    // Entry index past the last entry, in the last record
    load_case(states, n, amb_fuse_image::record(map.num_entries(), 0), 1, -1, FUSE_ERR_RECORD,
              "entry past the chain");
    // Value wider than its entry: set the bit just above the entry's width
    begin
      int unsigned entry = image[1][25:16];
      int unsigned width = map.entries[entry].width;
      load_case(states, 1, image[1] | (32'h1 << width), 1, -1, FUSE_ERR_RECORD,
                "value too wide");
    end
    // Reserved bits of a record
    load_case(states, 1, image[1] | 32'h0400_0000, 1, -1, FUSE_ERR_RECORD, "reserved bit set");

    // FUSE_LOAD of a corrupt image leaves the applied state alone
    env.fuse_blank();
    env.fuse_burn(image);
    core_reset_measure(4096 + 64);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, n, "good image");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "good image");
    begin
      bit [31:0] flip[$];
      flip.push_back(32'h1 << $urandom_range(31));
      env.fuse_burn(flip, n + 1);
      env.fuse_read(fuse);
      if (fuse[n+1] == image[n+1]) begin
        flip[0] = ~image[n+1];
        env.fuse_burn(flip, n + 1);
      end
    end
    command(CMD_FUSE_LOAD);
    check(!last_err, "FUSE_LOAD rejected");
    wait_fuse_idle(5000, "FUSE_LOAD");
    expect_fuse(FUSE_CORRUPT, FUSE_ERR_CRC, -1, "FUSE_LOAD of a corrupt image");
    expect_int(INT_FUSE_ERR, 1'b1, "FUSE_LOAD of a corrupt image");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after FUSE_LOAD of a corrupt image");

    // Programming cut short: the applied state is programmed into a blanked array and the core
    // is reset after the first word is written
    env.fuse_blank();
    amb_fuse_backdoor::log.delete();
    reg_write_ok(REG_INT_STATUS, '1);
    command(CMD_FUSE_PROGRAM);
    check(!last_err, "FUSE_PROGRAM rejected");
    begin
      int unsigned waited = 0;
      bit wrote = 1'b0;
      while (!wrote && waited < 20000) begin
        @(negedge env.vif.clk);
        waited++;
        foreach (amb_fuse_backdoor::log[i]) if (amb_fuse_backdoor::log[i].write) wrote = 1'b1;
      end
      check(wrote, "FUSE_PROGRAM wrote nothing");
    end
    core_reset_measure(4096 + 64);
    env.fuse_read(fuse);
    check(fuse[0] == 0, $sformatf("programming cut short left header 0x%08h", fuse[0]));
    expect_fuse(FUSE_BLANK, FUSE_ERR_NONE, 0, "programming cut short");
    expect_int(INT_FUSE_ERR, 1'b0, "programming cut short");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t empty = '0;
      expect_active(c, empty, 1'b1, "programming cut short");
    end
  endtask
endclass

// RESET IN THE MIDDLE OF A FUSE LOAD
// Core resets at random points of the power-up load of a full image; every load starts again,
// ready stays low until one ends, and the last ends applied with the image in the window.
class amb_test_fuse_reset_mid_load extends amb_repair_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  virtual task run();
    amb_repair_t states[];
    bit [31:0] image[$];
    longint unsigned full;
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b1);
    amb_fuse_image::encode(map, states, image);
    env.fuse_burn(image);
    power_up_measure(4096 + 64);
    full = ready_cycles;
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, "first load");
    for (int trial = 0; trial < 6; trial++) begin
      int unsigned cut = $urandom_range(int'(full) - 4, 2);
      bit early_ready = 1'b0;
      @(negedge env.vif.clk);
      #100;
      env.vif.rst_n = 1'b0;
      wait_clk(3);
      env.release_core();
      for (int unsigned k = 0; k < cut; k++) begin
        @(negedge env.vif.clk);
        #1;
        foreach (env.func[c])
          if (env.vif.func_rsp[c].rd_ready === 1'b1 || env.vif.func_rsp[c].wr_ready === 1'b1)
            early_ready = 1'b1;
      end
      check(!early_ready, $sformatf("reset %0d: functional ready during the load", trial));
      info($sformatf("reset %0d after %0d cycles of the load", trial, cut));
      core_reset_measure(4096 + 64, 1 + trial);
      check(ready_cycles <= 4096 + 3, $sformatf("reset %0d: load took %0d cycles", trial,
                                                ready_cycles));
      expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, $sformatf("load after reset %0d",
                                                                         trial));
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after the interrupted loads");

    // The reset clears the repair state at once, and the load applies only at its end
    begin
      logic [31:0] active_word;
      logic [31:0] status;
      @(negedge env.vif.clk);
      #100;
      env.vif.rst_n = 1'b0;
      wait_clk(3);
      env.release_core();
      reg_read(window(0, 6), active_word);
      reg_read(REG_STATUS, status);
      check(status[9:8] == FUSE_LOADING && status[ST_FUSE_BUSY], $sformatf(
            "STATUS 0x%08h: the load of a full image was over before a window read", status));
      check(active_word == 0, $sformatf(
            "collar 0: REPAIR_ACTIVE 0x%04h during the load after a reset", active_word));
      wait_fuse_idle(20000, "load after the last reset");
      expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, image.size() - 2, "load after the last reset");
      expect_active(0, states[0], 1'b1, "after the last load");
    end
  endtask
endclass

// FUSE IMAGE, CHAIN AND COLLARS ROUND TRIP
// Raw March C- with a repairable fault mix on the first collar of every repair kind of the build
// (at most six), REPAIR_APPLY and FUSE_PROGRAM. The programmed image must decode to the window's
// ACTIVE words, every word must be read blank before it is written, the header written last, and
// after a core reset the load must bring back the same words.
class amb_test_fuse_program_roundtrip extends amb_repair_test_base;
  virtual task run();
    int unsigned collars[$];
    amb_result_t results[];
    amb_repair_t active[];
    amb_repair_t decoded[];
    bit [31:0] fuse[];
    amb_fuse_err_e err;
    int unsigned records;
    int unsigned used = 0;
    amb_fuse_state_e state;
    bit pass;
    map = new(cfg);
    collars_by_kind(6, collars);
    if (collars.size() == 0) begin
      error("the build has no collar with spares");
      return;
    end
    foreach (collars[k]) repairable_faults(collars[k]);
    march(collars, MODE_RAW, pass);
    model_maps();
    results = new[cfg.num_collars];
    active = new[cfg.num_collars];
    foreach (collars[k]) check_result(collars[k], 1, results[collars[k]]);
    repair_apply();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      bit [31:0] words[16];
      bit [31:0] valid_word;
      read_active(c, active[c], words, valid_word);
      used += amb_fuse_image::used_entries(active[c]);
    end

    amb_fuse_backdoor::log.delete();
    reg_write_ok(REG_INT_STATUS, '1);
    command(CMD_FUSE_PROGRAM);
    check(!last_err, "FUSE_PROGRAM rejected");
    wait_fuse_idle(50000, "FUSE_PROGRAM");
    begin
      logic [31:0] value;
      reg_read(REG_FUSE_STATUS, value);
      check(value[1:0] == FUSE_BLANK && value[3] && value[7:4] == FUSE_ERR_NONE &&
            value[25:16] == used, $sformatf(
            "after FUSE_PROGRAM: FUSE_STATUS 0x%08h, expected blank, programmed, %0d records",
            value, used));
    end
    expect_int(INT_FUSE_ERR, 1'b0, "FUSE_PROGRAM");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, active[c], 1'b0, "after FUSE_PROGRAM");

    // The image against the window
    env.fuse_read(fuse);
    state = amb_fuse_image::decode(map, fuse, decoded, err, records);
    check(state == FUSE_APPLIED && records == used, $sformatf(
          "programmed image decodes %s with error %0d and %0d records, %0d entries in use",
          state.name(), err, records, used));
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t masked = active[c];
      // Values of unused entries are not in the image
      for (int k = 0; k < 4; k++) if (!masked.row_valid[k]) masked.row[k] = '0;
      for (int k = 0; k < 4; k++) if (!masked.col_valid[k]) masked.col[k] = '0;
      for (int k = 0; k < 8; k++) if (!masked.word_valid[k]) masked.word[k] = '0;
      check(decoded[c] == masked, $sformatf("collar %0d: image holds%s, ACTIVE words%s", c,
                                            amb_state_text(decoded[c]), amb_state_text(masked)));
      active[c] = masked;
    end
    check_program_log(used + 2);

    // Reset, load, the same words
    core_reset_measure(load_limit() + 64);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, used, "load of the programmed image");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, active[c], 1'b1, "after the reload");
  endtask

  // Each word read before its first write, header written last, every write read back after
  function void check_program_log(int unsigned words);
    bit read_before[int unsigned];
    bit written[int unsigned];
    int last_write = -1;
    int unsigned writes = 0;
    foreach (amb_fuse_backdoor::log[i]) begin
      amb_fuse_txn_t t = amb_fuse_backdoor::log[i];
      if (!t.write) begin
        read_before[t.addr] = 1'b1;
        continue;
      end
      writes++;
      last_write = i;
      check(read_before.exists(t.addr), $sformatf("fuse word %0d written without a blank check",
                                                  t.addr));
      check(t.addr < words, $sformatf("fuse word %0d written, image is %0d words", t.addr, words));
      if (t.addr != 0) check(!written.exists(0), $sformatf(
            "fuse word %0d written after the header", t.addr));
      written[t.addr] = 1'b1;
    end
    check(writes >= words && written.size() == words, $sformatf(
          "programming wrote %0d words (%0d distinct), the image has %0d", writes, written.size(),
          words));
    check(last_write >= 0 && amb_fuse_backdoor::log[last_write].addr == 0,
          "the header is not the last word written");
    // Read back after the write
    foreach (written[addr]) begin
      int last = -1;
      bit read_after = 1'b0;
      foreach (amb_fuse_backdoor::log[i])
        if (amb_fuse_backdoor::log[i].write && amb_fuse_backdoor::log[i].addr == addr) last = i;
      foreach (amb_fuse_backdoor::log[i])
        if (i > last && !amb_fuse_backdoor::log[i].write && amb_fuse_backdoor::log[i].addr == addr)
          read_after = 1'b1;
      check(read_after, $sformatf("fuse word %0d not read back after it was written", addr));
    end
  endfunction
endclass

// PROGRAMMING A NON-BLANK ARRAY
// An applied image is loaded, the array blanked behind the controller's back and one word of the
// image area set: FUSE_PROGRAM stops with FUSE_ERR_NOT_BLANK and writes no header. Programmed
// into a blank array the image round-trips, and programming it again fails the same way and
// leaves the array as it was.
class amb_test_fuse_program_not_blank extends amb_repair_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  virtual task run();
    amb_repair_t states[];
    amb_repair_t decoded[];
    bit [31:0] image[$];
    bit [31:0] fuse[];
    bit [31:0] earlier[];
    amb_fuse_err_e err;
    int unsigned records;
    int unsigned n;
    logic [31:0] value;
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b0);
    amb_fuse_image::encode(map, states, image);
    n = image.size() - 2;
    env.fuse_burn(image);
    power_up_measure(4096 + 64);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, n, "image loaded");

    env.fuse_blank();
    begin
      bit [31:0] set_word[$];
      set_word.push_back(32'h0000_0100);
      env.fuse_burn(set_word, 2);
    end
    command(CMD_FUSE_PROGRAM);
    check(!last_err, "FUSE_PROGRAM rejected");
    wait_fuse_idle(50000, "FUSE_PROGRAM");
    reg_read(REG_FUSE_STATUS, value);
    check(value[7:4] == FUSE_ERR_NOT_BLANK && value[1:0] == FUSE_APPLIED, $sformatf(
          "programming over a set word: FUSE_STATUS 0x%08h, expected error 6, state applied",
          value));
    expect_int(INT_FUSE_ERR, 1'b1, "programming over a set word");
    env.fuse_read(fuse);
    check(fuse[0] == 0, $sformatf("failed programming wrote header 0x%08h", fuse[0]));
    check(fuse[2] == 32'h0000_0100 || fuse[2] == (32'h0000_0100 | image[2]),
          "failed programming changed the set word");

    reg_write_ok(REG_INT_STATUS, '1);
    env.fuse_blank();
    command(CMD_FUSE_PROGRAM);
    check(!last_err, "FUSE_PROGRAM rejected");
    wait_fuse_idle(50000, "FUSE_PROGRAM");
    reg_read(REG_FUSE_STATUS, value);
    check(value[7:4] == FUSE_ERR_NONE && value[3] && value[25:16] == n, $sformatf(
          "programming a blank array: FUSE_STATUS 0x%08h", value));
    env.fuse_read(fuse);
    earlier = fuse;
    for (int unsigned w = 0; w < image.size(); w++)
      check(fuse[w] == image[w], $sformatf("programmed word %0d is 0x%08h, the image has 0x%08h",
                                           w, fuse[w], image[w]));
    for (int unsigned w = image.size(); w < FUSE_WORDS; w++)
      if (fuse[w] != 0) error($sformatf("programming set word %0d past the image", w));

    command(CMD_FUSE_PROGRAM);
    check(!last_err, "FUSE_PROGRAM rejected");
    wait_fuse_idle(50000, "FUSE_PROGRAM");
    reg_read(REG_FUSE_STATUS, value);
    check(value[7:4] == FUSE_ERR_NOT_BLANK, $sformatf(
          "programming over a programmed image: FUSE_STATUS 0x%08h, expected error 6", value));
    expect_int(INT_FUSE_ERR, 1'b1, "programming over a programmed image");
    env.fuse_read(fuse);
    check(fuse == earlier, "failed programming changed the programmed image");

    core_reset_measure(4096 + 64);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, n, "reload");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_active(c, states[c], 1'b1, "after the reload");
    void'(amb_fuse_image::decode(map, earlier, decoded, err, records));
    check(decoded == states, "the programmed image does not decode to the loaded states");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_repair_test_create(string name);
  case (name)
    "repair_apply_retest": begin
      amb_test_repair_apply_retest test = new();
      return test;
    end
    "march_dr05_spare_fault": begin
      amb_test_dr05_spare_fault test = new();
      return test;
    end
    "bira_spare_io_row_fault": begin
      amb_test_bira_spare_io_row_fault test = new();
      return test;
    end
    "repair_spare_row_fault": begin
      amb_test_repair_spare_row_fault test = new();
      return test;
    end
    "repair_word_cam": begin
      amb_test_repair_word_cam test = new();
      return test;
    end
    "fuse_blank_load": begin
      amb_test_fuse_blank_load test = new();
      return test;
    end
    "fuse_load_applied": begin
      amb_test_fuse_load_applied test = new();
      return test;
    end
    "fuse_corrupt_image": begin
      amb_test_fuse_corrupt_image test = new();
      return test;
    end
    "fuse_reset_mid_load": begin
      amb_test_fuse_reset_mid_load test = new();
      return test;
    end
    "fuse_program_roundtrip": begin
      amb_test_fuse_program_roundtrip test = new();
      return test;
    end
    "fuse_program_not_blank": begin
      amb_test_fuse_program_not_blank test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
