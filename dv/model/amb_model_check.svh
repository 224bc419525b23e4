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
  function amb_elem_t order_elem(amb_amode_e amode, bit col_fast,
                                 amb_order_e order = ORDER_UP, amb_bg_e bg = BG_SOLID);
    amb_elem_t elem = '0;
    elem.amode = amode;
    elem.col_fast = col_fast;
    elem.order = order;
    elem.bg = bg;
    return elem;
  endfunction

  function void test_orders();
    amb_march_interp interp = make_interp(SMALL);
    int unsigned seq[$];
    int unsigned down[$];
    bit seen[int unsigned];
    for (int amode = 0; amode < 4; amode++) begin
      for (int col_fast = 0; col_fast < 2; col_fast++) begin
        for (int mode = 1; mode <= 2; mode++) begin
          interp.addresses(order_elem(amb_amode_e'(amode), col_fast[0]), amb_mode_e'(mode), seq);
          seen.delete();
          foreach (seq[k]) seen[seq[k]] = 1'b1;
          check(seq.size() == interp.num_words(amb_mode_e'(mode)) &&
                seen.size() == seq.size(),
                $sformatf("order amode %0d col_fast %0d mode %0d visits each address once", amode,
                          col_fast, mode));
          interp.addresses(order_elem(amb_amode_e'(amode), col_fast[0], ORDER_DOWN),
                           amb_mode_e'(mode), down);
          down.reverse();
          check(down == seq, $sformatf("amode %0d down is the exact reverse of up", amode));
        end
      end
    end
    // Row-fast: the row steps first. SMALL has mux 4, so 64 rows in repaired mode, 66 in raw.
    interp.addresses(order_elem(AMODE_BINARY, 1'b0), MODE_REPAIRED, seq);
    check(seq[0] == 0 && seq[1] == 4 && seq[2] == 8 && seq[63] == 252 && seq[64] == 1 &&
          seq[255] == 255, "binary row-fast M(k) = (k mod rows) x mux + k / rows");
    interp.addresses(order_elem(AMODE_BINARY, 1'b0), MODE_RAW, seq);
    check(seq[65] == 260 && seq[66] == 1 && seq[263] == 263, "raw row-fast counts spare rows");
    interp.addresses(order_elem(AMODE_BINARY, 1'b1), MODE_REPAIRED, seq);
    check(seq[0] == 0 && seq[1] == 1 && seq[4] == 4 && seq[255] == 255, "column-fast M(k) = k");
    // Complement through M
    interp.addresses(order_elem(AMODE_COMPLEMENT, 1'b0), MODE_REPAIRED, seq);
    check(seq[0] == 0 && seq[1] == 255 && seq[2] == 4 && seq[3] == 251,
          "complement row-fast pairs M(j) and M(N-1-j)");
    interp.addresses(order_elem(AMODE_COMPLEMENT, 1'b1), MODE_REPAIRED, seq);
    check(seq[0] == 0 && seq[1] == 255 && seq[2] == 1 && seq[3] == 254,
          "complement column-fast pairs j and N-1-j");
    // Gray ignores col_fast
    interp.addresses(order_elem(AMODE_GRAY, 1'b0), MODE_REPAIRED, down);
    interp.addresses(order_elem(AMODE_GRAY, 1'b1), MODE_REPAIRED, seq);
    check(seq == down && seq[0] == 0 && seq[1] == 1 && seq[2] == 3 && seq[3] == 2 && seq[4] == 6,
          "gray codes as they stand, whatever col_fast");
    // LFSR of width 8 from 0, col_fast ignored
    interp.addresses(order_elem(AMODE_LFSR, 1'b0), MODE_REPAIRED, seq);
    check(seq[0] == 0 && seq[1] == 1 && seq[2] == 2 && seq[3] == 4 && seq[4] == 8 &&
          seq[5] == 17 && seq[6] == 35 && seq[7] == 71 && seq[8] == 142 && seq[9] == 28 &&
          seq[255] == 128, "LFSR width 8 sequence 0, 1, 2, 4, 8, 17, 35 ... 128");
    interp.addresses(order_elem(AMODE_LFSR, 1'b1), MODE_REPAIRED, down);
    check(seq == down, "LFSR ignores col_fast");
    // Every width: 2^n values from 0, 2^(n-1) last; without z, period 2^n - 1
    for (int unsigned bits = 6; bits <= 17; bits++) begin
      int unsigned state = 0;
      int unsigned last = 0;
      longint period = 0;
      bit visited[int unsigned];
      bit repeat_seen = 1'b0;
      for (longint k = 0; k < (longint'(1) << bits); k++) begin
        if (visited.exists(state)) repeat_seen = 1'b1;
        visited[state] = 1'b1;
        last = state;
        state = amb_march_interp::lfsr_next(state, bits);
      end
      check(!repeat_seen && state == 0 && last == (1 << (bits - 1)),
            $sformatf("LFSR width %0d runs all %0d values from 0 and ends on 2^(n-1)", bits,
                      1 << bits));
      state = 1;
      do begin
        state = amb_march_interp::lfsr_next_plain(state, bits);
        period++;
      end while (state != 1 && period < (longint'(1) << bits));
      check(period == (longint'(1) << bits) - 1, $sformatf("LFSR width %0d period %0d", bits,
                                                           period));
    end
    // LFSR of a non-power-of-two depth: width 7 for 100 words
    interp = make_interp(make_shape(100, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0));
    interp.addresses(order_elem(AMODE_LFSR, 1'b0), MODE_REPAIRED, seq);
    check(seq.size() == 100 && seq[5] == 16 && seq[6] == 32 && seq[7] == 65 && seq[8] == 3 &&
          seq[99] == 64, "LFSR of 100 words skips the states above 99");
    // Walking: b, b+1, b, b+2, ... while b + 2^(j-1) < N
    interp = make_interp(SMALL);
    interp.param.walk_base = 17'd100;
    interp.addresses(order_elem(AMODE_WALKING, 1'b0), MODE_REPAIRED, seq);
    check(seq.size() == 16 && seq[0] == 100 && seq[1] == 101 && seq[2] == 100 && seq[3] == 102 &&
          seq[14] == 100 && seq[15] == 228, "walking from 100 over 256 words: 8 pairs");
    interp.addresses(order_elem(AMODE_WALKING, 1'b1, ORDER_DOWN), MODE_REPAIRED, seq);
    check(seq[0] == 228 && seq[1] == 100 && seq[15] == 100, "walking down ends on the base");
    interp.param.walk_base = 17'd255;
    interp.addresses(order_elem(AMODE_WALKING, 1'b0), MODE_REPAIRED, seq);
    check(seq.size() == 1 && seq[0] == 255, "walking from N-1 is the base alone");
    interp.param.walk_base = 17'd300;
    interp.addresses(order_elem(AMODE_WALKING, 1'b0), MODE_REPAIRED, seq);
    check(seq.size() == 16 && seq[0] == 0 && seq[1] == 1 && seq[15] == 128,
          "walking base at or above N falls back to 0");
    interp.addresses(order_elem(AMODE_WALKING, 1'b0), MODE_RAW, seq);
    check(seq.size() == 18 && seq[0] == 0 && seq[17] == 256, "raw walking reaches the spare rows");
    // Gray order of a non-power-of-two depth visits only in-range codes
    interp = make_interp(make_shape(640, 32, PORT_SP, 2, 1, 0, 0, 8, BIRA_WORD, 0));
    interp.addresses(order_elem(AMODE_GRAY, 1'b0), MODE_REPAIRED, seq);
    seen.delete();
    foreach (seq[k]) begin
      seen[seq[k]] = 1'b1;
      check(seq[k] < 640, "gray address in range");
    end
    check(seen.size() == 640 && seq.size() == 640, "gray order covers 640 words");
  endfunction

  // LFSR PREFETCH SHORTFALL
  // The smallest depth of each width sets its worst case; 4 at width 17, and an element opens
  // with a shortfall only in width 15, going down.
  function void test_lfsr_shortfall();
    int expect_worst[18] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 2, 2, 2, 2, 3, 2, 3, 4};
    for (int unsigned bits = 6; bits <= 17; bits++) begin
      int unsigned count = bits == 6 ? 64 : (1 << (bits - 1)) + 1;
      for (int d = 0; d < 2; d++) begin
        int worst;
        int opening;
        amb_march_interp::lfsr_shortfall(count, d[0], worst, opening);
        check(worst == expect_worst[bits] && worst <= 4 &&
              opening == ((bits == 15 && d == 1) ? 2 : 0),
              $sformatf("LFSR %0d words %s: worst shortfall %0d, opening %0d", count,
                        d == 1 ? "down" : "up", worst, opening));
      end
    end
  endfunction

  // 55/AA DATA
  // The position in the up sequence decides the data: a down element starts at p = L - 1.
  function void test_pair_data();
    amb_march_interp interp = make_interp(SMALL);
    amb_march_prog prog = new("pairs");
    amb_word_t pattern_55 = 'h5555;
    amb_word_t pattern_aa = 'hAAAA;
    prog.add(ORDER_DOWN, "w0", BG_PAIR_55AA);
    prog.add(ORDER_UP, "w0", BG_PAIR_55AA, AMODE_BINARY, 1'b0);
    prog.add(ORDER_DOWN, "w1", BG_PAIR_55AA, AMODE_WALKING);
    prog.add(ORDER_UP, "w0", BG_PAIR_55AA, AMODE_WALKING);
    interp.log_on = 1'b1;
    interp.run(prog, MODE_REPAIRED);
    check(interp.access_log.size() == 256 + 256 + 16 + 16, "55/AA access count");
    if (interp.access_log.size() != 256 + 256 + 16 + 16) return;
    check(interp.access_log[0].addr == 255 && interp.access_log[0].data == pattern_aa,
          "down element: first access p = 255 writes 0xAA");
    check(interp.access_log[1].addr == 251 && interp.access_log[1].data == pattern_55,
          "down element: second access p = 254 writes 0x55");
    check(interp.access_log[256].addr == 0 && interp.access_log[256].data == pattern_55 &&
          interp.access_log[257].addr == 4 && interp.access_log[257].data == pattern_aa,
          "row-fast up element alternates although the mux select stays");
    // Walking down with polarity 1: the last partner (odd) first, the base (even) last
    check(interp.access_log[512].addr == 128 && interp.access_log[512].data == pattern_55 &&
          interp.access_log[527].addr == 0 && interp.access_log[527].data == pattern_aa,
          "walking down: partner p = 15, base p = 0, inverted");
    check(interp.access_log[528].addr == 0 && interp.access_log[528].data == pattern_55 &&
          interp.access_log[529].addr == 1 && interp.access_log[529].data == pattern_aa,
          "walking up: base 0x55, partner 0xAA");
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

  // RETENTION AND READ DISTURB
  function void test_retention_disturb();
    amb_march_prog pause_prog = new("pause");
    amb_march_prog hammer_prog = new("hammer");
    amb_march_interp interp;
    amb_fault found[$];
    amb_fault missed[$];
    pause_prog.add(ORDER_UP, "w1");
    pause_prog.add(ORDER_UP, "p");
    pause_prog.add(ORDER_UP, "r1");
    // A cell that holds 1 for 600 cycles: 256 words and a pause of 16 keep it, 1,000 lose it
    interp = make_interp(SMALL);
    begin
      amb_fault_retention fault;
      fault = new(word_of(interp, 40), 3, 1'b1, 600);
      interp.main_start.inject(fault);
    end
    interp.param.pause_cycles = 16;
    interp.predict_detected(pause_prog, MODE_REPAIRED, found, missed);
    check(found.size() == 0, "retention kept over a short pause");
    interp.param.pause_cycles = 1000;
    interp.run(pause_prog, MODE_REPAIRED);
    check(interp.records.size() == 1 && interp.records[0].elem == 2 &&
          interp.records[0].addr == 40 && interp.records[0].fail_bits == 8,
          "retention lost over a long pause, one record at element 2");
    // A cell that flips after 5 reads in a row: a hammer of 5 repeats then w0 hides it, 6 finds it
    hammer_prog.add(ORDER_UP, "w0");
    hammer_prog.add(ORDER_UP, "h0,w0");
    hammer_prog.add(ORDER_DOWN, "r0");
    interp = make_interp(SMALL);
    begin
      amb_fault_read_disturb fault;
      fault = new(word_of(interp, 9), 12, 5);
      interp.main_start.inject(fault);
    end
    interp.param.hammer_count = 5;
    interp.run(hammer_prog, MODE_REPAIRED);
    check(interp.records.size() == 0, "read disturb hidden by a hammer of 5");
    interp.param.hammer_count = 6;
    interp.run(hammer_prog, MODE_REPAIRED);
    check(interp.records.size() == 1 && interp.records[0].elem == 1 &&
          interp.records[0].op == 0 && interp.records[0].first_repeat == 5 &&
          interp.records[0].fail_bits == (1 << 12),
          "read disturb found by a hammer of 6 at repeat 5");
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

  // FUSE IMAGE
  // CRC known answers, then random images of the default build round-trip through the decoder,
  // and single changes make them corrupt with the right code.
  function void test_fuse_image();
    amb_cfg_t cfg = amb_build(BUILD_DEFAULT);
    amb_chain_map map = new(cfg);
    amb_repair_t states[];
    amb_repair_t back[];
    bit [31:0] image[$];
    bit [31:0] fuse[];
    amb_fuse_err_e err;
    int unsigned records;
    amb_fuse_state_e state;
    check(amb_fuse_image::self_check() == 0, "CRC-32 known answers");
    check(map.num_entries() == 81 && map.bits == cfg_chain_w(cfg),
          $sformatf("default chain: %0d entries, %0d bits", map.num_entries(), map.bits));
    states = new[cfg.num_collars];
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned used = 0;
      foreach (states[c]) begin
        states[c] = amb_fuse_image::random_state(cfg.shape[c], trial == 0);
        used += amb_fuse_image::used_entries(states[c]);
      end
      amb_fuse_image::encode(map, states, image);
      check(image.size() == used + 2 && image[0] == {FUSE_MAGIC, 16'(used)}, "image size and header");
      fuse = new[FUSE_WORDS];
      foreach (image[w]) fuse[w] = image[w];
      state = amb_fuse_image::decode(map, fuse, back, err, records);
      check(state == FUSE_APPLIED && err == FUSE_ERR_NONE && records == used && back == states,
            $sformatf("image of %0d records decodes to the states it was made from", used));
      fuse[1 + $urandom_range(used)] ^= 32'h1 << $urandom_range(15);
      state = amb_fuse_image::decode(map, fuse, back, err, records);
      check(state == FUSE_CORRUPT && (err == FUSE_ERR_CRC || err == FUSE_ERR_RECORD),
            "a flipped value or CRC bit is corrupt");
    end
    fuse = new[FUSE_WORDS];
    state = amb_fuse_image::decode(map, fuse, back, err, records);
    check(state == FUSE_BLANK && err == FUSE_ERR_NONE, "a blank array loads nothing");
    fuse[0] = {FUSE_MAGIC, 16'd82};
    state = amb_fuse_image::decode(map, fuse, back, err, records);
    check(state == FUSE_CORRUPT && err == FUSE_ERR_COUNT, "82 records is more than the chain");
  endfunction

  function int run_all();
    errors = 0;
    checks = 0;
    test_fault_free();
    test_orders();
    test_pair_data();
    test_lfsr_shortfall();
    test_stuck_transition();
    test_coupling();
    test_decoder();
    test_dynamic();
    test_hammer();
    test_retention_disturb();
    test_schedule();
    test_fuse_image();
    return errors;
  endfunction
endclass
