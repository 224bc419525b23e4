import amb_model_pkg::*;

// MARCH TEST BASE
// Expected records and detections come from the reference model run over a copy of each
// collar's arrays taken just before the run starts.
class amb_march_test_base extends amb_test_base;
  localparam logic [15:0] FIFO_HEAD_REPEAT = 16'h0824;
  amb_fault_array main_start[];
  amb_fault_array spare_start[];
  amb_fail_t seen[][$];
  longint unsigned run_start_cycle;
  longint unsigned run_end_cycle;
  int unsigned pop_gap = 0;  // cycles the host waits after each pop
  int watch_collar = -1;  // collar whose window STATE is sampled while the run goes on
  amb_run_param_t run_param = '{hammer_count: 16, pause_cycles: 1024, walk_base: 0};
  bit saw_stall;
  bit saw_full;
  int unsigned expected_total;  // records the model predicted in compare_collar calls
  amb_repair_t active_repair[int unsigned];  // repair state the collar steers by, where set

  // ARRAYS
  function amb_fault_array main_array(int unsigned c);
    amb_fault_array array = sram_get(c, 1'b0);
    if (array == null) error($sformatf("no SRAM model registered for collar %0d", c));
    return array;
  endfunction

  function amb_fault_array spare_array(int unsigned c);
    return sram_get(c, 1'b1);
  endfunction

  // Reads and writes at both macros of a collar since time 0
  function longint unsigned macro_accesses(int unsigned c);
    amb_fault_array spare = spare_array(c);
    longint unsigned count = main_array(c).reads + main_array(c).writes;
    if (spare != null) count += spare.reads + spare.writes;
    return count;
  endfunction

  function void snapshot();
    main_start = new[cfg.num_collars];
    spare_start = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array spare;
      main_start[c] = main_array(c).clone();
      spare = spare_array(c);
      spare_start[c] = spare != null ? spare.clone() : null;
    end
  endfunction

  function amb_march_interp interp(int unsigned c);
    amb_march_interp model;
    model = new(cfg.shape[c], c, main_start[c], spare_start[c]);
    model.param = run_param;
    if (active_repair.exists(c)) model.set_repair(active_repair[c]);
    return model;
  endfunction

  // FAULT PLACEMENT
  // Random cells from the seed, each fault on its own words. A random bit goes through a
  // variable, because Verilator does not narrow a cast argument of a constructor.
  function bit random_bit();
    bit value;
    value = $urandom_range(1, 0) != 0;
    return value;
  endfunction

  function int unsigned free_word(amb_fault_array array, ref bit used[int unsigned]);
    int unsigned word;
    do word = $urandom_range(array.words - 1); while (used.exists(word));
    used[word] = 1'b1;
    return word;
  endfunction

  function void add_stuck(amb_fault_array array, ref bit used[int unsigned]);
    amb_fault_stuck fault;
    fault = new(free_word(array, used), $urandom_range(array.io_w - 1), random_bit());
    array.inject(fault);
  endfunction

  function void add_transition(amb_fault_array array, ref bit used[int unsigned]);
    amb_fault_transition fault;
    fault = new(free_word(array, used), $urandom_range(array.io_w - 1), random_bit());
    array.inject(fault);
  endfunction

  function void add_coupling(amb_fault_array array, amb_cf_kind_e kind,
                             ref bit used[int unsigned]);
    amb_fault_coupling fault;
    int unsigned aggressor = free_word(array, used);
    int unsigned victim = free_word(array, used);
    fault = new(kind, aggressor, $urandom_range(array.io_w - 1), victim,
                $urandom_range(array.io_w - 1), random_bit(), random_bit());
    array.inject(fault);
  endfunction

  // Neighbour columns on either side of a column-mux boundary: last mux select of bit b and
  // first mux select of bit b + 1 in the same row
  function void add_straddle(amb_fault_array array, amb_cf_kind_e kind,
                             ref bit used[int unsigned]);
    amb_fault_coupling fault;
    int unsigned row;
    int unsigned column;
    int unsigned aggressor;
    int unsigned victim;
    do begin
      row = $urandom_range(array.rows() - 1);
      column = $urandom_range(array.io_w - 2) * array.mux + array.mux - 1;
      aggressor = array.word_of(row, column);
      victim = array.word_of(row, column + 1);
    end while (used.exists(aggressor) || used.exists(victim));
    used[aggressor] = 1'b1;
    used[victim] = 1'b1;
    fault = new(kind, aggressor, array.bit_of(column), victim, array.bit_of(column + 1),
                random_bit(), random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s (columns %0d and %0d of row %0d)", array.collar,
                   fault.describe(), column, column + 1, row));
  endfunction

  function void add_retention(amb_fault_array array, bit value, longint hold,
                              ref bit used[int unsigned]);
    amb_fault_retention fault;
    fault = new(free_word(array, used), $urandom_range(array.io_w - 1), value, hold);
    array.inject(fault);
  endfunction

  function void add_disturb(amb_fault_array array, int unsigned threshold,
                            ref bit used[int unsigned]);
    amb_fault_read_disturb fault;
    fault = new(free_word(array, used), $urandom_range(array.io_w - 1), threshold);
    array.inject(fault);
  endfunction

  // PROGRAMS AND RUNS
  // HAMMER_COUNT, PAUSE_CYCLES and WALK_BASE from run_param, latched by the next RUN
  task automatic write_run_param(input amb_via_e via = VIA_APB);
    reg_write_ok(REG_HAMMER_COUNT, 32'(run_param.hammer_count), via);
    reg_write_ok(REG_PAUSE_CYCLES, 32'(run_param.pause_cycles), via);
    reg_write_ok(REG_WALK_BASE, 32'(run_param.walk_base), via);
  endtask

  task automatic load_model_program(int unsigned k, int unsigned base, amb_march_prog prog,
                                    amb_via_e via = VIA_APB);
    for (int unsigned e = 0; e < prog.num_elems(); e++) begin
      reg_write_ok(REG_PROG_DESC_LO + 16'(8 * (base + e)), prog.desc_lo(e), via);
      reg_write_ok(REG_PROG_DESC_HI + 16'(8 * (base + e)), prog.desc_hi(e), via);
    end
    reg_write_ok(REG_PROG_TABLE + 16'(4 * k), 32'(base) | (32'(prog.num_elems() - 1) << 8), via);
  endtask

  function logic [MAX_GROUPS-1:0] all_groups();
    return MAX_GROUPS'((1 << cfg.num_groups) - 1);
  endfunction

  function logic [MAX_GROUPS-1:0] groups_of(bit collars[int unsigned]);
    logic [MAX_GROUPS-1:0] mask = '0;
    foreach (collars[c]) mask[cfg.shape[c].group] = 1'b1;
    return mask;
  endfunction

  // Head record, with the first failing repeat from FIFO_HEAD_REPEAT
  task automatic read_head(output amb_head_t head, input amb_via_e via = VIA_APB);
    logic [31:0] info_word;
    logic [31:0] addr_word;
    logic [31:0] repeat_word;
    logic [159:0] bits;
    reg_read(REG_FIFO_HEAD_INFO, info_word, via);
    head.valid = info_word[31];
    head.rec = '0;
    if (!head.valid) return;
    reg_read(REG_FIFO_HEAD_ADDR, addr_word, via);
    reg_read(FIFO_HEAD_REPEAT, repeat_word, via);
    for (int k = 0; k < 5; k++) begin
      logic [31:0] word;
      reg_read(REG_FIFO_HEAD_BITS + 16'(4 * k), word, via);
      bits[32*k+:32] = word;
    end
    head.rec.collar = info_word[5:0];
    head.rec.elem = info_word[12:8];
    head.rec.op = info_word[18:16];
    head.rec.addr = addr_word[16:0];
    head.rec.first_repeat = repeat_word[15:0];
    head.rec.fail_bits = bits[MAX_IO_W-1:0];
  endtask

  // Start a run and pop the FIFO while it runs, until the run is over, the records that trail it
  // have had their 1,024 cycles, and the FIFO is empty
  task automatic run_collect(longint unsigned max_cycles, output bit pass,
                             input amb_via_e via = VIA_APB);
    logic [31:0] status;
    amb_head_t head;
    bit over;
    seen = new[cfg.num_collars];
    snapshot();
    run_start_cycle = env.vif.cycle;
    start_run(via);
    over = 1'b0;
    status = '0;
    saw_stall = 1'b0;
    saw_full = 1'b0;
    forever begin
      if (watch_collar >= 0 && !over) sample_stall(via);
      read_head(head, via);
      if (head.valid) begin
        if (int'(head.rec.collar) < int'(cfg.num_collars)) seen[head.rec.collar].push_back(head.rec);
        else error($sformatf("FIFO record names collar %0d", head.rec.collar));
        fifo_pop(via);
        check(!last_err, "POP of a valid head answered an error");
        if (pop_gap != 0) wait_clk(pop_gap);
        continue;
      end
      if (over && env.vif.cycle > run_end_cycle + 1100) break;
      if (over) begin
        wait_clk(64);
        continue;
      end
      reg_read(REG_STATUS, status, via);
      if (!status[ST_BUSY] && status[ST_DONE]) begin
        over = 1'b1;
        run_end_cycle = env.vif.cycle;
        continue;
      end
      if (env.vif.cycle - run_start_cycle > max_cycles) begin
        error($sformatf("run not done after %0d cycles (STATUS 0x%08h)", max_cycles, status));
        break;
      end
      wait_clk(via == VIA_APB ? 16 : 1);
    end
    pass = status[ST_PASS];
    env.forget_all();
  endtask

  task automatic sample_stall(input amb_via_e via);
    logic [31:0] value;
    reg_read(REG_COLLAR_WINDOW + 16'(256 * watch_collar), value, via);
    if (value[3]) saw_stall = 1'b1;
    reg_read(REG_FIFO_STATUS, value, via);
    if (value[9]) saw_full = 1'b1;
  endtask

  task automatic expect_no_overflow(input amb_via_e via = VIA_APB);
    reg_expect(REG_FIFO_OVERFLOW, 0, '1, via, "FIFO_OVERFLOW");
  endtask

  // COMPARISON
  // Records of every collar against the model, then the detected faults against the model's
  // detection set. Returns the number of records seen.
  function int unsigned compare_collar(int unsigned c, amb_march_prog prog, amb_mode_e mode,
                                       bit dynamic = 1'b0);
    amb_march_interp model;
    amb_march_interp other;
    amb_fail_t uncertain[$];
    amb_fault predicted[$];
    amb_fault missed[$];
    amb_fault observed[$];
    int errors;
    model = interp(c);
    model.run(prog, mode);
    if (dynamic) begin
      // Dynamic faults at an element start depend on whether the element follows the previous
      // one back to back. The turnaround may be 0 to 6 cycles at each boundary, so the gaps
      // that explain the records are searched element by element first.
      int unsigned gaps[$];
      if (fit_gaps(c, prog, mode, gaps)) begin
        string text = "";
        model = interp(c);
        model.boundary_gaps = gaps;
        model.run(prog, mode);
        foreach (gaps[e]) if (e != 0 && gaps[e] == 0) text = {text, $sformatf(" %0d", e)};
        if (text != "") info($sformatf("collar %0d: back to back before elements%s", c, text));
      end else begin
        for (int unsigned gap = 0; gap <= 7; gap++) begin
          other = interp(c);
          other.boundary_gap = gap;
          other.run(prog, mode);
          amb_record_diff(model.records, other.records, uncertain);
        end
      end
    end
    expected_total += model.records.size();
    errors = amb_compare_records($sformatf("collar %0d", c), model.records, seen[c], uncertain);
    check(errors == 0, $sformatf("collar %0d: %0d fail records differ from the model (%0d expected, %0d seen)",
                                 c, errors, model.records.size(), seen[c].size()));
    if (errors != 0) begin
      // Diagnosis: would the records match with row-wise and column-wise order exchanged?
      other = interp(c);
      other.swap_row_column = 1'b1;
      other.run(prog, mode);
      if (amb_compare_records("", other.records, seen[c], uncertain, 1'b1) == 0)
        info($sformatf("collar %0d: the records match the model with row-wise and column-wise order exchanged", c));
    end
    model.predict_detected(prog, mode, predicted, missed);
    model.attribute(prog, mode, seen[c], observed);
    foreach (predicted[k]) begin
      bit found = 1'b0;
      foreach (observed[j]) if (observed[j] == predicted[k]) found = 1'b1;
      check(found, $sformatf("collar %0d: %s predicted detected, not seen", c,
                             predicted[k].describe()));
    end
    foreach (observed[j]) begin
      bit found = 1'b0;
      foreach (predicted[k]) if (observed[j] == predicted[k]) found = 1'b1;
      check(found, $sformatf("collar %0d: %s seen detected, predicted missed", c,
                             observed[j].describe()));
    end
    foreach (missed[k])
      info($sformatf("collar %0d: %s misses %s (model)", c, prog.name, missed[k].describe()));
    if (predicted.size() != 0 || missed.size() != 0)
      info($sformatf("collar %0d: %0d faults detected, %0d missed, %0d records", c,
                     predicted.size(), missed.size(), seen[c].size()));
    return seen[c].size();
  endfunction

  // PORT ACCESS CHECK
  // Every access a collar makes at its main and spare-row macros, in order, against the model's
  // accesses: the physical word, read or write, and for writes the data and the write mask.
  // This checks each address order and background directly, not only where a fault sits.
  function void port_log(int unsigned c, bit on);
    amb_fault_array spare = spare_array(c);
    main_array(c).access_log_on = on;
    main_array(c).access_log.delete();
    if (spare != null) begin
      spare.access_log_on = on;
      spare.access_log.delete();
    end
  endfunction

  function void check_port_log(int unsigned c, amb_march_prog prog, amb_mode_e mode);
    amb_march_interp model = interp(c);
    amb_fault_array main = main_array(c);
    amb_fault_array spare = spare_array(c);
    amb_fault_array::amb_port_access_t observed[$];
    bit observed_spare[$];
    amb_march_interp::amb_access_t expected[$];
    amb_word_t write_mask;
    amb_word_t care;
    bit steered;
    int unsigned m = 0;
    int unsigned k = 0;
    int errors = 0;
    model.log_on = 1'b1;
    model.run(prog, mode);
    steered = model.steering(mode);
    while (m < main.access_log.size() || (spare != null && k < spare.access_log.size())) begin
      if (spare == null || k >= spare.access_log.size() ||
          (m < main.access_log.size() && main.access_log[m].cycle <= spare.access_log[k].cycle)) begin
        observed.push_back(main.access_log[m]);
        observed_spare.push_back(1'b0);
        m++;
      end else begin
        observed.push_back(spare.access_log[k]);
        observed_spare.push_back(1'b1);
        k++;
      end
    end
    // Accesses served by the CAM never reach a macro
    foreach (model.access_log[i]) if (!model.access_log[i].cam) expected.push_back(model.access_log[i]);
    write_mask = mode == MODE_RAW ? main.io_mask() : (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
    // Under an IO shift the value and the mask of a listed IO are not specified
    care = steered ? main.io_mask() & ~model.listed_io_mask : main.io_mask();
    check(observed.size() == expected.size(), $sformatf(
          "collar %0d %s: %0d macro accesses, the model makes %0d", c, prog.name,
          observed.size(), expected.size()));
    for (int unsigned i = 0; i < observed.size() && i < expected.size(); i++) begin
      bit same = observed[i].write == expected[i].write && observed[i].word == expected[i].word &&
          observed_spare[i] == expected[i].in_spare;
      if (same && observed[i].write) begin
        if (steered)
          same = (observed[i].mask & care) == expected[i].io_mask &&
              (observed[i].data & expected[i].io_mask) == expected[i].io_data;
        else
          same = observed[i].mask == write_mask &&
              observed[i].data == (expected[i].data & write_mask);
      end
      if (!same) begin
        errors++;
        if (errors <= 5)
          error($sformatf({"collar %0d %s: access %0d is %s %s word %0d data %0h mask %0h, the ",
                           "model makes %s of address %0d (%s word %0d) data %0h mask %0h"}, c,
                          prog.name, i, observed[i].write ? "write" : "read",
                          observed_spare[i] ? "spare" : "main", observed[i].word,
                          observed[i].data, observed[i].mask,
                          expected[i].write ? "write" : "read", expected[i].addr,
                          expected[i].in_spare ? "spare" : "main", expected[i].word,
                          steered ? expected[i].io_data : expected[i].data & write_mask,
                          steered ? expected[i].io_mask : write_mask));
      end
    end
    check(errors == 0, $sformatf("collar %0d %s: %0d macro accesses differ from the model", c,
                                 prog.name, errors));
  endfunction

  // Records of one element
  function void elem_records(amb_fail_t records[$], int unsigned e, output amb_fail_t out[$]);
    out.delete();
    foreach (records[k]) if (records[k].elem == e) out.push_back(records[k]);
  endfunction

  // Per boundary, a gap of 2 (not back to back) or 0 (back to back), chosen so that each
  // element's records equal the observed ones. Returns 0 when no choice explains an element.
  function bit fit_gaps(int unsigned c, amb_march_prog prog, amb_mode_e mode,
                        output int unsigned gaps[$]);
    bit all_fit = 1'b1;
    gaps.delete();
    for (int unsigned e = 0; e < prog.num_elems(); e++) gaps.push_back(2);
    for (int unsigned e = 0; e < prog.num_elems(); e++) begin
      bit fit = 1'b0;
      amb_fail_t observed[$];
      elem_records(seen[c], e, observed);
      for (int g = 0; g < 2 && !fit; g++) begin
        amb_march_interp model = interp(c);
        amb_fail_t predicted[$];
        if (e == 0 && g != 0) break;
        gaps[e] = g == 0 ? 2 : 0;
        model.boundary_gaps = gaps;
        model.run(prog, mode);
        elem_records(model.records, e, predicted);
        fit = predicted == observed;
      end
      if (!fit) begin
        gaps[e] = 2;
        all_fit = 1'b0;
      end
    end
    return all_fit;
  endfunction

  task automatic expect_collar_status(int unsigned c, bit fail);
    reg_expect(REG_COLLAR_STATUS + 16'(4 * c), {30'd0, fail, 1'b1}, 32'h3, VIA_APB,
               $sformatf("COLLAR_STATUS %0d", c));
  endtask

  function longint unsigned budget_cycles(amb_march_prog prog, amb_mode_e mode,
                                          logic [MAX_GROUPS-1:0] groups);
    amb_sched_model sched = new(cfg);
    bit enable[];
    int unsigned collar_group[];
    amb_march_prog progs[];
    amb_mode_e modes[];
    amb_run_param_t param;
    enable = new[MAX_GROUPS];
    progs = new[MAX_GROUPS];
    modes = new[MAX_GROUPS];
    collar_group = new[MAX_COLLARS];
    for (int g = 0; g < MAX_GROUPS; g++) begin
      enable[g] = groups[g];
      progs[g] = prog;
      modes[g] = mode;
    end
    for (int c = 0; c < MAX_COLLARS; c++) collar_group[c] = cfg.shape[c].group;
    param = run_param;
    return 2 * sched.schedule(enable, collar_group, progs, modes, cfg.toggle_budget, param) +
        20000;
  endfunction
endclass

// MARCH C- WITH FAULTS ON EVERY COLLAR
// Raw mode, so spare rows and spare IOs are tested too. Every collar gets a stuck-at, a
// transition and a coupling fault of a kind that rotates with the collar; collar 0 also gets a
// coupling pair across a column-mux boundary.
class amb_test_march_faults extends amb_march_test_base;
  amb_via_e via = VIA_APB;
  int unsigned collars_used = 16;

  virtual task run();
    amb_march_prog prog = amb_march_prog::march_cm();
    bit pass;
    int unsigned total = 0;
    int unsigned n = int'(cfg.num_collars) < collars_used ? cfg.num_collars : collars_used;
    for (int unsigned c = 0; c < n; c++) begin
      bit used[int unsigned];
      amb_fault_array array = main_array(c);
      add_stuck(array, used);
      if (via == VIA_APB) begin
        add_transition(array, used);
        add_coupling(array, amb_cf_kind_e'(c % 3), used);
        if (array.mux > 1 && c == 0) add_straddle(array, CF_INVERSION, used);
        if (array.mux > 1 && c == 1) add_straddle(array, CF_IDEMPOTENT, used);
      end
    end
    set_groups(all_groups(), PROG_MARCH_CM, MODE_RAW, 1'b0, via);
    run_collect(budget_cycles(prog, MODE_RAW, all_groups()), pass, via);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      total += compare_collar(c, prog, MODE_RAW);
    check(!pass, "a run with detected faults reports pass");
    expect_no_overflow(via);
    info($sformatf("%0d fail records read through %s", total, via.name()));
  endtask
endclass

class amb_test_march_faults_tap extends amb_test_march_faults;
  function new();
    via = VIA_TAP;
    collars_used = 6;
  endfunction
endclass

// MARCH C- WITH DECODER AND DYNAMIC FAULTS
// Every collar gets an address decoder fault (another word, no word, two words). Collars 8 and 14
// get a decoder-delay fault on the top row line, which changes once per element, and collar 12 a
// read-recovery fault, which March C- is predicted to miss because it never reads twice in a row
// with opposite data. The FIFO is popped while the run goes on, so the record count stays low.
class amb_test_march_faults_af extends amb_march_test_base;
  virtual task run();
    amb_march_prog prog = amb_march_prog::march_cm();
    bit pass;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array array = main_array(c);
      amb_fault_decoder decoder;
      bit used[int unsigned];
      int unsigned first = free_word(array, used);
      int unsigned second = free_word(array, used);
      decoder = new(amb_af_kind_e'(c % 3), first, second);
      array.inject(decoder);
      if (c == 8 || c == 14) begin
        amb_fault_decoder_delay fault;
        fault = new(clog2u(array.words) - 1);
        array.inject(fault);
      end
      if (c == 12) begin
        amb_fault_read_recovery fault;
        fault = new($urandom_range(array.io_w - 1));
        array.inject(fault);
      end
    end
    set_groups(all_groups(), PROG_MARCH_CM, MODE_RAW);
    run_collect(budget_cycles(prog, MODE_RAW, all_groups()), pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      void'(compare_collar(c, prog, MODE_RAW, 1'b1));
    check(!pass, "a run with detected faults reports pass");
  endtask
endclass

// FAULT-FREE BUILT-IN PROGRAMS
class amb_test_march_clean extends amb_march_test_base;
  int unsigned prog_id;
  amb_mode_e mode = MODE_REPAIRED;

  function new(int unsigned prog_id, amb_mode_e mode = MODE_REPAIRED);
    this.prog_id = prog_id;
    this.mode = mode;
  endfunction

  // March C- and March C+ over the solid background leave every stored bit of a tested word 0,
  // the codeword of data 0. The ECC collars start from random contents, which are generally not
  // codewords, and every word is read through the functional port after the run.
  function bit leaves_zeros();
    return PROG_ID_W'(prog_id) == PROG_MARCH_CM || PROG_ID_W'(prog_id) == PROG_MARCH_CP;
  endfunction

  task automatic read_zeros();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!shape_has_ecc(cfg.shape[c])) continue;
      for (int unsigned a = 0; a < cfg.shape[c].words; a++) begin
        env.func[c].preset(a, '0);
        env.func[c].push_read(a);
      end
    end
    foreach (env.func[c]) env.func[c].wait_idle(200000);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (shape_has_ecc(cfg.shape[c]))
        check(env.func[c].checked_known >= cfg.shape[c].words, $sformatf(
              "collar %0d: %0d of %0d words read back after the run", c,
              env.func[c].checked_known, cfg.shape[c].words));
  endtask

  virtual task run();
    amb_march_prog prog = amb_march_prog::builtin(prog_id);
    bit pass;
    longint unsigned reads_before[];
    reads_before = new[cfg.num_collars];
    if (leaves_zeros())
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
        if (shape_has_ecc(cfg.shape[c])) main_array(c).fill_random();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) reads_before[c] = macro_accesses(c);
    set_groups(all_groups(), PROG_ID_W'(prog_id), mode);
    run_collect(budget_cycles(prog, mode, all_groups()), pass);
    check(pass, $sformatf("fault-free %s reports fail", prog.name));
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_march_interp model = interp(c);
      longint unsigned accesses;
      model.run(prog, mode);
      check(seen[c].size() == 0, $sformatf("collar %0d: %0d fail records in a fault-free run", c,
                                           seen[c].size()));
      accesses = macro_accesses(c) - reads_before[c];
      check(accesses == model.accesses, $sformatf(
            "collar %0d: %0d macro accesses, the program makes %0d", c, accesses,
            model.accesses));
      expect_collar_status(c, 1'b0);
      reg_expect(REG_COLLAR_WINDOW + 16'(256 * c + 4 * 3), 32'(model.accesses), '1, VIA_APB,
                 $sformatf("collar %0d OP_COUNT", c));
      reg_expect(REG_COLLAR_WINDOW + 16'(256 * c + 4 * 4), prog.num_elems(), '1, VIA_APB,
                 $sformatf("collar %0d ELEM_COUNT", c));
      reg_expect(REG_COLLAR_WINDOW + 16'(256 * c + 4 * 1), 0, '1, VIA_APB,
                 $sformatf("collar %0d FAIL_COUNT", c));
    end
    expect_no_overflow();
    info($sformatf("%s passed on %0d collars in %0d cycles", prog.name, cfg.num_collars,
                   run_end_cycle - run_start_cycle));
    if (leaves_zeros()) read_zeros();
  endtask
endclass

// DR-04: A STUCK CELL IN SPARE ROW 2
// Maximum shape, raw mode: the record names the raw address of the spare-row word.
class amb_test_dr04_spare_row extends amb_march_test_base;
  virtual task run();
    amb_march_prog prog = amb_march_prog::march_cm();
    amb_fault_array spare = spare_array(0);
    amb_fault_stuck fault;
    int unsigned select;
    int unsigned expected_addr;
    bit pass;
    if (spare == null || cfg.shape[0].spare_rows < 3) begin
      error("DR-04 needs a collar with three or more spare rows");
      return;
    end
    select = $urandom_range(int'(cfg.shape[0].mux) - 1);
    fault = new(2 * int'(cfg.shape[0].mux) + select, $urandom_range(spare.io_w - 1), random_bit());
    spare.inject(fault);
    expected_addr = int'(cfg.shape[0].words) + 2 * int'(cfg.shape[0].mux) + select;
    info($sformatf("spare row 2: %s, raw address %0d", fault.describe(), expected_addr));
    set_groups(all_groups(), PROG_MARCH_CM, MODE_RAW);
    run_collect(budget_cycles(prog, MODE_RAW, all_groups()), pass);
    void'(compare_collar(0, prog, MODE_RAW));
    check(seen[0].size() != 0, "no record for the spare-row fault");
    foreach (seen[0][k])
      check(seen[0][k].addr == MAX_RAW_ADDR_W'(expected_addr), $sformatf(
            "record names address %0d, expected spare-row address %0d", seen[0][k].addr,
            expected_addr));
    check(!pass, "spare-row fault reported as pass");
  endtask
endclass

// DR-06: DIAGNOSTIC MODE WITH A FULL FIFO
// Collar 13 (128 words) runs alone in diagnostic mode while the host pops slowly. The records
// must equal the production-mode prediction, none lost or repeated, and nothing may be dropped.
class amb_test_dr06_hammer extends amb_march_test_base;
  int unsigned target = 13;

  virtual task run();
    amb_march_prog prog = new("hammer");
    amb_fault_array array;
    bit used[int unsigned];
    bit collars[int unsigned];
    bit pass;
    if (int'(cfg.num_collars) <= target) begin
      error("DR-06 needs the default build");
      return;
    end
    array = main_array(target);
    prog.add(ORDER_EITHER, "w0");
    prog.add(ORDER_UP, "r0,w1");
    prog.add(ORDER_UP, "h1");
    prog.add(ORDER_DOWN, "r1,w0");
    prog.add(ORDER_EITHER, "r0");
    // 30 stuck-at-1 cells fail element 1, 40 stuck-at-0 cells fail the hammer element, so the
    // 64-entry FIFO fills inside the hammer element.
    for (int k = 0; k < 70; k++) begin
      amb_fault_stuck fault;
      fault = new(free_word(array, used), $urandom_range(array.io_w - 1), k >= 30 ? 1'b0 : 1'b1);
      array.inject(fault);
    end
    load_model_program(0, 0, prog);
    collars[target] = 1'b1;
    set_groups(groups_of(collars), PROG_USER0, MODE_REPAIRED, 1'b1);
    pop_gap = 300;
    watch_collar = target;
    run_collect(budget_cycles(prog, MODE_REPAIRED, groups_of(collars)) + 200000, pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (cfg.shape[c].group == cfg.shape[target].group) void'(compare_collar(c, prog, MODE_REPAIRED));
    check(saw_full && saw_stall, $sformatf("FIFO full seen %0d, collar stall seen %0d", saw_full,
                                           saw_stall));
    foreach (seen[target][k])
      if (seen[target][k].elem == 2) begin
        check(seen[target][k].first_repeat == 0, "hammer record of a stuck cell names repeat 0");
      end
    expect_no_overflow();
  endtask
endclass

// DR-06: A WRITE-RECOVERY FAULT WHERE THE DIAGNOSTIC STALL HAPPENS
// In March C- every read of elements 1 to 4 follows the write of the opposite value at the
// previous address, so a write-recovery fault on one IO fails nearly every read. The FIFO fills,
// and the collar stalls between a write and the next read many times over; the rerun must still
// report the fault at every address.
class amb_test_dr06_recovery extends amb_march_test_base;
  int unsigned target = 13;

  virtual task run();
    amb_march_prog prog = amb_march_prog::march_cm();
    amb_fault_array array;
    amb_fault_write_recovery fault;
    bit collars[int unsigned];
    bit pass;
    if (int'(cfg.num_collars) <= target) begin
      error("DR-06 needs the default build");
      return;
    end
    array = main_array(target);
    fault = new($urandom_range(int'(cfg.shape[target].data_bits) - 1));
    array.inject(fault);
    info($sformatf("collar %0d: %s", target, fault.describe()));
    collars[target] = 1'b1;
    set_groups(groups_of(collars), PROG_MARCH_CM, MODE_REPAIRED, 1'b1);
    pop_gap = 100;
    watch_collar = target;
    run_collect(budget_cycles(prog, MODE_REPAIRED, groups_of(collars)) + 600000, pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (cfg.shape[c].group == cfg.shape[target].group)
        void'(compare_collar(c, prog, MODE_REPAIRED, 1'b1));
    check(saw_full && saw_stall, $sformatf("FIFO full seen %0d, collar stall seen %0d", saw_full,
                                           saw_stall));
    check(seen[target].size() > 4 * 120, $sformatf("only %0d records for the write-recovery fault",
                                                   seen[target].size()));
    expect_no_overflow();
  endtask
endclass

// KEY-ON THROUGHPUT AND LENGTH
// Every collar's accesses are traced at its macro port. Inside an element they must come one per
// cycle, and between elements at most 6 cycles may go idle. The key-on length must be within 2%
// of the schedule model.
class amb_test_keyon_throughput extends amb_march_test_base;
  virtual task run();
    amb_march_prog prog = amb_march_prog::march_cm();
    amb_sched_model sched = new(cfg);
    longint model_cycles;
    logic [31:0] status;
    logic [31:0] cycles;
    longint unsigned start;
    int worst_gap = 0;
    int worst_collar = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      main_array(c).trace_on = 1'b1;
      main_array(c).trace_cycle.delete();
    end
    start = env.vif.cycle;
    command(CMD_KEYON);
    check(!last_err, "KEYON rejected");
    forever begin
      reg_read(REG_STATUS, status);
      if (status[ST_KEYON_DONE] && !status[ST_BUSY]) break;
      if (env.vif.cycle - start > 400000) begin
        error($sformatf("key-on not done (STATUS 0x%08h)", status));
        return;
      end
      wait_clk(64);
    end
    env.forget_all();
    check(status[ST_KEYON_PASS], "fault-free key-on reports fail");
    check(env.vif.keyon_done === 1'b1 && env.vif.keyon_pass === 1'b1,
          "keyon_done and keyon_pass pins");

    // Rate and turnaround per collar
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_fault_array array = main_array(c);
      int unsigned index = 0;
      int collar_worst = 0;
      int unsigned depth = int'(cfg.shape[c].words);
      array.trace_on = 1'b0;
      if (array.trace_cycle.size() != 10 * depth) begin
        error($sformatf("collar %0d: %0d macro accesses in key-on, March C- makes %0d", c,
                        array.trace_cycle.size(), 10 * depth));
        continue;
      end
      for (int unsigned e = 0; e < prog.num_elems(); e++) begin
        int unsigned count = prog.num_ops(e) * depth;
        int bubbles = 0;
        if (e != 0) begin
          int gap = int'(array.trace_cycle[index] - array.trace_cycle[index-1]) - 1;
          if (gap > collar_worst) collar_worst = gap;
          check(gap <= 6, $sformatf("collar %0d: %0d idle cycles before element %0d", c, gap, e));
        end
        for (int unsigned k = index + 1; k < index + count; k++)
          if (array.trace_cycle[k] != array.trace_cycle[k-1] + 1) bubbles++;
        check(bubbles == 0, $sformatf("collar %0d: %0d bubbles inside element %0d", c, bubbles,
                                      e));
        index += count;
      end
      info($sformatf("collar %0d: worst turnaround %0d cycles", c, collar_worst));
      if (collar_worst > worst_gap) begin
        worst_gap = collar_worst;
        worst_collar = c;
      end
    end
    info($sformatf("worst turnaround between elements: %0d cycles (collar %0d)", worst_gap,
                   worst_collar));

    // Length against the schedule model
    model_cycles = sched.keyon_cycles();
    sched.print();
    reg_read(REG_KEYON_CYCLES, cycles);
    info($sformatf("key-on %0d cycles, schedule model %0d, difference %0.2f%%", cycles,
                   model_cycles, 100.0 * (real'(cycles) - real'(model_cycles)) / real'(model_cycles)));
    check(100 * ((longint'(cycles) > model_cycles) ? longint'(cycles) - model_cycles :
                 model_cycles - longint'(cycles)) <= 2 * model_cycles,
          $sformatf("key-on %0d cycles is not within 2%% of the model's %0d", cycles,
                    model_cycles));
  endtask
endclass


// ADDRESS MODES AND BACKGROUNDS
// Two user programs loaded through the program store. The first runs Gray, complement, LFSR,
// walking and binary orders, up and down, row-fast and column-fast, over the checkerboard, row
// stripe and column stripe backgrounds. The second uses 55/AA pairs in binary, LFSR, walking and
// complement order. Every collar of the chosen groups gets a stuck-at, a transition and a
// coupling fault (and a stuck-at in a spare row where it has one), and the second run adds a
// write-recovery fault on one collar. Raw mode, so spare rows and spare IOs take part.
// WALK_BASE is 300, at or above N for the smallest collars, which then walk from 0.
class amb_test_march_modes extends amb_march_test_base;
  static function amb_march_prog orders_prog();
    amb_march_prog p = new("orders");
    p.add(ORDER_UP, "w0", BG_CHECKER, AMODE_BINARY, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_CHECKER, AMODE_GRAY, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_CHECKER, AMODE_GRAY, 1'b1);
    p.add(ORDER_DOWN, "w1", BG_ROW_STRIPE, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "r1,w0", BG_ROW_STRIPE, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_DOWN, "r0,w1", BG_ROW_STRIPE, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "r1,w0", BG_ROW_STRIPE, AMODE_LFSR, 1'b0);
    p.add(ORDER_DOWN, "r0,w1,r1", BG_ROW_STRIPE, AMODE_LFSR, 1'b1);
    p.add(ORDER_UP, "w0", BG_COL_STRIPE, AMODE_BINARY, 1'b1);
    p.add(ORDER_DOWN, "r0,w1", BG_COL_STRIPE, AMODE_BINARY, 1'b0);
    p.add(ORDER_UP, "r1,w1", BG_COL_STRIPE, AMODE_WALKING, 1'b0);
    p.add(ORDER_DOWN, "r1", BG_COL_STRIPE, AMODE_WALKING, 1'b1);
    p.add(ORDER_UP, "r1,w0,r0,w1", BG_COL_STRIPE, AMODE_BINARY, 1'b1);
    p.add(ORDER_DOWN, "r1,i0", BG_COL_STRIPE, AMODE_GRAY, 1'b0);
    p.add(ORDER_EITHER, "r0", BG_COL_STRIPE, AMODE_COMPLEMENT, 1'b0);
    return p;
  endfunction

  // A walking element visits its base once per pair, so its operations keep the data
  static function amb_march_prog pairs_prog();
    amb_march_prog p = new("pairs");
    p.add(ORDER_UP, "w0", BG_PAIR_55AA, AMODE_BINARY, 1'b0);
    p.add(ORDER_DOWN, "r0", BG_PAIR_55AA, AMODE_BINARY, 1'b0);
    p.add(ORDER_UP, "w1", BG_PAIR_55AA, AMODE_LFSR, 1'b0);
    p.add(ORDER_DOWN, "r1", BG_PAIR_55AA, AMODE_LFSR, 1'b0);
    p.add(ORDER_UP, "w0", BG_PAIR_55AA, AMODE_WALKING, 1'b0);
    p.add(ORDER_UP, "r0,w0", BG_PAIR_55AA, AMODE_WALKING, 1'b0);
    p.add(ORDER_DOWN, "r0,w0", BG_PAIR_55AA, AMODE_WALKING, 1'b0);
    p.add(ORDER_EITHER, "w1", BG_PAIR_55AA, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_DOWN, "r1", BG_PAIR_55AA, AMODE_COMPLEMENT, 1'b1);
    return p;
  endfunction

  // Groups whose collars all have at most max_words words
  function logic [MAX_GROUPS-1:0] small_groups(int unsigned max_words);
    logic [MAX_GROUPS-1:0] mask = all_groups();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (int'(cfg.shape[c].words) > max_words) mask[cfg.shape[c].group] = 1'b0;
    return mask;
  endfunction

  task automatic run_program(int unsigned k, amb_march_prog prog, logic [MAX_GROUPS-1:0] groups,
                             bit dynamic);
    bit pass;
    expected_total = 0;
    set_groups(groups, PROG_ID_W'(8 + k), MODE_RAW);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (groups[cfg.shape[c].group]) port_log(c, 1'b1);
    run_collect(budget_cycles(prog, MODE_RAW, groups), pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!groups[cfg.shape[c].group]) continue;
      void'(compare_collar(c, prog, MODE_RAW, dynamic));
      check_port_log(c, prog, MODE_RAW);
      port_log(c, 1'b0);
    end
    check(pass == (expected_total == 0), $sformatf("%s: STATUS.PASS %0d with %0d records predicted",
                                                   prog.name, pass, expected_total));
    expect_no_overflow();
    info($sformatf("%s: %0d records predicted", prog.name, expected_total));
  endtask

  virtual task run();
    amb_march_prog orders = orders_prog();
    amb_march_prog pairs = pairs_prog();
    logic [MAX_GROUPS-1:0] groups = small_groups(1024);
    int recovery_collar = -1;
    bit straddled = 1'b0;
    run_param.walk_base = 17'd300;
    write_run_param();
    load_model_program(0, 0, orders);
    load_model_program(1, 16, pairs);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      bit used[int unsigned];
      bit spare_used[int unsigned];
      amb_fault_array array;
      if (!groups[cfg.shape[c].group]) continue;
      array = main_array(c);
      add_stuck(array, used);
      add_transition(array, used);
      add_coupling(array, amb_cf_kind_e'(c % 3), used);
      if (array.mux > 1 && !straddled) begin
        add_straddle(array, amb_cf_kind_e'((c + 1) % 3), used);
        straddled = 1'b1;
      end
      if (spare_array(c) != null) add_stuck(spare_array(c), spare_used);
      foreach (array.faults[k]) info($sformatf("collar %0d: %s", c, array.faults[k].describe()));
    end
    run_program(0, orders, groups, 1'b0);

    // The smallest collar of the groups gets the write-recovery fault for the 55/AA run
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (groups[cfg.shape[c].group] &&
          (recovery_collar < 0 || cfg.shape[c].words < cfg.shape[recovery_collar].words))
        recovery_collar = c;
    begin
      amb_fault_write_recovery fault;
      amb_fault_array array = main_array(recovery_collar);
      fault = new($urandom_range(array.io_w - 1));
      array.inject(fault);
      info($sformatf("collar %0d: %s", recovery_collar, fault.describe()));
    end
    run_program(1, pairs, groups, 1'b1);
  endtask
endclass

// HAMMER AND PAUSE
// A hammer program runs with HAMMER_COUNT 3 and then 6 over cells that flip after 4 reads in a
// row, and a pause program runs with a short and a long PAUSE_CYCLES over cells that lose their
// value 2N + 300 cycles after they were written. The read-disturb cells must be found only by
// the hammer of 6, at the repeat the model names, and the retention cells only after the long
// pause. Groups whose collars have at most 256 words take part; repaired mode.
class amb_test_march_hammer_pause extends amb_march_test_base;
  static function amb_march_prog hammer_prog();
    amb_march_prog p = new("hammer");
    p.add(ORDER_UP, "w0");
    p.add(ORDER_UP, "h0,w0");
    p.add(ORDER_DOWN, "H1");
    p.add(ORDER_UP, "r1,h1,w1");
    p.add(ORDER_DOWN, "r1,H0");
    p.add(ORDER_EITHER, "r0");
    return p;
  endfunction

  static function amb_march_prog pause_prog();
    amb_march_prog p = new("pause");
    p.add(ORDER_UP, "w1");
    p.add(ORDER_UP, "p");
    p.add(ORDER_UP, "r1,w0");
    p.add(ORDER_UP, "p");
    p.add(ORDER_UP, "r0");
    return p;
  endfunction

  logic [MAX_GROUPS-1:0] groups;
  amb_fault special[$];  // read-disturb or retention cells of the current step
  int unsigned special_collar[$];

  // Runs one program and checks the model's view of the special cells against the intent
  task automatic run_step(int unsigned k, amb_march_prog prog, bit expect_found, string what);
    bit pass;
    expected_total = 0;
    write_run_param();
    set_groups(groups, PROG_ID_W'(8 + k), MODE_REPAIRED);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (groups[cfg.shape[c].group]) port_log(c, 1'b1);
    run_collect(budget_cycles(prog, MODE_REPAIRED, groups), pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!groups[cfg.shape[c].group]) continue;
      void'(compare_collar(c, prog, MODE_REPAIRED));
      check_port_log(c, prog, MODE_REPAIRED);
      port_log(c, 1'b0);
    end
    check(pass == (expected_total == 0), $sformatf("%s: STATUS.PASS %0d with %0d records predicted",
                                                   what, pass, expected_total));
    expect_no_overflow();
    foreach (special[j]) begin
      int unsigned c = special_collar[j];
      amb_march_interp model = interp(c);
      amb_fault predicted[$];
      amb_fault missed[$];
      amb_fault observed[$];
      bit model_found = 1'b0;
      bit seen_found = 1'b0;
      model.predict_detected(prog, MODE_REPAIRED, predicted, missed);
      model.attribute(prog, MODE_REPAIRED, seen[c], observed);
      foreach (predicted[i]) if (predicted[i] == special[j]) model_found = 1'b1;
      foreach (observed[i]) if (observed[i] == special[j]) seen_found = 1'b1;
      check(model_found == expect_found, $sformatf("%s: collar %0d %s predicted %s", what, c,
                                                   special[j].describe(),
                                                   model_found ? "found" : "missed"));
      check(seen_found == expect_found, $sformatf("%s: collar %0d %s %s", what, c,
                                                  special[j].describe(),
                                                  seen_found ? "found" : "missed"));
    end
    info($sformatf("%s: %0d records predicted", what, expected_total));
  endtask

  // First failing repeat of the read-disturb cells in the model: 4 in element 1, 3 in element 3
  function void check_repeats(amb_march_prog prog);
    foreach (special[j]) begin
      int unsigned c = special_collar[j];
      amb_march_interp model = interp(c);
      amb_march_interp alone = model.single(special[j]);
      alone.run(prog, MODE_REPAIRED);
      check(alone.records.size() == 2 && alone.records[0].elem == 1 &&
            alone.records[0].first_repeat == 4 && alone.records[1].elem == 3 &&
            alone.records[1].first_repeat == 3,
            $sformatf("collar %0d: model records of %s", c, special[j].describe()));
    end
  endfunction

  virtual task run();
    amb_march_prog hammer = hammer_prog();
    amb_march_prog pause = pause_prog();
    int unsigned longest = 0;
    groups = all_groups();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (cfg.shape[c].words > 256) groups[cfg.shape[c].group] = 1'b0;
    if (groups == 0) begin
      error("hammer and pause test needs a group of collars with at most 256 words");
      return;
    end
    load_model_program(0, 0, hammer);
    load_model_program(1, 8, pause);

    // Hammer: stuck-at, transition and read-disturb cells
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      bit used[int unsigned];
      amb_fault_array array;
      if (!groups[cfg.shape[c].group]) continue;
      array = main_array(c);
      add_stuck(array, used);
      add_transition(array, used);
      add_disturb(array, 4, used);
      special.push_back(array.faults[array.faults.size() - 1]);
      special_collar.push_back(c);
      foreach (array.faults[k]) info($sformatf("collar %0d: %s", c, array.faults[k].describe()));
      if (int'(cfg.shape[c].words) > longest) longest = cfg.shape[c].words;
    end
    run_param.hammer_count = 3;
    run_step(0, hammer, 1'b0, "hammer of 3");
    run_param.hammer_count = 6;
    check_repeats(hammer);
    run_step(0, hammer, 1'b1, "hammer of 6");

    // Pause: retention cells for 1 and for 0
    special.delete();
    special_collar.delete();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      bit used[int unsigned];
      amb_fault_array array;
      longint hold;
      if (!groups[cfg.shape[c].group]) continue;
      array = main_array(c);
      begin
        int unsigned words[$];
        foreach (array.faults[k]) array.faults[k].cover_words(words);
        foreach (words[k]) used[words[k]] = 1'b1;
      end
      hold = 2 * longint'(cfg.shape[c].words) + 300;
      for (int v = 0; v < 2; v++) begin
        add_retention(array, v[0], hold, used);
        special.push_back(array.faults[array.faults.size() - 1]);
        special_collar.push_back(c);
        info($sformatf("collar %0d: %s", c, array.faults[array.faults.size() - 1].describe()));
      end
    end
    run_param.pause_cycles = 8;
    run_step(1, pause, 1'b0, "pause of 8");
    run_param.pause_cycles = PAUSE_W'(longest + 600);
    run_step(1, pause, 1'b1, $sformatf("pause of %0d", longest + 600));
  endtask
endclass

// ADDRESS ORDERS IN REPAIRED MODE
// A collar with spare rows and spare columns (scrambled rows first) and a collar with spare words
// (a depth that is not a power of two first) have every spare row and column in use and six CAM
// words, from a fuse image loaded at power-up, and so does every other collar of their groups.
// The walking base lies in a replaced row and in a CAM word, with its partners. Faults sit on
// every replaced row, every IO taken out and every CAM word. A program of complement, Gray, LFSR
// and walking elements, up and down, row-fast and column-fast, over solid, 55/AA and
// checkerboard backgrounds runs in repaired mode on their groups. Every macro access must be the
// one the model steers, none may reach a replaced row or a CAM word at the main macro, and no
// record may appear. A second run adds one stuck cell outside the replaced lines of each of the
// two collars and must give exactly the records the model predicts for it.
class amb_test_march_repaired_orders extends amb_march_test_base;
  function new();
    manual_power = 1'b1;
  endfunction

  static function amb_march_prog orders_prog();
    amb_march_prog p = new("repaired orders");
    p.add(ORDER_UP, "w0", BG_SOLID, AMODE_BINARY, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_GRAY, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_GRAY, 1'b1);
    p.add(ORDER_UP, "r0,w1", BG_SOLID, AMODE_LFSR, 1'b1);
    p.add(ORDER_DOWN, "r1,w0", BG_SOLID, AMODE_LFSR, 1'b0);
    p.add(ORDER_UP, "r0,w1,r1,w0", BG_SOLID, AMODE_WALKING, 1'b0);
    p.add(ORDER_DOWN, "r0,w1,r1,w0", BG_SOLID, AMODE_WALKING, 1'b1);
    // 55/AA data differs from bit to bit, so a wrong IO shift changes what the macro holds
    p.add(ORDER_DOWN, "w0", BG_PAIR_55AA, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "r0,w1", BG_PAIR_55AA, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_DOWN, "r1", BG_PAIR_55AA, AMODE_COMPLEMENT, 1'b1);
    p.add(ORDER_UP, "w1", BG_PAIR_55AA, AMODE_LFSR, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_PAIR_55AA, AMODE_LFSR, 1'b0);
    p.add(ORDER_UP, "r0", BG_PAIR_55AA, AMODE_LFSR, 1'b0);
    p.add(ORDER_DOWN, "w0", BG_PAIR_55AA, AMODE_GRAY, 1'b0);
    p.add(ORDER_UP, "r0,w1", BG_PAIR_55AA, AMODE_GRAY, 1'b0);
    p.add(ORDER_DOWN, "r1", BG_PAIR_55AA, AMODE_GRAY, 1'b0);
    p.add(ORDER_UP, "w1", BG_CHECKER, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_DOWN, "r1,w0", BG_CHECKER, AMODE_COMPLEMENT, 1'b0);
    p.add(ORDER_UP, "r0", BG_CHECKER, AMODE_GRAY, 1'b0);
    return p;
  endfunction

  logic [MAX_GROUPS-1:0] groups;
  int rowcol_collar;
  int word_collar;

  function bit in_groups(int unsigned c);
    return groups[cfg.shape[c].group];
  endfunction

  // COLLARS
  // Spare rows and columns: scrambled rows first, then the most spares, at most 1,024 words.
  // Spare words: a depth that is not a power of two first, then the deepest.
  function void pick_collars();
    rowcol_collar = -1;
    word_collar = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (s.words > 1024) continue;
      if (s.spare_rows != 0 && s.spare_cols != 0) begin
        if (rowcol_collar < 0) rowcol_collar = c;
        else begin
          amb_shape_t best = cfg.shape[rowcol_collar];
          bit better = (s.scramble_bits != 0) && (best.scramble_bits == 0);
          if ((s.scramble_bits != 0) == (best.scramble_bits != 0))
            better = int'(s.spare_rows) + int'(s.spare_cols) >
                int'(best.spare_rows) + int'(best.spare_cols);
          if (better) rowcol_collar = c;
        end
      end
      if (s.spare_words != 0) begin
        if (word_collar < 0) word_collar = c;
        else begin
          amb_shape_t best = cfg.shape[word_collar];
          bit odd = (s.words & (s.words - 1)) != 0;
          bit best_odd = (best.words & (best.words - 1)) != 0;
          if ((odd && !best_odd) || (odd == best_odd && s.words > best.words)) word_collar = c;
        end
      end
    end
    groups = '0;
    if (rowcol_collar >= 0) groups[cfg.shape[rowcol_collar].group] = 1'b1;
    if (word_collar >= 0) groups[cfg.shape[word_collar].group] = 1'b1;
  endfunction

  // REPAIR STATES
  // Every spare row and column in use and up to six CAM words. Row entry 0 replaces the row of
  // the walking base, and the next ones the rows of its partners; the CAM holds the base and
  // its first partners.
  function amb_repair_t make_state(int unsigned c, int unsigned base);
    amb_shape_t s = cfg.shape[c];
    amb_repair_map mapping = new(s);
    amb_repair_t state = '0;
    int unsigned rows[$];
    int unsigned ios[$];
    int unsigned words[$];
    int unsigned candidates[$];
    bit used[int unsigned];
    candidates.push_back(base / s.mux);
    for (int unsigned j = 0; base + (1 << j) < s.words; j++)
      candidates.push_back((base + (1 << j)) / s.mux);
    while (rows.size() < int'(s.spare_rows)) begin
      int unsigned row = candidates.size() != 0 ? mapping.scramble_row(candidates.pop_front()) :
          $urandom_range(shape_rows(s) - 1);
      if (!used.exists(row)) begin
        used[row] = 1'b1;
        rows.push_back(row);
      end
    end
    foreach (rows[k]) begin
      state.row_valid[k] = 1'b1;
      state.row[k] = MAX_ROW_W'(rows[k]);
    end
    // One column entry always takes out a data IO, so the data bits above it move
    used.delete();
    while (ios.size() < int'(s.spare_cols)) begin
      int unsigned io = ios.size() == 0 ? $urandom_range(int'(s.data_bits) - 1) :
          $urandom_range(shape_io_w(s) - 1);
      if (!used.exists(io)) begin
        used[io] = 1'b1;
        ios.push_back(io);
      end
    end
    ios.sort();
    foreach (ios[k]) begin
      state.col_valid[k] = 1'b1;
      state.col[k] = IO_IDX_W'(ios[k]);
    end
    used.delete();
    for (int unsigned j = 0; words.size() < 6 && words.size() < int'(s.spare_words); j++) begin
      int unsigned word;
      if (j == 0) word = base;
      else if (j < 5 && base + (1 << (j - 1)) < s.words) word = base + (1 << (j - 1));
      else word = $urandom_range(int'(s.words) - 1);
      if (!used.exists(word)) begin
        used[word] = 1'b1;
        words.push_back(word);
      end
    end
    foreach (words[k]) begin
      state.word_valid[k] = 1'b1;
      state.word[k] = MAX_WORD_ADDR_W'(words[k]);
    end
    return state;
  endfunction

  task automatic expect_state(int unsigned c, amb_repair_t state);
    bit [31:0] rows[4];
    bit [31:0] cols[4];
    bit [31:0] words[8];
    logic [31:0] value;
    bit same = 1'b1;
    amb_state_words(state, rows, cols, words);
    reg_read(REG_COLLAR_WINDOW + 16'(256 * c + 4 * 6), value);
    same &= value[15:0] == {state.word_valid, state.col_valid, state.row_valid};
    for (int k = 0; k < 16; k++) begin
      bit [31:0] want = k < 4 ? rows[k] : (k < 8 ? cols[k-4] : words[k-8]);
      reg_read(REG_COLLAR_WINDOW + 16'(256 * c + 4 * (24 + k)), value);
      same &= value == want;
    end
    check(same, $sformatf("collar %0d: active repair after the load is not%s", c,
                          amb_state_text(state)));
  endtask

  // FAULTS ON WHAT THE REPAIR REPLACES
  function void fault_replaced(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    amb_fault_array array = main_array(c);
    amb_repair_map mapping = new(s);
    amb_repair_t state = active_repair[c];
    for (int k = 0; k < int'(s.spare_rows); k++) begin
      amb_fault_row_stuck fault;
      if (!state.row_valid[k]) continue;
      fault = new(state.row[k], s.mux, shape_io_w(s));
      array.inject(fault);
    end
    for (int k = 0; k < int'(s.spare_cols); k++) begin
      amb_fault_io_stuck fault;
      if (!state.col_valid[k]) continue;
      fault = new(state.col[k], random_bit());
      array.inject(fault);
    end
    for (int k = 0; k < int'(s.spare_words); k++) begin
      if (!state.word_valid[k]) continue;
      for (int v = 0; v < 2; v++) begin
        amb_fault_stuck fault;
        fault = new(mapping.physical_word(state.word[k]), $urandom_range(int'(s.data_bits) - 1),
                    v[0]);
        array.inject(fault);
      end
    end
    foreach (array.faults[k]) info($sformatf("collar %0d: %s", c, array.faults[k].describe()));
  endfunction

  // One stuck cell on a data IO of a main word that no row entry and no CAM entry replaces
  function void fault_outside(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    amb_march_interp model = interp(c);
    amb_fault_array array = main_array(c);
    amb_fault_stuck fault;
    int unsigned addr;
    bit in_spare;
    int cam;
    int unsigned word;
    model.build_io_map();
    do begin
      addr = $urandom_range(int'(s.words) - 1);
      word = model.target(addr, MODE_REPAIRED, in_spare, cam);
    end while (in_spare || cam >= 0);
    fault = new(word, model.data_io[$urandom_range(int'(s.data_bits) - 1)], random_bit());
    array.inject(fault);
    info($sformatf("collar %0d: %s outside the replaced lines (address %0d)", c,
                   fault.describe(), addr));
  endfunction

  // No main-macro access to a replaced row or a CAM word, no spare-row access to an unused row
  function void check_barred(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    amb_repair_map mapping = new(s);
    amb_repair_t state = active_repair[c];
    amb_fault_array main = main_array(c);
    amb_fault_array spare = spare_array(c);
    bit barred[int unsigned];
    int unsigned hits = 0;
    int unsigned spare_hits = 0;
    for (int k = 0; k < int'(s.spare_rows); k++)
      if (state.row_valid[k])
        for (int unsigned m = 0; m < s.mux; m++) barred[int'(state.row[k]) * s.mux + m] = 1'b1;
    for (int k = 0; k < int'(s.spare_words); k++)
      if (state.word_valid[k]) barred[mapping.physical_word(state.word[k])] = 1'b1;
    foreach (main.access_log[i]) if (barred.exists(main.access_log[i].word)) hits++;
    if (spare != null)
      foreach (spare.access_log[i])
        if (!state.row_valid[spare.access_log[i].word / s.mux]) spare_hits++;
    check(hits == 0, $sformatf("collar %0d: %0d accesses reached a replaced row or a CAM word", c,
                               hits));
    check(spare_hits == 0, $sformatf("collar %0d: %0d accesses reached an unused spare row", c,
                                     spare_hits));
  endfunction

  task automatic run_orders(amb_march_prog prog, bit outside, string what);
    bit pass;
    int unsigned records[int unsigned];
    expected_total = 0;
    set_groups(groups, PROG_USER0, MODE_REPAIRED);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) if (in_groups(c)) port_log(c, 1'b1);
    run_collect(budget_cycles(prog, MODE_REPAIRED, groups), pass);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_march_interp model;
      if (!in_groups(c)) continue;
      model = interp(c);
      model.run(prog, MODE_REPAIRED);
      records[c] = model.records.size();
      void'(compare_collar(c, prog, MODE_REPAIRED));
      check_port_log(c, prog, MODE_REPAIRED);
      check_barred(c);
      port_log(c, 1'b0);
      expect_collar_status(c, records[c] != 0);
    end
    check(pass == (expected_total == 0), $sformatf("%s: STATUS.PASS %0d with %0d records predicted",
                                                   what, pass, expected_total));
    if (!outside) begin
      check(expected_total == 0, $sformatf("%s: the model predicts %0d records with every fault replaced",
                                           what, expected_total));
    end else begin
      check(records[rowcol_collar] != 0, $sformatf(
            "%s: the model predicts no record for the cell outside the repair of collar %0d", what,
            rowcol_collar));
      check(records[word_collar] != 0, $sformatf(
            "%s: the model predicts no record for the cell outside the CAM of collar %0d", what,
            word_collar));
    end
    expect_no_overflow();
    info($sformatf("%s: %0d records predicted", what, expected_total));
  endtask

  virtual task run();
    amb_march_prog prog = orders_prog();
    amb_chain_map map = new(cfg);
    amb_repair_t states[];
    bit [31:0] image[$];
    logic [31:0] value;
    int unsigned base;
    int unsigned smallest = 65536;
    longint unsigned start;
    pick_collars();
    if (rowcol_collar < 0 || word_collar < 0) begin
      error("repaired-mode orders need a collar with spare rows and columns and one with spare words");
      return;
    end
    info($sformatf("collar %0d steers rows and IOs, collar %0d words, groups 0x%02h",
                   rowcol_collar, word_collar, groups));
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (in_groups(c) && cfg.shape[c].words < smallest) smallest = cfg.shape[c].words;
    base = $urandom_range(smallest / 2 - 1);
    run_param.walk_base = MAX_RAW_ADDR_W'(base);

    // Repair states through the fuse image
    states = new[cfg.num_collars];
    foreach (states[c]) begin
      states[c] = '0;
      if (in_groups(c) && shape_entries(cfg.shape[c]) != 0) begin
        states[c] = make_state(c, base);
        active_repair[c] = states[c];
        info($sformatf("collar %0d repair:%s", c, amb_state_text(states[c])));
      end
    end
    amb_fuse_image::encode(map, states, image);
    env.fuse_burn(image);
    env.power_up(1'b0);
    start = env.vif.cycle;
    forever begin
      reg_read(REG_FUSE_STATUS, value);
      if (!value[2] || env.vif.cycle - start > 20000) break;
      wait_clk(16);
    end
    check(value[1:0] == FUSE_APPLIED && value[7:4] == FUSE_ERR_NONE, $sformatf(
          "FUSE_STATUS 0x%08h after the power-up load, expected applied", value));
    foreach (active_repair[c]) expect_state(c, active_repair[c]);
    foreach (active_repair[c]) fault_replaced(c);

    write_run_param();
    load_model_program(0, 0, prog);
    run_orders(prog, 1'b0, "faults on the replaced lines only");
    fault_outside(rowcol_collar);
    fault_outside(word_collar);
    run_orders(prog, 1'b1, "one cell outside the replaced lines");
  endtask
endclass

// REFERENCE MODEL KNOWN ANSWERS
// Runs the model's own checks, so that a broken model cannot pass the tests above unnoticed.
class amb_test_model_check extends amb_march_test_base;
  virtual task run();
    amb_model_check model_check = new();
    int errors;
    errors = model_check.run_all();
    check(errors == 0, $sformatf("reference model: %0d of %0d known answers wrong", errors,
                                 model_check.checks));
    info($sformatf("reference model: %0d known answers checked", model_check.checks));
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_march_test_create(string name);
  case (name)
    "march_faults": begin
      amb_test_march_faults test = new();
      return test;
    end
    "march_model_check": begin
      amb_test_model_check test = new();
      return test;
    end
    "march_faults_af": begin
      amb_test_march_faults_af test = new();
      return test;
    end
    "march_faults_tap": begin
      amb_test_march_faults_tap test = new();
      return test;
    end
    "march_clean_cm": begin
      amb_test_march_clean test = new(0);
      return test;
    end
    "march_clean_cp": begin
      amb_test_march_clean test = new(1);
      return test;
    end
    "march_clean_cb": begin
      amb_test_march_clean test = new(2);
      return test;
    end
    "march_clean_raw": begin
      amb_test_march_clean test = new(0, MODE_RAW);
      return test;
    end
    "march_dr04_spare_row": begin
      amb_test_dr04_spare_row test = new();
      return test;
    end
    "march_dr06_hammer": begin
      amb_test_dr06_hammer test = new();
      return test;
    end
    "march_dr06_recovery": begin
      amb_test_dr06_recovery test = new();
      return test;
    end
    "march_modes": begin
      amb_test_march_modes test = new();
      return test;
    end
    "march_hammer_pause": begin
      amb_test_march_hammer_pause test = new();
      return test;
    end
    "march_repaired_orders": begin
      amb_test_march_repaired_orders test = new();
      return test;
    end
    "march_keyon_throughput": begin
      amb_test_keyon_throughput test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
