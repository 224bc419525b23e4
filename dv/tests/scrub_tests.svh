// SCRUB SCOREBOARD OF ONE COLLAR
// Watches the functional port of one ECC collar at the pins and keeps the collar's scrub model in
// step: every accepted write goes into the model in acceptance order, with an armed injection
// taken where the write stores the armed lane. A read is predicted twice at its acceptance, from
// the stored word as the model has it and from the same word once scrubbed, because the test
// cannot tell whether the engine's write-back came first. A read that shows the scrubbed word
// makes the model scrub it too, so a corrected error cannot come back without a new one. Data,
// both flags and the zero bits above F are checked, and reads with an error feed the functional
// source of the report model.
typedef struct {
  longint unsigned due;
  int unsigned addr;
  amb_ecc_read_t now;
  amb_ecc_read_t later;
} amb_scrub_rd_t;

class amb_scrub_board;
  virtual amb_tb_if vif;
  amb_func_driver drv;
  amb_shape_t shape;
  int unsigned collar;
  int unsigned lat;
  logic [MAX_DATA_W-1:0] func_mask;
  amb_scrub_model model;
  amb_ecc_report report;
  amb_scrub_rd_t expect_q[$];

  // Counters
  int unsigned checked = 0;
  int unsigned ce_reads = 0;  // returned with the corrected flag
  int unsigned ue_reads = 0;
  bit ce_words[int unsigned];  // words of those reads
  int unsigned seen_scrubbed = 0;  // reads that found their word scrubbed since the error
  int unsigned injected = 0;  // writes that took an injection

  function new(virtual amb_tb_if vif, amb_func_driver drv, amb_shape_t shape, int unsigned collar,
               amb_scrub_model model);
    this.vif = vif;
    this.drv = drv;
    this.shape = shape;
    this.collar = collar;
    this.model = model;
    lat = shape_func_lat(shape);
    func_mask = (MAX_DATA_W'(1) << shape_func_w(shape)) - 1;
    report = new(shape, collar);
    drv.ecc_check = 1'b0;
  endfunction

  function void on_read(int unsigned a);
    amb_scrub_rd_t e;
    e.due = vif.cycle + lat;
    e.addr = a;
    e.now = model.read(a);
    e.later = model.read_scrubbed(a);
    expect_q.push_back(e);
  endfunction

  function void on_write(int unsigned a, logic [MAX_DATA_W-1:0] data, logic [MAX_BE_W-1:0] be);
    int unsigned lanes = amb_ecc_code::write_lanes(shape, be);
    amb_word_t flip = report.take(lanes);
    if (flip != '0) injected++;
    model.write(a, data & func_mask, lanes, flip);
  endfunction

  function bit same(amb_ecc_read_t r, logic [MAX_DATA_W-1:0] data, logic corrected,
                    logic uncorrectable);
    return data == r.data && corrected === r.corrected && uncorrectable === r.uncorrectable;
  endfunction

  function void on_return(amb_func_rsp_t rsp);
    amb_scrub_rd_t e;
    amb_ecc_read_t seen;
    logic [MAX_DATA_W-1:0] data = rsp.rd_data & func_mask;
    if (expect_q.size() == 0 || expect_q[0].due != vif.cycle) begin
      amb_report::error($sformatf("collar %0d: read data valid with no read due", collar));
      return;
    end
    e = expect_q.pop_front();
    checked++;
    amb_report::checks++;
    if (same(e.now, data, rsp.rd_corrected, rsp.rd_uncorrectable)) begin
      seen = e.now;
    end else if (same(e.later, data, rsp.rd_corrected, rsp.rd_uncorrectable)) begin
      seen = e.later;
      void'(model.scrub(e.addr));
      seen_scrubbed++;
    end else begin
      amb_report::error($sformatf(
                        "collar %0d: read of word %0d returned 0x%0h corrected %b uncorrectable %b, model 0x%0h %0b %0b, or once scrubbed 0x%0h %0b %0b",
                        collar, e.addr, data, rsp.rd_corrected, rsp.rd_uncorrectable,
                        e.now.data, e.now.corrected, e.now.uncorrectable, e.later.data,
                        e.later.corrected, e.later.uncorrectable));
      seen = e.now;
    end
    amb_report::check((rsp.rd_data & ~func_mask) == '0, $sformatf(
                      "collar %0d: read data at and above bit %0d not zero", collar,
                      shape_func_w(shape)));
    if (rsp.rd_corrected === 1'b1) begin
      ce_reads++;
      ce_words[e.addr] = 1'b1;
    end
    if (rsp.rd_uncorrectable === 1'b1) ue_reads++;
    void'(report.read_result(1'b0, e.addr, seen));
  endfunction

  task automatic run();
    amb_func_req_t req;
    amb_func_rsp_t rsp;
    forever begin
      @(negedge vif.clk);
      #2;
      req = vif.func_req[collar];
      rsp = vif.func_rsp[collar];
      if (rsp.rd_valid === 1'b1) on_return(rsp);
      else if (rsp.rd_corrected === 1'b1 || rsp.rd_uncorrectable === 1'b1)
        amb_report::error($sformatf("collar %0d: ECC flag high without read data", collar));
      else if (expect_q.size() != 0 && expect_q[0].due <= vif.cycle) begin
        amb_report::error($sformatf("collar %0d: read of word %0d not back %0d cycles after accept",
                                    collar, expect_q[0].addr, lat));
        void'(expect_q.pop_front());
      end
      // A 1R1W read and write of one word in one cycle reads first
      if (req.rd_valid === 1'b1 && rsp.rd_ready === 1'b1) on_read(int'(req.rd_addr) % shape.words);
      if (req.wr_valid === 1'b1 && rsp.wr_ready === 1'b1)
        on_write(int'(req.wr_addr) % shape.words, req.wr_data, req.wr_be);
    end
  endtask

  function bit idle();
    return expect_q.size() == 0 && drv.idle();
  endfunction
endclass

// SCRUB PATROL BASE
// A scrub model per ECC collar of the mask, taken at ONLINE_START from the main macro and its
// stuck cells, soft errors and stuck cells placed in the memory models and in the models, and
// the window words that the model and the specification's rules predict.
class amb_scrub_patrol_base extends amb_scrub_test_base;
  amb_scrub_model smodels[int unsigned];
  amb_scrub_board boards[int unsigned];
  bit started = 1'b0;

  function void boards_create(logic [63:0] which);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (!which[c]) continue;
      smodels[c] = new(cfg.shape[c], c);
      boards[c] = new(env.vif, env.func[c], cfg.shape[c], c, smodels[c]);
    end
    foreach (boards[c]) begin
      automatic amb_scrub_board b = boards[c];
      fork
        b.run();
      join_none
    end
  endfunction

  function int unsigned lane_w(int unsigned c);
    return shape_lane_w(cfg.shape[c]);
  endfunction

  function int unsigned data_w(int unsigned c);
    return ecc_data_w(cfg.shape[c].ecc);
  endfunction

  function amb_word_t lane_bit(int unsigned c, int unsigned l, int unsigned p);
    amb_word_t bits = '0;
    bits[l*lane_w(c)+p] = 1'b1;
    return bits;
  endfunction

  function logic [MAX_DATA_W-1:0] random_data(int unsigned c);
    logic [MAX_DATA_W-1:0] data;
    for (int k = 0; k < MAX_DATA_W / 32 + 1; k++) data[32*k+:32] = $urandom;
    return data & ((MAX_DATA_W'(1) << shape_func_w(cfg.shape[c])) - 1);
  endfunction

  // A codeword of random data written straight into the macro, ahead of ONLINE_START
  function void plant(int unsigned c, int unsigned a);
    amb_fault_array main = main_array(c);
    int unsigned p = smodels[c].phys(a);
    amb_word_t bits = (amb_word_t'(1) << int'(cfg.shape[c].data_bits)) - 1;
    main.cells[p] = (main.cells[p] & ~bits) | amb_ecc_code::encode(cfg.shape[c], random_data(c));
    main.enforce_all();
  endfunction

  // Soft error: stored bits of a word inverted in the macro, and in the model once it runs
  function void soft_error(int unsigned c, int unsigned a, amb_word_t bits);
    amb_fault_array main = main_array(c);
    int unsigned p = smodels[c].phys(a);
    main.cells[p] = main.cells[p] ^ bits;
    if (started) smodels[c].flip(a, bits);
  endfunction

  // A stuck cell whose value is the inverse of the stored bit, so that the word reads corrected
  function void stuck_inverse(int unsigned c, int unsigned a, int unsigned b);
    amb_fault_array main = main_array(c);
    int unsigned p = smodels[c].phys(a);
    bit v = !main.cells[p][b];
    amb_fault_stuck fault = new(p, b, v);
    main.inject(fault);
    if (started) smodels[c].add_stuck(a, b, v);
  endfunction

  // Distinct random words of [lo, hi]
  function void pick(int unsigned lo, int unsigned hi, int unsigned count, ref bit used[int unsigned],
                     output int unsigned words[$]);
    words.delete();
    while (words.size() < count) begin
      int unsigned a = $urandom_range(hi, lo);
      if (used.exists(a)) continue;
      used[a] = 1'b1;
      words.push_back(a);
    end
  endfunction

  task automatic scrub_start();
    foreach (smodels[c]) smodels[c].start(main_array(c), spare_array(c));
    started = 1'b1;
    online_start();
  endtask

  task automatic scrub_stop();
    online_stop();
    started = 1'b0;
  endtask

  // Wait until every board and its driver is idle
  task automatic quiesce(logic [63:0] which, int unsigned max_cycles = 100000);
    longint unsigned start = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      foreach (boards[c]) if (which[c] && !boards[c].idle()) all = 1'b0;
      if (all) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("functional traffic not idle after %0d cycles", max_cycles));
        break;
      end
      @(negedge env.vif.clk);
    end
    wait_clk(4);
  endtask

  function logic [31:0] inject_word(int unsigned c, int unsigned lane, bit [1:0] valid,
                                    int unsigned pos0, int unsigned pos1);
    return 32'(c) | (32'(lane) << ECC_INJ_LANE) | (32'(valid) << ECC_INJ_VALID) |
        (32'(pos0 & 8'hFF) << ECC_INJ_POS0) | (32'(pos1 & 8'hFF) << ECC_INJ_POS1);
  endfunction

  // Arm an injection of one bit, or of two with pos1, and let a directed write of every lane
  // take it
  task automatic inject_write(int unsigned c, int unsigned a, int unsigned lane, int unsigned pos0,
                              int pos1 = -1);
    int unsigned taken_earlier = boards[c].injected;
    bit [1:0] valid = pos1 < 0 ? 2'b01 : 2'b11;
    int unsigned second = pos1 < 0 ? 0 : pos1;
    reg_write_ok(REG_ECC_INJECT, inject_word(c, lane, valid, pos0, second));
    wait_clk(12);
    boards[c].report.inject_write(lane, valid, pos0, second);
    env.func[c].push_write(a, random_data(c), '1);
    quiesce(64'h1 << c);
    check(boards[c].injected == taken_earlier + 1, $sformatf(
          "collar %0d: the write of word %0d did not take the injection in the model", c, a));
  endtask

  task automatic collar_passes(int unsigned c, output int unsigned passes);
    logic [31:0] value;
    reg_read(window(c, 40), value);
    passes = value[31:16];
  endtask

  // Poll until each collar of the list has finished the given passes
  task automatic wait_collar_passes(int unsigned want[int unsigned], longint unsigned max_cycles);
    longint unsigned start = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      foreach (want[c]) begin
        int unsigned passes;
        collar_passes(c, passes);
        if (passes < want[c]) all = 1'b0;
      end
      if (all) break;
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("scrub passes not finished within %0d cycles", max_cycles));
        break;
      end
      wait_clk(500);
    end
  endtask

  // The functional snapshot after an ECC_CAPTURE against the board's report, and the online
  // snapshot returned for the caller to judge
  task automatic capture(int unsigned c, output logic [31:0] online[3]);
    amb_ecc_report r = boards[c].report;
    logic [31:0] seen[3];
    reg_write_ok(REG_ECC_CAPTURE, 32'(c));
    wait_clk(12);
    r.capture();
    for (int unsigned k = 0; k < 3; k++) begin
      reg_read(window(c, WIN_ECC_FUNC_REC + k), seen[k]);
      reg_read(window(c, WIN_ECC_ONLINE_REC + k), online[k]);
    end
    check(seen[0] == r.rec_word(0) && seen[1] == r.addr_word(0) && seen[2] == r.count_word(0),
          $sformatf("collar %0d: functional snapshot %08h %08h %08h, model %08h %08h %08h (%s)", c,
                    seen[0], seen[1], seen[2], r.rec_word(0), r.addr_word(0), r.count_word(0),
                    r.rec_text(r.snap[0], r.snap_ce[0], r.snap_ue[0])));
  endtask

  // Model against the macros, every word
  function void compare_models(string what);
    foreach (smodels[c]) begin
      string text;
      int unsigned errors = smodels[c].compare(main_array(c), spare_array(c), text);
      check(errors == 0, $sformatf("collar %0d %s: %0d words differ from the scrub model:%s", c,
                                   what, errors, text));
    end
  endfunction
endclass

// PASS TIME
// Every ECC collar of the build, with no functional traffic, at rate 0 and then at a rate of 1 to
// 3. Ahead of each start a few words of every collar take a soft error (one bit, or one in each
// of two lanes), so the first pass writes back. All accesses at the main macros are logged: the
// scrub reads must walk the words in order, one every read_lat + 2 + rate cycles, each write-back
// must come in the write-back slot with the corrected lanes only, and the reads of word 0 in
// consecutive passes must lie depth x (read_lat + 2 + rate) cycles apart, which is the
// specification's pass time (16,384 cycles on the 4,096-word collars of the default build at
// rate 0). Collars whose pass takes at most 8,192 cycles are watched for two whole passes, the
// first with write-backs and the second without; the others for one pass and the start of the
// next. After ONLINE_STOP the macros must hold the corrected words, the window counts must show
// one write-back per error word and no demand, the pass counts must equal the passes the log
// shows, and the online snapshot must be the model's of the first pass. No scrub read may set
// INT_ECC_UE, INT_ECC_CE (threshold 1) or INT_ONLINE_ERR.
class amb_test_scrub_pass_time extends amb_scrub_patrol_base;
  localparam longint unsigned TWO_PASS_LIMIT = 8192;

  task automatic phase(int unsigned rate, logic [63:0] which);
    int unsigned error_words[int unsigned][$];
    int unsigned want[int unsigned];
    amb_ecc_report expected[int unsigned];
    bit none[int unsigned];
    logic [31:0] value;
    longint unsigned start;

    // Soft errors ahead of the start, in words below depth - 1
    foreach (smodels[c]) begin
      bit used[int unsigned];
      int unsigned lanes = shape_lanes(cfg.shape[c]);
      int unsigned words[$];
      pick(0, cfg.shape[c].words - 2, 3, used, words);
      error_words[c] = words;
      foreach (words[k]) begin
        int unsigned a = words[k];
        amb_word_t bits = lane_bit(c, $urandom_range(lanes - 1), $urandom_range(lane_w(c) - 1));
        plant(c, a);
        if (k == 0 && lanes > 1)
          bits = lane_bit(c, 0, $urandom_range(lane_w(c) - 1)) |
              lane_bit(c, lanes - 1, $urandom_range(lane_w(c) - 1));
        soft_error(c, a, bits);
      end
      want[c] = smodels[c].pass_time(rate) <= TWO_PASS_LIMIT ? 3 : 2;
      main_array(c).access_log.delete();
      main_array(c).access_log_on = 1'b1;
    end
    scrub_config(rate, 4, which);
    scrub_start();
    start = env.vif.cycle;
    foreach (smodels[c]) begin
      expected[c] = new(cfg.shape[c], c);
      void'(smodels[c].pass(expected[c]));
    end

    // Until every collar has shown the wanted reads of word 0
    forever begin
      bit all = 1'b1;
      foreach (smodels[c]) begin
        amb_fault_array main = main_array(c);
        int unsigned p0 = smodels[c].phys(0);
        int unsigned seen = 0;
        foreach (main.access_log[i]) if (!main.access_log[i].write && main.access_log[i].word == p0) seen++;
        if (seen < want[c]) all = 1'b0;
      end
      if (all) break;
      if (env.vif.cycle - start > 100000) begin
        error($sformatf("rate %0d: word 0 not read often enough within 100,000 cycles", rate));
        break;
      end
      wait_clk(1000);
    end
    scrub_stop();
    foreach (smodels[c]) main_array(c).access_log_on = 1'b0;

    // The log of each collar against the pass time
    foreach (smodels[c]) begin
      amb_fault_array main = main_array(c);
      amb_scrub_model m = smodels[c];
      int unsigned depth = cfg.shape[c].words;
      longint unsigned step = longint'(cfg.shape[c].read_lat) + 2 + rate;
      longint first = -1;
      longint word0[$];
      int unsigned reads = 0;
      int unsigned ends = 0;
      int unsigned order_errors = 0;
      int unsigned slot_errors = 0;
      int unsigned writebacks = 0;
      string text = "";
      longint last_read[int unsigned];
      int unsigned placed[$] = error_words[c];
      foreach (main.access_log[i]) begin
        amb_fault_array::amb_port_access_t entry = main.access_log[i];
        int unsigned a = m.logical(entry.word);
        if (!entry.write) begin
          if (first < 0) first = entry.cycle;
          if (a != reads % depth || entry.cycle != first + longint'(reads) * longint'(step)) begin
            order_errors++;
            if (order_errors <= 3)
              text = {text, $sformatf(" read %0d of word %0d at %0d, expected word %0d at %0d;",
                                      reads, a, entry.cycle - first, reads % depth,
                                      longint'(reads) * longint'(step))};
          end
          if (a == 0) word0.push_back(entry.cycle);
          if (a == depth - 1) ends++;
          last_read[a] = entry.cycle;
          reads++;
        end else begin
          // The write-back slot, the corrected lanes only
          bit found_read = last_read.exists(a);
          bit was_error = 1'b0;
          amb_word_t lanes = '0;
          amb_word_t fixed = m.value(a);
          foreach (placed[k]) if (placed[k] == a) was_error = 1'b1;
          for (int unsigned l = 0; l < shape_lanes(cfg.shape[c]); l++) begin
            amb_word_t lane_bits = amb_ecc_code::lane_bits(cfg.shape[c], l);
            amb_word_t found_lane = (m.found[entry.word] ^ fixed) & lane_bits;
            if (cfg.shape[c].whole_word || found_lane != '0) lanes |= lane_bits;
          end
          // A macro of a whole-word collar has no write mask
          if (cfg.shape[c].whole_word) entry.mask = lanes;
          writebacks++;
          if (!found_read || !was_error || entry.cycle != last_read[a] + cfg.shape[c].read_lat + 1 ||
              entry.mask != lanes || ((entry.data ^ fixed) & lanes) != '0) begin
            slot_errors++;
            if (slot_errors <= 3)
              text = {text, $sformatf(
                      " write of word %0d at %0d (mask %0h, data %0h), expected after its read at %0d with mask %0h and data %0h;",
                      a, entry.cycle - first, entry.mask, entry.data,
                      found_read ? last_read[a] - first : -1, lanes, fixed & lanes)};
          end
        end
      end
      check(order_errors == 0 && slot_errors == 0, $sformatf(
            "collar %0d rate %0d: %0d scrub reads out of order or time, %0d write-backs out of place:%s",
            c, rate, order_errors, slot_errors, text));
      check(writebacks == error_words[c].size(), $sformatf(
            "collar %0d rate %0d: %0d write-backs at the macro, %0d soft-error words", c, rate,
            writebacks, error_words[c].size()));
      check(word0.size() >= 2, $sformatf("collar %0d rate %0d: word 0 read %0d times", c, rate,
                                         word0.size()));
      for (int k = 1; k < word0.size(); k++) begin
        longint unsigned period = word0[k] - word0[k-1];
        if (k <= 2)
          info($sformatf("collar %0d (%0d words, read latency %0d) rate %0d: pass %0d took %0d cycles, %s write-backs, specification %0d",
                       c, depth, cfg.shape[c].read_lat, rate, k, period,
                       k == 1 ? "with" : "without", m.pass_time(rate)));
        check(period == m.pass_time(rate), $sformatf(
              "collar %0d rate %0d: pass %0d took %0d cycles, the specification's pass time is %0d",
              c, rate, k, period, m.pass_time(rate)));
      end

      // Window words after the stop
      begin
        int unsigned wb;
        int unsigned demands;
        int unsigned drops;
        logic [31:0] online[3];
        logic [31:0] state;
        scrub_counts(c, wb, demands, drops);
        check(wb == error_words[c].size() && demands == 0 && drops == 0, $sformatf(
              "collar %0d rate %0d: SCRUB_WRITEBACKS %0d DEMANDS %0d DROPS %0d, expected %0d, 0, 0",
              c, rate, wb, demands, drops, error_words[c].size()));
        reg_read(window(c, 40), state);
        check(state[31:16] == ends && state[3:0] == 4'b1000, $sformatf(
              "collar %0d rate %0d: ONLINE_STATE 0x%08h, expected %0d passes, scrub mode and no error",
              c, rate, state, ends));
        reg_expect(window(c, 41), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_ERROR", c));
        reg_expect(window(c, 42), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_EXP", c));
        reg_expect(window(c, 43), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_OBS", c));
        capture(c, online);
        expected[c].capture();
        check(online[0] == expected[c].rec_word(1) && online[1] == expected[c].addr_word(1) &&
              online[2] == expected[c].count_word(1), $sformatf(
              "collar %0d rate %0d: online snapshot %08h %08h %08h, model of the first pass %08h %08h %08h (%s)",
              c, rate, online[0], online[1], online[2], expected[c].rec_word(1),
              expected[c].addr_word(1), expected[c].count_word(1),
              expected[c].rec_text(expected[c].snap[1], expected[c].snap_ce[1],
                                   expected[c].snap_ue[1])));
      end
    end
    compare_models($sformatf("after the passes at rate %0d", rate));
    reg_read(REG_ONLINE_STATUS, value);
    check(!value[1], $sformatf("rate %0d: ONLINE_STATUS 0x%08h shows an error", rate, value));
    reg_read(REG_INT_STATUS, value);
    check(!value[INT_ECC_UE] && !value[INT_ECC_CE] && !value[INT_ONLINE_ERR], $sformatf(
          "rate %0d: INT_STATUS 0x%02h, corrected scrub reads set an interrupt", rate, value));
  endtask

  virtual task run();
    logic [63:0] which = ecc_collars();
    check(which != 0, "the build has no ECC collar");
    scrub_config(0, 4, which);
    which = mask;
    boards_create(which);
    reg_write_ok(REG_ECC_CE_THRESHOLD, 32'h1);
    phase(0, which);
    phase($urandom_range(3, 1), which);
  endtask
endclass

// PATROL UNDER TRAFFIC
// Scrubbing at rate 0 with a steal threshold of 0 to 2 on every ECC collar, under random traffic
// at 90% on every port of those collars over their first words (64, or a quarter of a smaller
// collar). Every ECC collar takes errors except collar 1 of the default build, which runs clean
// for the intrusion and for counts that must stay 0. Ahead of the start the error collars get
// soft errors in hot and cold words, a stuck cell in a cold and in a hot word, and, on every
// error collar but one of a single lane (7 of the default build, 2 of the ECC sweep), an
// uncorrectable word and on a collar of two lanes a word with a corrected and an uncorrectable
// lane. Under traffic they then get, in each
// round, more soft errors, a stuck check bit, and single-bit injections taken by functional
// writes to a cold and a hot word, and in the first round a double injection into a cold word on
// the collars with uncorrectable words. A round ends when every error collar has finished two
// passes after its errors. There are three rounds where every pass at rate 0 takes at most
// 2,048 cycles (the ECC sweep) and one otherwise. After the last round, and at least 8,000
// cycles after the start, the traffic stops and the macros must hold what the model gives
// after one more pass: soft errors gone where no write came after them, stuck and uncorrectable
// words as the model has them, written words with the codeword of their data. Every read must
// have returned the model's data and flags, no access may have waited more than 2 cycles, and
// the window counts, online snapshots, ONLINE_STATE, ONLINE_STATUS and the interrupt bits must
// follow the specification's rules. Two reads of a cold stuck word then give one or two demand
// scrubs and no drop.
class amb_test_scrub_patrol extends amb_scrub_patrol_base;
  localparam int unsigned HOT_WORDS = 64;
  localparam longint unsigned MIN_TRAFFIC = 8000;  // cycles of traffic at least

  int unsigned hot[int unsigned];
  int unsigned cold_soft[int unsigned][$];
  int unsigned hot_soft[int unsigned][$];
  int unsigned ue_words[int unsigned][$];
  int unsigned cold_stuck[int unsigned][$];
  int unsigned hot_stuck[int unsigned];
  int unsigned inject_cold[int unsigned][$];
  int unsigned inject_hot[int unsigned][$];
  int unsigned early_ue[int unsigned];  // uncorrectable words placed ahead of the start
  int unsigned rounds;
  bit ue_collar[int unsigned];

  function amb_word_t one_bit(int unsigned c);
    return lane_bit(c, $urandom_range(shape_lanes(cfg.shape[c]) - 1),
                    $urandom_range(lane_w(c) - 1));
  endfunction

  function amb_word_t two_bits(int unsigned c, int unsigned l);
    int unsigned p = $urandom_range(lane_w(c) - 1);
    int unsigned q;
    do q = $urandom_range(lane_w(c) - 1); while (q == p);
    return lane_bit(c, l, p) | lane_bit(c, l, q);
  endfunction

  function int unsigned random_stored_bit(int unsigned c, bit check_bit);
    int unsigned l = $urandom_range(shape_lanes(cfg.shape[c]) - 1);
    int unsigned p = check_bit ? data_w(c) + $urandom_range(lane_w(c) - data_w(c) - 1)
                               : $urandom_range(lane_w(c) - 1);
    return l * lane_w(c) + p;
  endfunction

  task automatic set_traffic(logic [63:0] which, int unsigned util);
    foreach (boards[c]) begin
      if (!which[c]) continue;
      env.func[c].addr_lo = 0;
      env.func[c].addr_hi = hot[c] - 1;
      env.func[c].util_pct = util;
      env.func[c].random_be = 1'b1;
      env.func[c].check_waits = 1'b1;
    end
    if (util == 0) quiesce(which);
  endtask

  // Words of every kind, distinct within a collar, and the errors placed ahead of the start
  function void place_early(int unsigned c);
    bit used[int unsigned];
    int unsigned depth = cfg.shape[c].words;
    int unsigned lanes = shape_lanes(cfg.shape[c]);
    int unsigned list[$];
    hot[c] = depth / 4 < HOT_WORDS ? depth / 4 : HOT_WORDS;
    pick(hot[c], depth - 1, 3 + 2 * rounds, used, list);
    cold_soft[c] = list;
    pick(0, hot[c] - 1, 2 + rounds, used, list);
    hot_soft[c] = list;
    pick(hot[c], depth - 1, 1 + rounds, used, list);
    cold_stuck[c] = list;
    pick(0, hot[c] - 1, 1, used, list);
    hot_stuck[c] = list[0];
    pick(0, hot[c] - 1, rounds, used, list);
    inject_hot[c] = list;
    pick(hot[c], depth - 1, rounds, used, list);
    inject_cold[c] = list;
    ue_words[c].delete();
    early_ue[c] = 0;
    if (ue_collar[c]) begin
      early_ue[c] = lanes > 1 ? 2 : 1;
      pick(hot[c], depth - 1, early_ue[c] + 1, used, list);
      ue_words[c] = list;
    end
    foreach (used[a]) plant(c, a);

    for (int k = 0; k < 3; k++) soft_error(c, cold_soft[c][k], one_bit(c));
    for (int k = 0; k < 2; k++) soft_error(c, hot_soft[c][k], one_bit(c));
    if (ue_collar[c]) begin
      soft_error(c, ue_words[c][0], two_bits(c, $urandom_range(lanes - 1)));
      if (lanes > 1)
        soft_error(c, ue_words[c][1], lane_bit(c, 0, $urandom_range(lane_w(c) - 1)) |
             two_bits(c, lanes - 1));
    end
    stuck_inverse(c, cold_stuck[c][0], random_stored_bit(c, 1'b0));
    stuck_inverse(c, hot_stuck[c], random_stored_bit(c, 1'b0));
  endfunction

  // Errors of round r placed under traffic while the collar's port is quiet. The first round
  // also leaves an uncorrectable word, written with a double injection.
  task automatic place_late(int unsigned c, int unsigned r);
    int unsigned lanes = shape_lanes(cfg.shape[c]);
    set_traffic(64'h1 << c, 0);
    soft_error(c, cold_soft[c][3+2*r], one_bit(c));
    soft_error(c, cold_soft[c][4+2*r], one_bit(c));
    soft_error(c, hot_soft[c][2+r], one_bit(c));
    stuck_inverse(c, cold_stuck[c][1+r], random_stored_bit(c, 1'b1));
    inject_write(c, inject_cold[c][r], $urandom_range(lanes - 1), $urandom_range(lane_w(c) - 1));
    inject_write(c, inject_hot[c][r], $urandom_range(lanes - 1), $urandom_range(lane_w(c) - 1));
    if (r == 0 && ue_collar[c]) begin
      int unsigned p = $urandom_range(lane_w(c) - 1);
      int unsigned q;
      do q = $urandom_range(lane_w(c) - 1); while (q == p);
      inject_write(c, ue_words[c][early_ue[c]], $urandom_range(lanes - 1), p, q);
    end
    set_traffic(64'h1 << c, 90);
  endtask

  // Every word that took an error of any kind
  function bit listed(int unsigned list[$], int unsigned a);
    foreach (list[k]) if (list[k] == a) return 1'b1;
    return 1'b0;
  endfunction

  function bit error_word(int unsigned c, int unsigned a);
    if (a == hot_stuck[c]) return 1'b1;
    return listed(cold_soft[c], a) || listed(hot_soft[c], a) || listed(cold_stuck[c], a) ||
        listed(ue_words[c], a) || listed(inject_cold[c], a) || listed(inject_hot[c], a);
  endfunction

  virtual task run();
    logic [63:0] ecc = ecc_collars();
    logic [63:0] errs = '0;
    int unsigned last = 0;
    int unsigned want[int unsigned];
    int unsigned threshold = $urandom_range(2);
    longint unsigned traffic_start;
    logic [31:0] value;
    bit any_ue = 1'b0;
    check(ecc != 0, "the build has no ECC collar");
    scrub_config(0, threshold, ecc);
    ecc = mask;
    boards_create(ecc);
    // On a build of more than four ECC collars the last of the longest passes runs clean. The
    // collar left without uncorrectable words is one lane wide and not whole-word where the build
    // has one, so that a whole-word collar gets its word with both kinds of lane.
    foreach (smodels[c]) errs[c] = 1'b1;
    if (smodels.num() > 4) begin
      int clean = -1;
      foreach (smodels[c])
        if (clean < 0 || smodels[c].pass_time(0) >= smodels[clean].pass_time(0)) clean = c;
      errs[clean] = 1'b0;
    end
    foreach (smodels[c])
      if (errs[c] && !cfg.shape[c].whole_word && shape_lanes(cfg.shape[c]) == 1) last = c;
    if (errs != 0 && !errs[last])
      foreach (smodels[c]) if (errs[c]) last = c;
    // Three rounds of late errors where every pass is short, one otherwise
    rounds = 3;
    foreach (smodels[c]) if (errs[c] && smodels[c].pass_time(0) > 2048) rounds = 1;
    foreach (smodels[c]) begin
      ue_collar[c] = errs[c] && c != last;
      if (ue_collar[c]) any_ue = 1'b1;
      if (errs[c]) place_early(c);
      else hot[c] = cfg.shape[c].words / 4 < HOT_WORDS ? cfg.shape[c].words / 4 : HOT_WORDS;
    end
    info($sformatf("collars with errors 0x%0h, uncorrectable words on all but collar %0d, threshold %0d, %0d rounds",
                   errs, last, threshold, rounds));

    scrub_start();
    foreach (env.func[c]) env.func[c].reset_waits();
    set_traffic(ecc, 90);
    traffic_start = env.vif.cycle;
    wait_clk(1500);
    for (int unsigned r = 0; r < rounds; r++) begin
      foreach (smodels[c]) if (errs[c]) place_late(c, r);
      foreach (smodels[c]) begin
        int unsigned passes;
        if (!errs[c]) continue;
        collar_passes(c, passes);
        want[c] = passes + 2;
      end
      wait_collar_passes(want, 200000);
    end
    if (env.vif.cycle - traffic_start < MIN_TRAFFIC)
      wait_clk(int'(MIN_TRAFFIC - (env.vif.cycle - traffic_start)));
    traffic_stop();
    quiesce(ecc);
    report_waits(ecc, "scrubbing at rate 0 under 90% traffic");

    // Contents
    foreach (smodels[c]) begin
      int unsigned list[$];
      int unsigned left = smodels[c].pending(list);
      void'(smodels[c].pass());
      info($sformatf("collar %0d: %0d reads checked (%0d corrected, %0d uncorrectable, %0d found their word scrubbed), %0d injections taken, %0d words left to correct",
                     c, boards[c].checked, boards[c].ce_reads, boards[c].ue_reads,
                     boards[c].seen_scrubbed, boards[c].injected, left));
      check(boards[c].checked > 1000, $sformatf("collar %0d: only %0d reads checked", c,
                                                boards[c].checked));
      if (errs[c])
        check(boards[c].injected == 2 * rounds + int'(ue_collar[c]), $sformatf(
              "collar %0d: %0d injections taken, %0d expected", c, boards[c].injected,
              2 * rounds + int'(ue_collar[c])));
    end
    compare_models("after two passes from the last error");

    // Window counts and the online snapshot
    foreach (smodels[c]) begin
      int unsigned wb;
      int unsigned demands;
      int unsigned drops;
      int unsigned passes_before;
      int unsigned after;
      logic [31:0] online[3];
      logic [31:0] state;
      int unsigned ce_count;
      int unsigned ue_count;
      int unsigned lower = smodels[c].writebacks;
      scrub_counts(c, wb, demands, drops);
      info($sformatf("collar %0d: SCRUB_WRITEBACKS %0d (model at least %0d), DEMANDS %0d, DROPS %0d, %0d corrected reads of %0d words",
                     c, wb, lower, demands, drops, boards[c].ce_reads, boards[c].ce_words.num()));
      if (errs[c]) begin
        check(wb >= lower, $sformatf("collar %0d: %0d write-backs, the model made %0d", c, wb,
                                     lower));
        check(demands + drops <= boards[c].ce_reads, $sformatf(
              "collar %0d: %0d demand scrubs and %0d drops from %0d corrected reads", c, demands,
              drops, boards[c].ce_reads));
        if (boards[c].ce_words.num() <= 4)
          check(drops == 0, $sformatf("collar %0d: %0d drops with corrected reads of only %0d words",
                                      c, drops, boards[c].ce_words.num()));
      end else begin
        check(wb == 0 && demands == 0 && drops == 0, $sformatf(
              "collar %0d without errors: SCRUB_WRITEBACKS %0d DEMANDS %0d DROPS %0d", c, wb,
              demands, drops));
      end

      collar_passes(c, passes_before);
      capture(c, online);
      collar_passes(c, after);
      ce_count = online[2][15:0];
      ue_count = online[2][31:16];
      info($sformatf("collar %0d: online snapshot %08h %08h %08h over %0d to %0d passes", c,
                     online[0], online[1], online[2], passes_before, after));
      if (!errs[c]) begin
        check(online[0] == 0 && online[1] == 0 && online[2] == 0, $sformatf(
              "collar %0d without errors: online snapshot %08h %08h %08h", c, online[0],
              online[1], online[2]));
      end else begin
        int unsigned a = online[1][15:0];
        check(ce_count + ue_count >= wb, $sformatf(
              "collar %0d: %0d write-backs from %0d scrub reads with an error", c, wb,
              ce_count + ue_count));
        if (ue_collar[c]) begin
          amb_ecc_read_t r = smodels[c].read(a);
          check(online[0][31:29] == 3'b111 && listed(ue_words[c], a) && online[0][18:16] == r.lane &&
                online[0][8:0] == r.syndrome, $sformatf(
                "collar %0d: online record %08h at word %0d, expected valid, uncorrectable and overflow at one of the uncorrectable words with the model's lane %0d and syndrome 0x%0h",
                c, online[0], a, r.lane, r.syndrome));
          check(ue_count >= early_ue[c] * passes_before &&
                ue_count <= ue_words[c].size() * (after + 1), $sformatf(
                "collar %0d: %0d uncorrectable scrub reads of %0d words over %0d to %0d passes",
                c, ue_count, ue_words[c].size(), passes_before, after));
        end else begin
          check(online[0][31:29] == 3'b101 && error_word(c, a), $sformatf(
                "collar %0d: online record %08h at word %0d, expected valid, corrected and overflow at a word with an error",
                c, online[0], a));
          check(ue_count == 0, $sformatf("collar %0d: %0d uncorrectable scrub reads", c,
                                         ue_count));
        end
      end
      reg_read(window(c, 40), state);
      check(state[1] == ue_collar[c] && state[2] == ue_collar[c] && state[3], $sformatf(
            "collar %0d: ONLINE_STATE 0x%08h, expected scrub mode and error %0d", c, state,
            ue_collar[c]));
      reg_expect(window(c, 41), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_ERROR", c));
      reg_expect(window(c, 42), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_EXP", c));
      reg_expect(window(c, 43), 0, '1, VIA_APB, $sformatf("collar %0d ONLINE_OBS", c));
      reg_expect(window(c, WIN_ECC_STATE), {25'd0, 3'(cfg.shape[c].ecc), 4'd0}, 32'h71,
                 VIA_APB, $sformatf("collar %0d ECC_STATE after the capture", c));
    end
    reg_read(REG_ONLINE_STATUS, value);
    check(value[0] && value[1] == any_ue && (!any_ue || ue_collar.exists(int'(value[7:2])) &&
          ue_collar[int'(value[7:2])]), $sformatf(
          "ONLINE_STATUS 0x%08h, expected active%s", value,
          any_ue ? ", error and a collar with an uncorrectable word first" : " and no error"));
    reg_read(REG_INT_STATUS, value);
    begin
      bit func_ue = 1'b0;
      foreach (boards[c]) if (boards[c].ue_reads != 0) func_ue = 1'b1;
      check(value[INT_ONLINE_ERR] == any_ue && value[INT_ECC_UE] == func_ue &&
            !value[INT_ECC_CE], $sformatf(
            "INT_STATUS 0x%02h, expected ONLINE_ERR %0d, ECC_UE %0d and no ECC_CE", value, any_ue,
            func_ue));
    end

    // Two reads of a cold stuck word, 40 cycles apart, with the port otherwise quiet
    foreach (smodels[c]) begin
      int unsigned wb;
      int unsigned d0;
      int unsigned d1;
      int unsigned r0;
      int unsigned r1;
      int unsigned a;
      if (!errs[c]) continue;
      a = cold_stuck[c][0];
      check(smodels[c].read(a).corrected, $sformatf(
            "collar %0d: the stuck word %0d does not read corrected in the model", c, a));
      scrub_counts(c, wb, d0, r0);
      for (int k = 0; k < 2; k++) begin
        env.func[c].push_read(a);
        quiesce(64'h1 << c);
        wait_clk(40);
      end
      scrub_counts(c, wb, d1, r1);
      check(d1 >= d0 + 1 && d1 <= d0 + 2 && r1 == r0, $sformatf(
            "collar %0d: two corrected reads of word %0d gave %0d demand scrubs and %0d drops",
            c, a, d1 - d0, r1 - r0));
    end
    scrub_stop();
    compare_models("after ONLINE_STOP");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_scrub_test_create(string name);
  case (name)
    "scrub_patrol": begin
      amb_test_scrub_patrol test = new();
      return test;
    end
    "scrub_pass_time": begin
      amb_test_scrub_pass_time test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
