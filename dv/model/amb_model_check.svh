// MODEL CHECKS
// Known answers for the reference model: fault-free programs pass, stuck-at and transition
// faults fail at the elements that March C- predicts, March C- finds every coupling and decoder
// fault between different words, and the dynamic faults need the access patterns that expose them.
class amb_model_check;
  localparam amb_shape_t SMALL = make_shape(256, 16, PORT_SP, 4, 2, 2, 2, 0, BIRA_ESP, 0);

  int errors;
  int checks;

  function void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL: %s", text);
    end
  endfunction

  // HELPERS
  function amb_march_interp make_interp(amb_shape_t shape, int unsigned collar = 0);
    amb_fault_array main_array;
    amb_fault_array spare_array;
    amb_march_interp interp;
    main_array = new(int'(shape.words), shape_io_w(shape), int'(shape.mux),
                     shape.port == PORT_1R1W, collar, 1'b0);
    main_array.fill_random();
    spare_array = null;
    if (shape.spare_rows != 0) begin
      spare_array = new(int'(shape.spare_rows) * int'(shape.mux), shape_io_w(shape),
                        int'(shape.mux), shape.port == PORT_1R1W, collar, 1'b1);
      spare_array.fill_random();
    end
    interp = new(shape, collar, main_array, spare_array);
    return interp;
  endfunction

  function int unsigned word_of(amb_march_interp interp, int unsigned addr);
    bit in_spare;
    return interp.phys_word(addr, in_spare);
  endfunction

  // FAULT-FREE PROGRAMS
  function void test_fault_free();
    amb_shape_t shapes[$];
    for (int b = 0; b <= 4; b++) begin
      amb_cfg_t cfg = amb_build(b);
      for (int c = 0; c < int'(cfg.num_collars) && c < 16; c++)
        if (cfg.shape[c].words <= 4096) shapes.push_back(cfg.shape[c]);
    end
    foreach (shapes[s]) begin
      amb_march_interp interp = make_interp(shapes[s]);
      for (int p = 0; p < 3; p++) begin
        interp.run(amb_march_prog::builtin(p), MODE_REPAIRED);
        check(interp.records.size() == 0, $sformatf("fault-free program %0d repaired shape %0d",
                                                    p, s));
        interp.run(amb_march_prog::builtin(p), MODE_RAW);
        check(interp.records.size() == 0, $sformatf("fault-free program %0d raw shape %0d", p, s));
      end
      check(interp.accesses == 4 * shape_raw_words(shapes[s]), "checkerboard access count");
    end
    $display("fault-free: %0d shapes, 3 programs, raw and repaired", shapes.size());
  endfunction

  // ADDRESS ORDERS
  function void test_orders();
    amb_march_interp interp = make_interp(SMALL);
    amb_march_prog prog = new();
    int unsigned seq[$];
    bit seen[int unsigned];
    for (int amode = 0; amode < 4; amode++) begin
      for (int col_fast = 0; col_fast < 2; col_fast++) begin
        for (int mode = 1; mode <= 2; mode++) begin
          amb_elem_t elem = '0;
          elem.amode = amb_amode_e'(amode);
          elem.col_fast = col_fast[0];
          interp.addresses(elem, amb_mode_e'(mode), seq);
          seen.delete();
          foreach (seq[k]) seen[seq[k]] = 1'b1;
          check(seq.size() == interp.num_words(amb_mode_e'(mode)) &&
                seen.size() == seq.size(),
                $sformatf("order amode %0d col_fast %0d mode %0d visits each address once", amode,
                          col_fast, mode));
        end
      end
    end
    // Every LFSR width runs through all its nonzero states
    for (int unsigned bits = 6; bits <= 17; bits++) begin
      int unsigned state = 1;
      longint period = 0;
      do begin
        state = amb_march_interp::lfsr_next(state, bits);
        period++;
      end while (state != 1 && period < (longint'(1) << bits));
      check(period == (longint'(1) << bits) - 1, $sformatf("LFSR width %0d period %0d", bits,
                                                           period));
    end
    // Gray order of a non-power-of-two depth visits only in-range codes
    interp = make_interp(make_shape(640, 32, PORT_SP, 2, 1, 0, 0, 8, BIRA_WORD, 0));
    begin
      amb_elem_t elem = '0;
      elem.amode = AMODE_GRAY;
      interp.addresses(elem, MODE_REPAIRED, seq);
      seen.delete();
      foreach (seq[k]) begin
        seen[seq[k]] = 1'b1;
        check(seq[k] < 640, "gray address in range");
      end
      check(seen.size() == 640 && seq.size() == 640, "gray order covers 640 words");
    end
  endfunction

  // STUCK-AT AND TRANSITION
  function void test_stuck_transition();
    amb_march_interp interp;
    amb_march_prog cm = amb_march_prog::march_cm();
    int unsigned addr = 77;
    int unsigned bit_index = 5;
    // SA0: found by the r1 reads of elements 2 and 4
    interp = make_interp(SMALL);
    begin
      amb_fault_stuck fault;
      fault = new(word_of(interp, addr), bit_index, 1'b0);
      interp.main_start.inject(fault);
    end
    interp.run(cm, MODE_RAW);
    check(interp.records.size() == 2, "SA0 gives two records");
    if (interp.records.size() == 2) begin
      check(interp.records[0].elem == 2 && interp.records[0].op == 0 &&
            interp.records[0].addr == addr && interp.records[0].fail_bits == (1 << bit_index),
            "SA0 first record at element 2 operation 0");
      check(interp.records[1].elem == 4 && interp.records[1].op == 0, "SA0 second record at 4/0");
    end
    // SA1: found by the r0 reads of elements 1, 3 and 5
    interp = make_interp(SMALL);
    begin
      amb_fault_stuck fault;
      fault = new(word_of(interp, addr), bit_index, 1'b1);
      interp.main_start.inject(fault);
    end
    interp.run(cm, MODE_REPAIRED);
    check(interp.records.size() == 3 && interp.records[0].elem == 1 &&
          interp.records[1].elem == 3 && interp.records[2].elem == 5, "SA1 at elements 1, 3, 5");
    // Transition up: w1 fails in elements 1 and 3, read back in elements 2 and 4
    interp = make_interp(SMALL);
    begin
      amb_fault_transition fault;
      fault = new(word_of(interp, addr), bit_index, 1'b1);
      interp.main_start.inject(fault);
    end
    interp.run(cm, MODE_RAW);
    check(interp.records.size() == 2 && interp.records[0].elem == 2 &&
          interp.records[1].elem == 4, "TF up at elements 2 and 4");
    // Transition down from a start state of 1: element 0 fails, then elements 2 and 4
    interp = make_interp(SMALL);
    interp.main_start.set_bit(word_of(interp, addr), bit_index, 1'b1);
    begin
      amb_fault_transition fault;
      fault = new(word_of(interp, addr), bit_index, 1'b0);
      interp.main_start.inject(fault);
    end
    interp.run(cm, MODE_RAW);
    check(interp.records.size() == 3 && interp.records[0].elem == 1 &&
          interp.records[1].elem == 3 && interp.records[2].elem == 5,
          "TF down at elements 1, 3 and 5");
    // A stuck cell in spare row 1 shows at its raw address
    interp = make_interp(SMALL);
    begin
      amb_fault_stuck fault;
      fault = new(1 * 4 + 2, 3, 1'b1);
      interp.spare_start.inject(fault);
    end
    interp.run(cm, MODE_RAW);
    check(interp.records.size() == 3 && interp.records[0].addr == 256 + 6,
          "spare-row stuck-at named by its raw address");
    interp.run(cm, MODE_REPAIRED);
    check(interp.records.size() == 0, "spare-row fault unseen in repaired mode");
  endfunction

  // COUPLING
  // March C- detects every unlinked inversion, idempotent and state coupling fault between
  // cells of different words.
  function void test_coupling();
    amb_march_prog cm = amb_march_prog::march_cm();
    int detected = 0;
    int placed = 0;
    for (int trial = 0; trial < 96; trial++) begin
      amb_march_interp interp = make_interp(SMALL);
      amb_fault_array array = interp.main_start;
      int unsigned aggressor;
      int unsigned victim;
      int unsigned columns = array.io_w * array.mux;
      int unsigned row;
      int unsigned column;
      amb_fault_coupling fault;
      amb_fault found[$];
      amb_fault missed[$];
      bit trigger = ((trial / 8) % 2) != 0;
      bit forced = ((trial / 16) % 2) != 0;
      // A third of the pairs are neighbours across a column-mux boundary
      row = $urandom_range(array.rows() - 1);
      if (trial % 3 == 0) begin
        column = $urandom_range(array.io_w - 2) * array.mux + array.mux - 1;
        aggressor = array.word_of(row, column);
        victim = array.word_of(row, column + 1);
        fault = new(amb_cf_kind_e'(trial % 9 / 3), aggressor, array.bit_of(column), victim,
                    array.bit_of(column + 1), trigger, forced);
      end else begin
        aggressor = $urandom_range(array.words - 1);
        do victim = $urandom_range(array.words - 1); while (victim == aggressor);
        fault = new(amb_cf_kind_e'(trial % 3), aggressor, $urandom_range(array.io_w - 1), victim,
                    $urandom_range(array.io_w - 1), trigger, forced);
      end
      array.inject(fault);
      placed++;
      interp.predict_detected(cm, MODE_RAW, found, missed);
      if (found.size() == 1) detected++;
      else $display("coupling missed: %s", fault.describe());
    end
    check(detected == placed, $sformatf("March C- detects %0d of %0d coupling faults", detected,
                                        placed));
  endfunction

  // ADDRESS DECODER
  function void test_decoder();
    amb_march_prog cm = amb_march_prog::march_cm();
    for (int kind = 0; kind < 3; kind++) begin
      for (int trial = 0; trial < 8; trial++) begin
        amb_march_interp interp = make_interp(SMALL);
        amb_fault found[$];
        amb_fault missed[$];
        int unsigned a = $urandom_range(255);
        int unsigned b;
        do b = $urandom_range(255); while (b == a);
        begin
      amb_fault_decoder fault;
      fault = new(amb_af_kind_e'(kind), a, b);
      interp.main_start.inject(fault);
    end
        interp.predict_detected(cm, MODE_REPAIRED, found, missed);
        check(found.size() == 1, $sformatf("March C- detects %s",
                                           interp.main_start.faults[0].describe()));
      end
    end
  endfunction

  // DYNAMIC FAULTS
  function void test_dynamic();
    amb_march_prog cm = amb_march_prog::march_cm();
    amb_march_prog board = amb_march_prog::checkerboard();
    amb_march_prog pair = new("55/AA");
    amb_march_prog walk = new("walking");
    amb_march_interp interp;
    amb_fault found[$];
    amb_fault missed[$];
    pair.add(ORDER_UP, "w0", BG_PAIR_55AA);
    pair.add(ORDER_UP, "r0,w0", BG_PAIR_55AA);
    walk.add(ORDER_UP, "w0", BG_PAIR_55AA, AMODE_WALKING);
    walk.add(ORDER_UP, "r0", BG_PAIR_55AA, AMODE_WALKING);
    // Write recovery: a read right after a write of other data
    interp = make_interp(SMALL);
    begin
      amb_fault_write_recovery fault;
      fault = new(3);
      interp.main_start.inject(fault);
    end
    interp.predict_detected(pair, MODE_RAW, found, missed);
    check(found.size() == 1, "55/AA pair element detects write recovery");
    interp.run(pair, MODE_REPAIRED);
    check(interp.records.size() == interp.num_words(MODE_REPAIRED) - 1,
          $sformatf("write recovery fails every read after the first (%0d)",
                    interp.records.size()));
    interp.boundary_gap = 0;
    interp.run(pair, MODE_REPAIRED);
    check(interp.records.size() == interp.num_words(MODE_REPAIRED),
          "write recovery also fails the first read when elements join back to back");
    // Read recovery: only back-to-back reads of opposite data show it
    interp = make_interp(SMALL);
    begin
      amb_fault_read_recovery fault;
      fault = new(2);
      interp.main_start.inject(fault);
    end
    interp.predict_detected(cm, MODE_RAW, found, missed);
    check(found.size() == 0, "March C- misses read recovery");
    interp.predict_detected(board, MODE_RAW, found, missed);
    check(found.size() == 1, "checkerboard detects read recovery");
    // Decoder delay on a row line, found by the walking pattern
    interp = make_interp(SMALL);
    begin
      amb_fault_decoder_delay fault;
      fault = new(4);
      interp.main_start.inject(fault);
    end
    interp.predict_detected(walk, MODE_REPAIRED, found, missed);
    check(found.size() == 1, "walking pattern detects decoder delay");
    interp = make_interp(SMALL);
    interp.predict_detected(walk, MODE_REPAIRED, found, missed);
    interp.run(walk, MODE_REPAIRED);
    check(interp.records.size() == 0, "fault-free walking pattern passes");
  endfunction

  // HAMMER
  function void test_hammer();
    amb_march_prog prog = new("hammer");
    amb_march_interp interp = make_interp(SMALL);
    prog.add(ORDER_UP, "w0");
    prog.add(ORDER_UP, "H1,h1");
    interp.param.hammer_count = 256;
    begin
      amb_fault_stuck fault;
      fault = new(word_of(interp, 10), 0, 1'b0);
      interp.main_start.inject(fault);
    end
    interp.run(prog, MODE_REPAIRED);
    check(interp.records.size() == 1 && interp.records[0].op == 1 &&
          interp.records[0].first_repeat == 0, "hammer read gives one record");
    check(interp.accesses == 256 + 256 * 512, "hammer access count");
  endfunction

  // SCHEDULE
  function void test_schedule();
    amb_sched_model model = new(amb_build(BUILD_DEFAULT));
    longint cycles = model.keyon_cycles();
    model.print();
    $display("schedule: default key-on %0d cycles", cycles);
    check(cycles >= 40960 && cycles < 40960 + 200, "key-on set by group 0");
    model = new(amb_build(BUILD_MAX));
    cycles = model.keyon_cycles();
    check(cycles >= 655360, "maximum shape key-on");
  endfunction

  function int run_all();
    errors = 0;
    checks = 0;
    test_fault_free();
    test_orders();
    test_stuck_transition();
    test_coupling();
    test_decoder();
    test_dynamic();
    test_hammer();
    test_schedule();
    return errors;
  endfunction
endclass
