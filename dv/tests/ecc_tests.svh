// ECC SCOREBOARD OF ONE COLLAR
// Watches the functional port of one ECC collar at the pins. Every accepted write is encoded by
// the model into the stored codeword it expects, with an armed injection taken where the write
// reaches the armed lane. Every accepted read is predicted from that codeword with the test's
// stuck and transient cells applied, decoded by the model, and checked at read_lat + 1 cycles:
// data, both flags and zero bits above F. Reads with an error feed the collar's report model.
typedef struct {
  longint unsigned due;
  int unsigned addr;
  bit known;
  amb_ecc_read_t r;
} amb_ecc_expect_t;

typedef struct {
  int unsigned addr;
  int unsigned bit_index;
  int unsigned left;
} amb_ecc_transient_t;

class amb_ecc_board;
  virtual amb_tb_if vif;
  amb_func_driver drv;
  amb_shape_t shape;
  int unsigned collar;
  int unsigned lat;
  int unsigned func_w;
  int unsigned lanes;
  amb_ecc_report report;
  amb_repair_map mapping;

  amb_word_t image[int unsigned];  // stored codeword by logical word
  int unsigned known_lanes[int unsigned];
  amb_word_t stuck_mask[int unsigned];
  amb_word_t stuck_value[int unsigned];
  amb_ecc_transient_t transients[$];
  amb_ecc_expect_t expect_q[$];

  bit auto_report = 1'b1;  // feed returned errors to the report
  bit debug = 1'b0;
  bit in_reset = 1'b0;

  // Counters
  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned checked = 0;
  int unsigned ce_reads = 0;
  int unsigned ue_reads = 0;
  int unsigned func_reads[int unsigned];  // functional reads accepted per word
  longint unsigned write_cycle[int unsigned];  // cycle of the last accepted write per word
  longint unsigned last_error_cycle = 0;
  amb_ecc_expect_t last_return;

  function new(virtual amb_tb_if vif, amb_func_driver drv, amb_shape_t shape, int unsigned collar);
    this.vif = vif;
    this.drv = drv;
    this.shape = shape;
    this.collar = collar;
    lat = shape_func_lat(shape);
    func_w = shape_func_w(shape);
    lanes = shape_lanes(shape);
    report = new(shape, collar);
    mapping = new(shape);
    begin
      int unsigned which;
      if ($value$plusargs("ECC_DEBUG=%d", which)) debug = which == collar;
    end
    adapt_driver();
  endfunction

  // The driver issues the directed accesses and checks the data of reads without a flag; the
  // scoreboard checks the flags and every read with an error
  function void adapt_driver();
    drv.ecc_check = 1'b0;
    drv.util_pct = 0;
    if (drv.width != func_w || drv.lat != lat)
      amb_report::error($sformatf("collar %0d: driver width %0d and latency %0d, the shape's %0d and %0d",
                                  collar, drv.width, drv.lat, func_w, lat));
  endfunction

  function int unsigned all_lanes();
    return (1 << lanes) - 1;
  endfunction

  function logic [MAX_DATA_W-1:0] func_mask();
    return (MAX_DATA_W'(1) << func_w) - 1;
  endfunction

  function int unsigned phys(int unsigned a);
    return mapping.physical_word(a);
  endfunction

  // EXPECTED MEMORY
  function void set_word(int unsigned a, amb_word_t stored);
    image[a] = stored;
    known_lanes[a] = all_lanes();
  endfunction

  function void set_all(amb_word_t stored);
    for (int unsigned a = 0; a < shape.words; a++) set_word(a, stored);
  endfunction

  function void forget();
    image.delete();
    known_lanes.delete();
  endfunction

  function void add_stuck(int unsigned a, int unsigned bit_index, bit value);
    amb_word_t m = stuck_mask.exists(a) ? stuck_mask[a] : '0;
    amb_word_t v = stuck_value.exists(a) ? stuck_value[a] : '0;
    m[bit_index] = 1'b1;
    v[bit_index] = value;
    stuck_mask[a] = m;
    stuck_value[a] = v;
  endfunction

  function void add_transient(int unsigned a, int unsigned bit_index, int unsigned count);
    amb_ecc_transient_t t;
    t.addr = a;
    t.bit_index = bit_index;
    t.left = count;
    transients.push_back(t);
  endfunction

  function void clear_faults();
    stuck_mask.delete();
    stuck_value.delete();
    transients.delete();
  endfunction

  // Stored word a read returns now, without using up transients
  function amb_word_t peek(int unsigned a);
    amb_word_t stored = image.exists(a) ? image[a] : '0;
    if (stuck_mask.exists(a)) stored = (stored & ~stuck_mask[a]) | (stuck_value[a] & stuck_mask[a]);
    foreach (transients[k])
      if (transients[k].addr == a && transients[k].left != 0)
        stored[transients[k].bit_index] = !stored[transients[k].bit_index];
    return stored;
  endfunction

  function amb_ecc_read_t predict(int unsigned a);
    return amb_ecc_code::decode(shape, peek(a));
  endfunction

  function bit word_known(int unsigned a);
    return known_lanes.exists(a) && known_lanes[a] == all_lanes();
  endfunction

  // PORT EVENTS
  function void on_read(int unsigned a);
    amb_ecc_expect_t e;
    amb_ecc_read_t clean;
    int n;
    e.due = vif.cycle + lat;
    e.addr = a;
    e.known = word_known(a);
    e.r = predict(a);
    foreach (transients[k]) if (transients[k].addr == a && transients[k].left != 0) transients[k].left--;
    expect_q.push_back(e);
    reads++;
    func_reads[a] = (func_reads.exists(a) ? func_reads[a] : 0) + 1;
    if (!e.known)
      amb_report::error($sformatf("collar %0d: test reads word %0d, which it never wrote whole",
                                  collar, a));
    // The driver's image holds the written data, which a read with an error may not return (an
    // uncorrectable lane, or three errors in a lane that decode as one); the scoreboard checks it
    clean = amb_ecc_code::decode(shape, image.exists(a) ? image[a] : '0);
    n = drv.rd_expect.size();
    if (e.r.corrected || e.r.uncorrectable || clean.corrected || clean.uncorrectable ||
        e.r.data != clean.data || !e.known) begin
      if (n > 0 && drv.rd_expect[n-1].addr == a && drv.rd_expect[n-1].due == vif.cycle + drv.lat) begin
        drv.rd_expect[n-1].known = '0;
        drv.rd_expect[n-1].alt_known = '0;
      end else begin
        amb_report::error($sformatf(
                          "collar %0d: scoreboard found no driver read of word %0d at its accept (%0d queued)",
                          collar, a, n));
      end
    end
  endfunction

  function void on_write(int unsigned a, logic [MAX_DATA_W-1:0] data, logic [MAX_BE_W-1:0] be);
    int unsigned write_lanes = amb_ecc_code::write_lanes(shape, be);
    amb_word_t stored = amb_ecc_code::encode(shape, data & func_mask());
    amb_word_t flip = report.take(write_lanes);
    amb_word_t bits = '0;
    for (int unsigned l = 0; l < lanes; l++)
      if (write_lanes[l]) bits |= amb_ecc_code::lane_bits(shape, l);
    image[a] = ((image.exists(a) ? image[a] : '0) & ~bits) | ((stored ^ flip) & bits);
    known_lanes[a] = (known_lanes.exists(a) ? known_lanes[a] : 0) | write_lanes;
    write_cycle[a] = vif.cycle;
    writes++;
  endfunction

  function void on_return(amb_func_rsp_t rsp);
    amb_ecc_expect_t e;
    logic [MAX_DATA_W-1:0] data = rsp.rd_data;
    if (expect_q.size() == 0 || expect_q[0].due != vif.cycle) begin
      amb_report::error($sformatf("collar %0d: ECC read data valid with no read due", collar));
      return;
    end
    e = expect_q.pop_front();
    last_return = e;
    checked++;
    if (e.known) begin
      amb_report::check((data & func_mask()) == e.r.data, $sformatf(
                        "collar %0d: read of word %0d returned 0x%0h, model 0x%0h", collar, e.addr,
                        data & func_mask(), e.r.data));
      amb_report::check(rsp.rd_corrected === e.r.corrected &&
                        rsp.rd_uncorrectable === e.r.uncorrectable, $sformatf(
                        "collar %0d: read of word %0d flags corrected %0b uncorrectable %0b, model %0b %0b",
                        collar, e.addr, rsp.rd_corrected, rsp.rd_uncorrectable, e.r.corrected,
                        e.r.uncorrectable));
    end
    amb_report::check((data & ~func_mask()) == '0, $sformatf(
                      "collar %0d: read data at and above bit %0d not zero", collar, func_w));
    if (e.r.corrected || e.r.uncorrectable) begin
      last_error_cycle = vif.cycle;
      if (e.r.uncorrectable) ue_reads++;
      else ce_reads++;
      if (auto_report) void'(report.read_result(1'b0, e.addr, e.r));
    end
  endfunction

  task automatic run();
    amb_func_req_t req;
    amb_func_rsp_t rsp;
    forever begin
      @(negedge vif.clk);
      #2;
      if (vif.rst_n !== 1'b1) begin
        if (!in_reset) begin
          expect_q.delete();
          report.reset();
        end
        in_reset = 1'b1;
        continue;
      end
      in_reset = 1'b0;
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
      // Port trace of one collar with +ECC_DEBUG=<collar>
      if (debug) begin
        if (req.rd_valid === 1'b1 && rsp.rd_ready === 1'b1)
          $display("DBG %0d c%0d R %0d drvq %0d", vif.cycle, collar, req.rd_addr, drv.rd_expect.size());
        if (req.wr_valid === 1'b1 && rsp.wr_ready === 1'b1)
          $display("DBG %0d c%0d W %0d %0h be %0h", vif.cycle, collar, req.wr_addr, req.wr_data[31:0], req.wr_be);
        if (rsp.rd_valid === 1'b1) $display("DBG %0d c%0d D %0h", vif.cycle, collar, rsp.rd_data[31:0]);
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

// ECC KIT
// Scoreboards of every ECC collar and the register helpers of the ECC tests, usable from any
// test base.
class amb_ecc_kit;
  amb_test_base t;
  amb_env env;
  amb_cfg_t cfg;
  amb_ecc_board boards[int unsigned];
  int unsigned collars[$];  // ECC collars in order
  int unsigned ue_at_clear = 0;
  int unsigned ce_at_clear = 0;
  bit any_ce_set = 1'b0;  // a threshold pulse since the last clear of INT_ECC_CE

  function new(amb_test_base t);
    this.t = t;
    env = t.env;
    cfg = t.cfg;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (shape_has_ecc(cfg.shape[c])) begin
        boards[c] = new(env.vif, env.func[c], cfg.shape[c], c);
        collars.push_back(c);
      end
  endfunction

  task automatic start();
    foreach (boards[c]) begin
      automatic amb_ecc_board b = boards[c];
      fork
        b.run();
      join_none
    end
  endtask

  function logic [15:0] window(int unsigned c, int unsigned r);
    return REG_COLLAR_WINDOW + 16'(256 * c + 4 * r);
  endfunction

  function void set_threshold_model(int unsigned value);
    foreach (boards[c]) boards[c].report.threshold = value;
  endfunction

  task automatic set_threshold(int unsigned value);
    t.reg_write_ok(REG_ECC_CE_THRESHOLD, 32'(value));
    t.wait_clk(12);
    set_threshold_model(value);
  endtask

  // Functional accesses through the driver
  function logic [MAX_DATA_W-1:0] random_data();
    logic [MAX_DATA_W-1:0] data;
    for (int k = 0; k < MAX_DATA_W / 32 + 1; k++) data[32*k+:32] = $urandom;
    return data;
  endfunction

  function void write(int unsigned c, int unsigned a, logic [MAX_DATA_W-1:0] data,
                      int unsigned lanes = 32'hFFFF_FFFF);
    amb_ecc_board b = boards[c];
    int unsigned l = cfg.shape[c].whole_word ? b.all_lanes() : (lanes & b.all_lanes());
    env.func[c].push_write(a, data & b.func_mask(), amb_ecc_code::lane_be(cfg.shape[c], l));
  endfunction

  function void read(int unsigned c, int unsigned a);
    env.func[c].push_read(a);
  endfunction

  // Wait until every board and driver is idle, then for the error to reach the records
  task automatic quiesce(int unsigned max_cycles = 400000);
    longint unsigned start = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      foreach (boards[c]) if (!boards[c].idle()) all = 1'b0;
      if (all) break;
      if (env.vif.cycle - start > max_cycles) begin
        t.error($sformatf("ECC traffic not idle after %0d cycles", max_cycles));
        foreach (boards[c]) begin
          boards[c].drv.drop_all();
          boards[c].expect_q.delete();
        end
        break;
      end
      @(negedge env.vif.clk);
    end
    t.wait_clk(16);
  endtask

  // Write every word of the list with random data, all lanes
  task automatic fill(int unsigned c, int unsigned words[$]);
    foreach (words[k]) write(c, words[k], random_data());
    quiesce();
  endtask

  // REGISTERS
  function logic [31:0] inject_word(int unsigned c, int unsigned lane, bit [1:0] valid,
                                    int unsigned pos0, int unsigned pos1);
    return 32'(c) | (32'(lane) << ECC_INJ_LANE) | (32'(valid) << ECC_INJ_VALID) |
        (32'(pos0 & 8'hFF) << ECC_INJ_POS0) | (32'(pos1 & 8'hFF) << ECC_INJ_POS1);
  endfunction

  task automatic arm(int unsigned c, int unsigned lane, bit [1:0] valid, int unsigned pos0,
                     int unsigned pos1);
    t.reg_write_ok(REG_ECC_INJECT, inject_word(c, lane, valid, pos0, pos1));
    t.wait_clk(12);
    boards[c].report.inject_write(lane, valid, pos0, pos1);
  endtask

  task automatic capture(int unsigned c, amb_via_e via = VIA_APB);
    t.reg_write_ok(REG_ECC_CAPTURE, 32'(c), via);
    t.wait_clk(12);
    boards[c].report.capture();
  endtask

  // ECC_STATE, the live bits against the model
  task automatic expect_state(int unsigned c, string what, amb_via_e via = VIA_APB);
    amb_ecc_report r = boards[c].report;
    t.reg_expect(window(c, WIN_ECC_STATE), r.state_word(), r.state_mask(), via,
                 $sformatf("collar %0d ECC_STATE %s", c, what));
  endtask

  // The six snapshot words against the model
  task automatic expect_snapshot(int unsigned c, string what, amb_via_e via = VIA_APB);
    amb_ecc_report r = boards[c].report;
    logic [31:0] seen[6];
    logic [31:0] want[6];
    bit same = 1'b1;
    for (int unsigned s = 0; s < 2; s++) begin
      want[3*s] = r.rec_word(s);
      want[3*s+1] = r.addr_word(s);
      want[3*s+2] = r.count_word(s);
    end
    for (int unsigned k = 0; k < 6; k++) begin
      t.reg_read(window(c, WIN_ECC_FUNC_REC + k), seen[k], via);
      t.check(!t.last_err, $sformatf("collar %0d: window word %0d answered an error", c,
                                     WIN_ECC_FUNC_REC + k));
      if (seen[k] !== want[k]) same = 1'b0;
    end
    t.check(same, $sformatf(
            "collar %0d %s: snapshot FUNC %08h %08h %08h ONLINE %08h %08h %08h, model FUNC %08h %08h %08h (%s) ONLINE %08h %08h %08h (%s)",
            c, what, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], want[0], want[1],
            want[2], r.rec_text(r.snap[0], r.snap_ce[0], r.snap_ue[0]), want[3], want[4], want[5],
            r.rec_text(r.snap[1], r.snap_ce[1], r.snap_ue[1])));
  endtask

  // Capture and check the snapshot, then the live state that the capture cleared
  task automatic capture_check(int unsigned c, string what, amb_via_e via = VIA_APB);
    expect_state(c, {what, ", before the capture"}, via);
    capture(c, via);
    expect_snapshot(c, what, via);
    expect_state(c, {what, ", after the capture"}, via);
  endtask

  task automatic expect_valid(string what);
    logic [63:0] want = '0;
    foreach (boards[c]) want[c] = boards[c].report.live[0].valid;
    t.reg_expect(REG_ECC_VALID_LO, want[31:0], '1, VIA_APB, {"ECC_VALID_LO ", what});
    t.reg_expect(REG_ECC_VALID_HI, want[63:32], '1, VIA_APB, {"ECC_VALID_HI ", what});
  endtask

  // INT_STATUS bits 6 and 7 against the pulses the models raised since the last clear, and irq
  // with both enabled; then both cleared
  task automatic expect_ints(string what);
    logic [31:0] status;
    int unsigned ue = 0;
    int unsigned ce = 0;
    bit want_ue;
    bit want_ce;
    foreach (boards[c]) begin
      ue += boards[c].report.ue_pulses;
      ce += boards[c].report.ce_pulses;
    end
    want_ue = ue != ue_at_clear;
    want_ce = ce != ce_at_clear;
    t.reg_read(REG_INT_STATUS, status);
    t.check(status[INT_ECC_UE] == want_ue && status[INT_ECC_CE] == want_ce, $sformatf(
            "%s: INT_STATUS 0x%02h, ECC_UE %0b (%0d uncorrectable reads) and ECC_CE %0b (%0d threshold crossings) expected",
            what, status, want_ue, ue - ue_at_clear, want_ce, ce - ce_at_clear));
    t.check(env.vif.irq === (want_ue || want_ce), $sformatf(
            "%s: irq %0b with INT_ENABLE ECC_UE and ECC_CE, expected %0b", what, env.vif.irq,
            want_ue || want_ce));
    t.reg_write_ok(REG_INT_STATUS, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE));
    ue_at_clear = ue;
    ce_at_clear = ce;
  endtask

  task automatic clear_ints();
    int unsigned ue = 0;
    int unsigned ce = 0;
    foreach (boards[c]) begin
      ue += boards[c].report.ue_pulses;
      ce += boards[c].report.ce_pulses;
    end
    t.reg_write_ok(REG_INT_STATUS, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE));
    ue_at_clear = ue;
    ce_at_clear = ce;
  endtask

  // Random distinct words of collar c
  function void pick_words(int unsigned c, int unsigned count, output int unsigned words[$]);
    bit used[int unsigned];
    words.delete();
    while (words.size() < count) begin
      int unsigned a = $urandom_range(int'(cfg.shape[c].words) - 1);
      if (!used.exists(a)) begin
        used[a] = 1'b1;
        words.push_back(a);
      end
    end
  endfunction

  function int unsigned lane_w(int unsigned c);
    return amb_ecc_code::lane_w(cfg.shape[c].ecc);
  endfunction

  function int unsigned data_w(int unsigned c);
    return ecc_data_w(cfg.shape[c].ecc);
  endfunction
endclass

// ECC TEST BASE
class amb_ecc_test_base extends amb_online_test_base;
  amb_ecc_kit kit;

  task automatic ecc_setup();
    string text;
    kit = new(this);
    check(kit.collars.size() != 0, "the build has no ECC collar");
    kit.start();
    reg_write_ok(REG_INT_ENABLE, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE));
  endtask

  function amb_ecc_board board(int unsigned c);
    return kit.boards[c];
  endfunction

  function int unsigned phys(int unsigned c, int unsigned a);
    return kit.boards[c].phys(a);
  endfunction

  // A stuck cell at stored bit b of word a, in the macro and in the scoreboard
  function void stuck(int unsigned c, int unsigned a, int unsigned b, bit value);
    amb_fault_stuck fault;
    fault = new(phys(c, a), b, value);
    main_array(c).inject(fault);
    board(c).add_stuck(a, b, value);
  endfunction

  function void transient(int unsigned c, int unsigned a, int unsigned b, int unsigned count);
    amb_fault_transient fault;
    fault = new(phys(c, a), b, count);
    main_array(c).inject(fault);
    board(c).add_transient(a, b, count);
  endfunction

  // Collars of the list whose depth is at most the limit
  function void ecc_collars_upto(int unsigned depth, output int unsigned list[$]);
    list.delete();
    foreach (kit.collars[k])
      if (cfg.shape[kit.collars[k]].words <= depth) list.push_back(kit.collars[k]);
  endfunction

  function logic [63:0] mask_of(int unsigned list[$]);
    logic [63:0] m = '0;
    foreach (list[k]) m[list[k]] = 1'b1;
    return m;
  endfunction

  // March C- in repaired mode on the groups of the collars leaves every stored bit of their
  // words 0, the codeword of data 0, also in every other collar of those groups
  task automatic zero_fill(int unsigned list[$]);
    bit pass;
    logic [MAX_GROUPS-1:0] groups = groups_of(list);
    march(list, MODE_REPAIRED, pass);
    check(pass, "repaired-mode March C- to initialise the ECC collars failed");
    foreach (kit.boards[c])
      if (groups[cfg.shape[c].group]) kit.boards[c].set_all('0);
  endtask

  // Logical word of the last access of collar c's main macro in its log, or -1
  function int last_logged_word(int unsigned c);
    amb_fault_array main = main_array(c);
    int n = main.access_log.size();
    if (n == 0) return -1;
    return int'(board(c).mapping.logical_word(main.access_log[n-1].word));
  endfunction

  // Reads and writes of physical word p in collar c's main macro log, from entry from on
  function void logged(int unsigned c, int unsigned p, output int unsigned reads,
                       output int unsigned writes, output longint first_read,
                       input int unsigned from = 0);
    amb_fault_array main = main_array(c);
    reads = 0;
    writes = 0;
    first_read = -1;
    foreach (main.access_log[i]) begin
      if (i < from || main.access_log[i].word != p) continue;
      if (main.access_log[i].write) writes++;
      else begin
        if (reads == 0) first_read = main.access_log[i].cycle;
        reads++;
      end
    end
  endfunction

  function void log_on(int unsigned c, bit on);
    main_array(c).access_log_on = on;
    main_array(c).access_log.delete();
  endfunction

  // Random positions in a lane: one, or two different ones
  function int unsigned random_pos(int unsigned c);
    return $urandom_range(kit.lane_w(c) - 1);
  endfunction

  function void two_pos(int unsigned c, output int unsigned p, output int unsigned q);
    p = random_pos(c);
    do q = random_pos(c); while (q == p);
  endfunction

  // Write word a of collar c with an injection of the given positions in lane l and read it
  // back; the scoreboard checks the read
  task automatic inject_and_read(int unsigned c, int unsigned a, int unsigned l, bit [1:0] valid,
                                 int unsigned p, int unsigned q);
    kit.arm(c, l, valid, p, q);
    kit.write(c, a, kit.random_data());
    kit.read(c, a);
    kit.quiesce();
  endtask
endclass

// RANDOM TRAFFIC OVER STUCK AND TRANSIENT CELLS
// On every ECC collar, 40 words with stuck cells in data and check bits (single, two in one
// lane, one in each of two lanes) and transients of one to three reads (single, and two in one
// lane), under four rounds of 300 random reads and lane-granular writes. Every read is checked
// against the model for data and both flags; after each round the interrupt bits, irq,
// ECC_VALID, ECC_STATE and, after a capture through the APB, every snapshot word are compared
// with the model.
class amb_test_ecc_traffic extends amb_ecc_test_base;
  virtual task run();
    int unsigned region[int unsigned][$];
    int unsigned ce = 0;
    int unsigned ue = 0;
    int unsigned pulses = 0;
    ecc_setup();
    kit.set_threshold($urandom_range(6, 1));
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      kit.pick_words(c, 40, region[c]);
      foreach (region[c][j]) kit.write(c, region[c][j], kit.random_data());
    end
    kit.quiesce();

    // Stuck cells
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      int unsigned d = kit.data_w(c);
      int unsigned w = kit.lane_w(c);
      int unsigned lanes = board(c).lanes;
      int unsigned l = $urandom_range(lanes - 1);
      int unsigned p;
      int unsigned q;
      stuck(c, region[c][0], l * w + $urandom_range(d - 1), random_bit());
      stuck(c, region[c][1], l * w + d + $urandom_range(w - d - 1), random_bit());
      two_pos(c, p, q);
      stuck(c, region[c][2], l * w + p, random_bit());
      stuck(c, region[c][2], l * w + q, random_bit());
      stuck(c, region[c][3], l * w + $urandom_range(d - 1), random_bit());
      stuck(c, region[c][3], l * w + d + $urandom_range(w - d - 1), random_bit());
      if (lanes > 1) begin
        stuck(c, region[c][4], random_pos(c), random_bit());
        stuck(c, region[c][4], (lanes - 1) * w + random_pos(c), random_bit());
      end
    end

    for (int round = 0; round < 4; round++) begin
      // Transients, placed while the port is quiet
      foreach (kit.collars[k]) begin
        int unsigned c = kit.collars[k];
        int unsigned w = kit.lane_w(c);
        int unsigned l = $urandom_range(board(c).lanes - 1);
        int unsigned a;
        int unsigned p;
        int unsigned q;
        for (int j = 0; j < 3; j++)
          transient(c, region[c][5+$urandom_range(34)], l * w + random_pos(c), $urandom_range(3, 1));
        a = region[c][5+$urandom_range(34)];
        two_pos(c, p, q);
        transient(c, a, l * w + p, 2);
        transient(c, a, l * w + q, 2);
      end
      foreach (kit.collars[k]) begin
        int unsigned c = kit.collars[k];
        for (int op = 0; op < 300; op++) begin
          int unsigned a = region[c][$urandom_range(region[c].size() - 1)];
          if ($urandom_range(99) < 55) kit.read(c, a);
          else kit.write(c, a, kit.random_data(), $urandom_range(board(c).all_lanes(), 1));
        end
      end
      kit.quiesce();
      kit.expect_valid($sformatf("after round %0d", round));
      kit.expect_ints($sformatf("round %0d", round));
      foreach (kit.collars[k])
        kit.capture_check(kit.collars[k], $sformatf("round %0d", round));
      kit.expect_valid($sformatf("after the captures of round %0d", round));
    end
    foreach (kit.boards[c]) begin
      ce += kit.boards[c].ce_reads;
      ue += kit.boards[c].ue_reads;
      pulses += kit.boards[c].report.ce_pulses;
      info($sformatf("collar %0d: %0d reads checked, %0d corrected, %0d uncorrectable", c,
                     kit.boards[c].checked, kit.boards[c].ce_reads, kit.boards[c].ue_reads));
    end
    check(ce > 20 && ue > 8 && pulses > 0, $sformatf(
          "traffic made too few errors to check: %0d corrected, %0d uncorrectable, %0d ECC_CE",
          ce, ue, pulses));
  endtask
endclass

// INJECTION
// On every ECC collar: a single and a double injection, equal positions, position 1 alone, an
// arm replaced by the next, and a disarm. A read and a write that leaves the armed lane out do
// not take it; the write that writes the lane does, once, and ECC_STATE shows armed and taken.
// The small ECC collars are then armed across a repaired-mode March and an online test, which
// must not take it, and the next functional write does. Finally a word held in the CAM after a
// WORD repair and a word in a spare row after a row repair take an injection in that store.
class amb_test_ecc_inject extends amb_ecc_test_base;
  task automatic kinds(int unsigned c);
    int unsigned words[$];
    int unsigned lanes = board(c).lanes;
    int unsigned l = $urandom_range(lanes - 1);
    int unsigned other = (l + 1) % lanes;
    int unsigned p;
    int unsigned q;
    kit.pick_words(c, 8, words);
    kit.fill(c, words);

    // Single at a data bit: neither a read nor a write without the lane takes it
    p = $urandom_range(kit.data_w(c) - 1);
    kit.arm(c, l, 2'b01, p, 0);
    kit.expect_state(c, "armed");
    kit.read(c, words[0]);
    kit.quiesce();
    kit.expect_state(c, "armed, after a read");
    if (lanes > 1 && !cfg.shape[c].whole_word) begin
      kit.write(c, words[1], kit.random_data(), board(c).all_lanes() & ~(1 << l));
      kit.quiesce();
      kit.expect_state(c, "armed, after a write of the other lanes");
      check(board(c).report.armed, "model took the injection on a write without its lane");
    end
    kit.write(c, words[0], kit.random_data(), 1 << l);
    kit.quiesce();
    kit.expect_state(c, "taken");
    check(board(c).report.taken, "model did not take the injection");
    kit.read(c, words[0]);
    kit.read(c, words[0]);
    kit.quiesce();
    kit.capture_check(c, $sformatf("single injection lane %0d position %0d", l, p));

    // Double, then equal positions, then position 1 alone
    two_pos(c, p, q);
    inject_and_read(c, words[2], other, 2'b11, p, q);
    kit.capture_check(c, $sformatf("double injection lane %0d positions %0d %0d", other, p, q));
    inject_and_read(c, words[3], l, 2'b11, p, p);
    kit.capture_check(c, $sformatf("equal positions %0d", p));
    q = kit.data_w(c) + $urandom_range(kit.lane_w(c) - kit.data_w(c) - 1);
    inject_and_read(c, words[4], l, 2'b10, p, q);
    kit.capture_check(c, $sformatf("position 1 alone, check bit %0d", q));

    // A second arm replaces the first
    kit.arm(c, l, 2'b11, p, q);
    p = random_pos(c);
    inject_and_read(c, words[5], other, 2'b01, p, 0);
    kit.capture_check(c, "an arm replaced by the next");

    // Disarm: no valid position
    kit.arm(c, l, 2'b01, p, 0);
    kit.arm(c, l, 2'b00, 0, 0);
    kit.expect_state(c, "disarmed");
    kit.write(c, words[6], kit.random_data());
    kit.read(c, words[6]);
    kit.quiesce();
    kit.capture_check(c, "after a disarm");
  endtask

  // Armed across a repaired-mode March and an online test
  task automatic modes();
    int unsigned list[$];
    bit none[int unsigned];
    int unsigned pos[int unsigned];
    ecc_collars_upto(1024, list);
    foreach (list[k]) begin
      pos[list[k]] = random_pos(list[k]);
      kit.arm(list[k], 0, 2'b01, pos[list[k]], 0);
    end
    zero_fill(list);
    foreach (list[k]) kit.expect_state(list[k], "armed, after a repaired-mode March");
    online_config(0, 0, mask_of(list));
    online_start();
    wait_passes(mask_of(list), 1, 200000);
    online_stop();
    expect_int(INT_ONLINE_ERR, 1'b0, "online test over zero codewords");
    foreach (list[k]) begin
      int unsigned c = list[k];
      kit.expect_state(c, "armed, after an online test");
      kit.write(c, 5, kit.random_data());
      kit.read(c, 5);
    end
    kit.quiesce();
    foreach (list[k]) kit.capture_check(list[k], "injection taken after a March and an online test");
  endtask

  // Writes to the word the engine tests now or next, each taking a fresh injection. A write accepted
  // between the engine's first read of its word and the restore (found in the macro log) is
  // merged into the save register, and the restore must store its codeword with the injected
  // bit. A later word test of that word finds the single-bit error, counts it as an online CE
  // and restores the corrected codeword. After ONLINE_STOP the online snapshot and a read of
  // every target follow the model.
  function void engine_tests(int unsigned c, int unsigned p, output longint firsts[$],
                             output longint restores[$]);
    amb_fault_array main = main_array(c);
    int step = 0;
    firsts.delete();
    restores.delete();
    foreach (main.access_log[i]) begin
      if (main.access_log[i].word != p) continue;
      // Read, inverse write, read, restore; a lone write is functional
      case (step)
        0: if (!main.access_log[i].write) begin
          firsts.push_back(main.access_log[i].cycle);
          step = 1;
        end
        1, 3: step = main.access_log[i].write ? step + 1 : step;
        2: step = main.access_log[i].write ? 2 : 3;
        default: ;
      endcase
      if (step == 4) begin
        restores.push_back(main.access_log[i].cycle);
        step = 0;
      end
    end
  endfunction

  task automatic held_word();
    int unsigned list[$];
    int unsigned targets[int unsigned][$];
    int unsigned held = 0;
    int unsigned corrected = 0;
    int unsigned found = 0;
    amb_word_t start_image[int unsigned][int unsigned];
    ecc_collars_upto(1024, list);
    online_config(0, 0, mask_of(list));
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    foreach (list[k]) begin
      log_on(list[k], 1'b1);
      start_image[list[k]] = board(list[k]).image;
    end
    online_start();
    foreach (list[k]) board(list[k]).report.online_start();
    wait_clk(200);
    for (int trial = 0; trial < 40; trial++)
      foreach (list[k]) begin
        int unsigned c = list[k];
        int position;
        int unsigned t;
        bit seen = 1'b0;
        kit.arm(c, $urandom_range(board(c).lanes - 1), 2'b01, random_pos(c), 0);
        // The word under test now, or the next one, written at once
        position = last_logged_word(c);
        t = position < 0 ? 0 : (position + trial % 2) % cfg.shape[c].words;
        foreach (targets[c][j]) if (targets[c][j] == t) seen = 1'b1;
        if (seen) t = (t + cfg.shape[c].words / 2) % cfg.shape[c].words;
        seen = 1'b0;
        foreach (targets[c][j]) if (targets[c][j] == t) seen = 1'b1;
        if (seen) begin
          kit.arm(c, 0, 2'b00, 0, 0);
          continue;
        end
        kit.write(c, t, kit.random_data());
        kit.quiesce();
        targets[c].push_back(t);
      end
    online_stop();
    foreach (list[k]) begin
      int unsigned c = list[k];
      amb_ecc_board bd = board(c);
      longint when[$];
      int unsigned order[$];
      amb_ecc_read_t found_read[$];
      foreach (targets[c][j]) begin
        longint firsts[$];
        longint restores[$];
        longint accepted = longint'(board(c).write_cycle[targets[c][j]]);
        engine_tests(c, phys(c, targets[c][j]), firsts, restores);
        foreach (firsts[i])
          if (i < restores.size() && accepted >= firsts[i] && accepted <= restores[i]) held++;
      end
      // Every stored error the engine met: a corrected one once, as the restore removes it, an
      // uncorrectable one at every word test. A target holds its earlier codeword up to its write
      // (a first read in the write's cycle still reads it) and the injected one after it.
      foreach (bd.image[a]) begin
        longint firsts[$];
        longint restores[$];
        bit target = 1'b0;
        longint accepted;
        foreach (targets[c][j]) if (targets[c][j] == a) target = 1'b1;
        accepted = target ? longint'(bd.write_cycle[a]) : 64'h7FFF_FFFF_FFFF_FFFF;
        engine_tests(c, phys(c, a), firsts, restores);
        for (int part = 0; part < 2; part++) begin
          amb_word_t stored = part == 0 ? start_image[c][a] : bd.image[a];
          amb_ecc_read_t r = amb_ecc_code::decode(cfg.shape[c], stored);
          if (part == 1 && !target) break;
          if (!r.corrected && !r.uncorrectable) continue;
          foreach (firsts[i])
            if ((part == 0 && firsts[i] <= accepted) || (part == 1 && firsts[i] > accepted)) begin
              when.push_back(firsts[i]);
              order.push_back(a);
              found_read.push_back(r);
              if (!r.uncorrectable) begin
                // The restore writes the corrected codeword
                if (part == 1 || !target) bd.set_word(a, amb_ecc_code::encode(cfg.shape[c], r.data));
                corrected++;
                break;
              end
            end
        end
      end
      // Online errors in the order the engine found them
      while (when.size() != 0) begin
        int best = 0;
        foreach (when[i]) if (when[i] < when[best]) best = i;
        void'(bd.report.error_read(1'b1, found_read[best].uncorrectable, order[best],
                                   found_read[best].lane, found_read[best].syndrome));
        found++;
        when.delete(best);
        order.delete(best);
        found_read.delete(best);
      end
      log_on(c, 1'b0);
      foreach (targets[c][j]) kit.read(c, targets[c][j]);
    end
    info($sformatf("%0d injected writes to the word under online test met its hold window, %0d injected errors were corrected by a later word test",
                   held, corrected));
    kit.quiesce();
    check(held != 0, "no injected write met a held word");
    expect_int(INT_ONLINE_ERR, found != 0, "online test with injected functional writes");
    foreach (list[k]) kit.capture_check(list[k], "injections into words under online test");
  endtask

  // Word held in the CAM after a WORD repair
  task automatic cam_word(int unsigned c);
    amb_result_t result;
    amb_fault_stuck fault;
    bit pass;
    int unsigned x = $urandom_range(int'(cfg.shape[c].words) - 1);
    int unsigned reads;
    int unsigned writes;
    longint first;
    int unsigned collars[$] = '{c};
    fault = new(phys(c, x), $urandom_range(kit.lane_w(c) - 1), random_bit());
    main_array(c).inject(fault);
    march(collars, MODE_RAW, pass);
    fault_rows = new[cfg.num_collars];
    fault_words = new[cfg.num_collars];
    fail_ops = new[cfg.num_collars];
    maps = new[cfg.num_collars];
    model_map(c);
    check_result(c, 1, result);
    check(result.words_used == 1 && result.state.word[0] == x, $sformatf(
          "collar %0d: CAM entry for word %0d expected%s", c, x, amb_state_text(result.state)));
    repair_apply();
    board(c).set_all('0);
    board(c).image.delete(x);
    board(c).known_lanes.delete(x);
    log_on(c, 1'b1);
    inject_and_read(c, x, 0, 2'b01, random_pos(c), 0);
    kit.capture_check(c, $sformatf("injection into CAM word %0d", x));
    logged(c, phys(c, x), reads, writes, first);
    check(reads == 0 && writes == 0, $sformatf(
          "collar %0d: CAM word %0d reached the main macro (%0d reads, %0d writes)", c, x, reads,
          writes));
    log_on(c, 1'b0);
  endtask

  // Word in a spare row after a row repair: the spare-row macro holds the codeword with the
  // injected bit inverted
  task automatic spare_row_word(int unsigned c);
    amb_result_t result;
    bit pass;
    int unsigned row = $urandom_range(rows_of(c) - 1);
    int unsigned addrs[$];
    int unsigned a;
    int unsigned collars[$] = '{c};
    amb_word_t held;
    amb_word_t want;
    bad_row(c, row);
    march(collars, MODE_RAW, pass);
    fault_rows = new[cfg.num_collars];
    fault_words = new[cfg.num_collars];
    fail_ops = new[cfg.num_collars];
    maps = new[cfg.num_collars];
    model_map(c);
    check_result(c, 1, result);
    check(result.state.row_valid[0] && result.state.row[0] == row, $sformatf(
          "collar %0d: spare row 0 for row %0d expected%s", c, row, amb_state_text(result.state)));
    repair_apply();
    row_addresses(c, row, addrs);
    a = addrs[$urandom_range(addrs.size() - 1)];
    foreach (kit.boards[k])
      if (cfg.shape[k].group == cfg.shape[c].group) kit.boards[k].set_all('0);
    inject_and_read(c, a, 0, 2'b01, random_pos(c), 0);
    kit.capture_check(c, $sformatf("injection into word %0d of spare row 0", a));
    held = spare_array(c).cells[a%cfg.shape[c].mux] & ((amb_word_t'(1) << cfg.shape[c].data_bits) - 1);
    want = board(c).image[a];
    check(held == want, $sformatf(
          "collar %0d: spare-row word of word %0d holds 0x%0h, expected the injected codeword 0x%0h",
          c, a, held, want));
  endtask

  virtual task run();
    ecc_setup();
    foreach (kit.collars[k]) kinds(kit.collars[k]);
    modes();
    held_word();
    begin
      bit cam = 1'b0;
      for (int unsigned c = 0; c < int'(cfg.num_collars) && !cam; c++)
        if (shape_has_ecc(cfg.shape[c]) && cfg.shape[c].bira == BIRA_WORD) begin
          cam_word(c);
          cam = 1'b1;
        end
      if (!cam) info("no ECC collar of the build has a word CAM, so no CAM word takes an injection");
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (shape_has_ecc(s) && s.spare_rows == 1 && s.words <= 1024) begin
        spare_row_word(c);
        break;
      end
    end
    kit.expect_ints("injections");
  endtask
endclass

// RECORD RULES, SATURATION AND THE CE THRESHOLD
// On every ECC collar, words that read corrected (A, C) and uncorrectable (B, D) through
// injections, read in orders that exercise each record rule: fill, CE overflow, a UE over a CE
// record with the overflow kept, UE overflow, a CE after a UE, and a read with a CE in one lane
// and a UE in another. On the first ECC collar the threshold is then 0, 1 and 5 (raised again
// after a capture), and 0xFFFF with 65,540 corrected and 65,540 uncorrectable reads, which
// saturate both counts.
class amb_test_ecc_record_rules extends amb_ecc_test_base;
  int unsigned a_word[int unsigned];
  int unsigned b_word[int unsigned];

  task automatic read_seq(int unsigned c, int unsigned order[$], string what);
    foreach (order[k]) kit.read(c, order[k]);
    kit.quiesce();
    kit.capture_check(c, what);
  endtask

  task automatic rules(int unsigned c);
    int unsigned words[$];
    int unsigned a;
    int unsigned b;
    int unsigned c2;
    int unsigned d2;
    int unsigned p;
    int unsigned q;
    int unsigned lanes = board(c).lanes;
    int unsigned none[$];
    kit.pick_words(c, 6, words);
    kit.fill(c, words);
    a = words[0];
    b = words[1];
    c2 = words[2];
    d2 = words[3];
    a_word[c] = a;
    b_word[c] = b;
    kit.arm(c, 0, 2'b01, random_pos(c), 0);
    kit.write(c, a, kit.random_data());
    kit.quiesce();
    two_pos(c, p, q);
    kit.arm(c, lanes - 1, 2'b11, p, q);
    kit.write(c, b, kit.random_data());
    kit.quiesce();
    kit.arm(c, lanes - 1, 2'b01, random_pos(c), 0);
    kit.write(c, c2, kit.random_data());
    kit.quiesce();
    two_pos(c, p, q);
    kit.arm(c, 0, 2'b11, p, q);
    kit.write(c, d2, kit.random_data());
    kit.quiesce();
    kit.capture_check(c, "before the sequences");

    read_seq(c, '{a, c2, b, d2}, "CE, CE overflow, UE over the CE, UE overflow");
    read_seq(c, '{b, a}, "UE, then CE overflow");
    read_seq(c, '{a, b}, "CE, then a UE over it without overflow");
    read_seq(c, '{d2}, "a single UE");
    read_seq(c, '{c2}, "a single CE");
    read_seq(c, none, "no error");

    // Lane 0 corrected and the last lane uncorrectable in one read: counted once as a UE
    if (lanes > 1 && !cfg.shape[c].whole_word) begin
      int unsigned e = words[4];
      two_pos(c, p, q);
      kit.arm(c, lanes - 1, 2'b11, p, q);
      kit.write(c, e, kit.random_data());
      kit.quiesce();
      kit.arm(c, 0, 2'b01, random_pos(c), 0);
      kit.write(c, e, kit.random_data(), 1);
      kit.quiesce();
      read_seq(c, '{e}, "CE in lane 0 and UE in the last lane");
      // And two corrected lanes: the lowest is recorded
      kit.arm(c, lanes - 1, 2'b01, random_pos(c), 0);
      kit.write(c, e, kit.random_data(), 1 << (lanes - 1));
      kit.quiesce();
      read_seq(c, '{e}, "CE in lane 0 and in the last lane");
    end
  endtask

  task automatic reads(int unsigned c, int unsigned a, int unsigned n);
    for (int unsigned k = 0; k < n; k++) kit.read(c, a);
    kit.quiesce(n * 4 + 1000);
  endtask

  task automatic threshold(int unsigned c);
    int unsigned a = a_word[c];
    int unsigned b = b_word[c];
    kit.clear_ints();
    kit.set_threshold(0);
    reads(c, a, 10);
    kit.expect_ints("threshold 0, 10 corrected reads");
    kit.capture_check(c, "threshold 0");

    kit.set_threshold(1);
    reads(c, a, 1);
    kit.expect_ints("threshold 1, first corrected read");
    reads(c, a, 3);
    kit.expect_ints("threshold 1, three more corrected reads");
    kit.capture_check(c, "threshold 1");

    kit.set_threshold(5);
    reads(c, a, 4);
    kit.expect_ints("threshold 5, four corrected reads");
    reads(c, a, 1);
    kit.expect_ints("threshold 5, fifth corrected read");
    reads(c, a, 5);
    kit.expect_ints("threshold 5, five more");
    kit.capture_check(c, "threshold 5, ten reads");
    reads(c, a, 5);
    kit.expect_ints("threshold 5, five reads after a capture");
    kit.capture_check(c, "threshold 5 again");

    // Saturation
    kit.set_threshold(16'hFFFF);
    reads(c, a, 65534);
    kit.expect_ints("threshold 0xFFFF, 65,534 corrected reads");
    kit.expect_state(c, "65,534 corrected reads");
    reads(c, a, 1);
    kit.expect_ints("threshold 0xFFFF, 65,535th corrected read");
    reads(c, a, 5);
    kit.expect_ints("threshold 0xFFFF, corrected count saturated");
    reads(c, b, 65540);
    kit.expect_ints("65,540 uncorrectable reads");
    check(board(c).report.live_ce[0] == 16'hFFFF && board(c).report.live_ue[0] == 16'hFFFF,
          "model counts not saturated");
    kit.capture_check(c, "both counts saturated");
    kit.set_threshold(0);
  endtask

  virtual task run();
    ecc_setup();
    foreach (kit.collars[k]) rules(kit.collars[k]);
    kit.expect_ints("record rules");
    threshold(kit.collars[0]);
    kit.expect_valid("at the end");
  endtask
endclass

// DR-18: CAPTURE AGAINST ERRORS
// On every ECC collar: a CE at A and a capture, then a UE at B while software reads the six
// snapshot words. The snapshot reads back whole and unchanged, and the next capture holds the
// UE with B's address, lane and syndrome and counts of exactly one UE. Then the capture meets a
// corrected read at offsets from 12 cycles before to 20 cycles after the capture write: after a
// CE at P, each read counts exactly once, in the snapshot of that capture (with P, overflow
// and a count of 2) or in the next one (alone), and once a read lands in the next snapshot every
// later offset does too.
class amb_test_ecc_capture_race extends amb_ecc_test_base;
  task automatic read_words(int unsigned c, output logic [31:0] words[6]);
    for (int unsigned k = 0; k < 6; k++) reg_read(kit.window(c, WIN_ECC_FUNC_REC + k), words[k]);
  endtask

  task automatic snapshot_read_race(int unsigned c, int unsigned a, int unsigned b);
    logic [31:0] seen[6];
    logic [31:0] want[6];
    longint unsigned start;
    longint unsigned stop;
    int unsigned reads_done = 0;
    kit.read(c, a);
    kit.quiesce();
    kit.capture(c);
    for (int unsigned s = 0; s < 2; s++) begin
      want[3*s] = board(c).report.rec_word(s);
      want[3*s+1] = board(c).report.addr_word(s);
      want[3*s+2] = board(c).report.count_word(s);
    end
    start = env.vif.cycle;
    fork
      for (int unsigned k = 0; k < 6; k++) begin
        reg_read(kit.window(c, WIN_ECC_FUNC_REC + k), seen[k]);
        reads_done++;
      end
      begin
        wait (reads_done == 2);
        kit.read(c, b);
      end
    join
    stop = env.vif.cycle;
    check(board(c).ue_reads != 0 && board(c).last_error_cycle > start &&
          board(c).last_error_cycle < stop, $sformatf(
          "collar %0d: the UE read did not return while the snapshot was read", c));
    for (int unsigned k = 0; k < 6; k++)
      check(seen[k] == want[k], $sformatf(
            "collar %0d: snapshot word %0d read 0x%08h while a UE arrived, expected 0x%08h", c, k,
            seen[k], want[k]));
    kit.quiesce();
    kit.capture_check(c, "the UE that arrived while the snapshot was read");
  endtask

  // One offset: negative offsets read first
  task automatic race(int unsigned c, int unsigned p, int unsigned a, int offset,
                      output bit in_first);
    logic [31:0] first[6];
    logic [31:0] second[6];
    amb_ecc_read_t r = board(c).predict(a);
    amb_ecc_read_t rp = board(c).predict(p);
    logic [31:0] rec_p = {3'b100, 10'd0, 3'(rp.lane), 7'd0, 9'(rp.syndrome)};
    logic [31:0] rec_a = {3'b100, 10'd0, 3'(r.lane), 7'd0, 9'(r.syndrome)};
    bit err;
    kit.read(c, p);
    kit.quiesce();
    fork
      begin
        if (offset < 0) repeat (-offset) @(negedge env.vif.clk);
        env.apb.write(REG_ECC_CAPTURE, 32'(c), err, 4'hF, 0);
      end
      begin
        if (offset > 0) repeat (offset) @(negedge env.vif.clk);
        env.func[c].push_read(a);
      end
    join
    check(!err, "ECC_CAPTURE answered an error");
    kit.quiesce();
    read_words(c, first);
    reg_write_ok(REG_ECC_CAPTURE, 32'(c));
    wait_clk(12);
    read_words(c, second);
    in_first = first[2] == 32'h0000_0002;
    if (in_first)
      check(first[0] == (rec_p | 32'h2000_0000) && first[1] == p && second[0] == 0 &&
            second[1] == 0 && second[2] == 0, $sformatf(
            "collar %0d offset %0d: read counted in the first snapshot, but FUNC words %08h %08h %08h then %08h %08h %08h",
            c, offset, first[0], first[1], first[2], second[0], second[1], second[2]));
    else
      check(first[0] == rec_p && first[1] == p && first[2] == 32'h0000_0001 &&
            second[0] == rec_a && second[1] == a && second[2] == 32'h0000_0001, $sformatf(
            "collar %0d offset %0d: FUNC words %08h %08h %08h then %08h %08h %08h; one CE at %0d (record %08h) then one at %0d (record %08h) expected in one of the two",
            c, offset, first[0], first[1], first[2], second[0], second[1], second[2], p, rec_p,
            a, rec_a));
    for (int unsigned k = 3; k < 6; k++)
      check(first[k] == 0 && second[k] == 0, $sformatf(
            "collar %0d offset %0d: online snapshot word %0d not 0", c, offset, k - 3));
  endtask

  virtual task run();
    ecc_setup();
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      int unsigned words[$];
      int unsigned p;
      int unsigned q;
      bit seen_first = 1'b0;
      bit seen_second = 1'b0;
      kit.pick_words(c, 4, words);
      kit.fill(c, words);
      kit.arm(c, 0, 2'b01, random_pos(c), 0);
      kit.write(c, words[0], kit.random_data());
      kit.quiesce();
      two_pos(c, p, q);
      kit.arm(c, board(c).lanes - 1, 2'b11, p, q);
      kit.write(c, words[1], kit.random_data());
      kit.quiesce();
      kit.arm(c, 0, 2'b01, random_pos(c), 0);
      kit.write(c, words[2], kit.random_data());
      kit.quiesce();
      kit.capture(c);
      snapshot_read_race(c, words[0], words[1]);

      // The capture cycle: the scoreboard still checks every read, the test checks the records
      board(c).auto_report = 1'b0;
      for (int offset = -12; offset <= 20; offset++) begin
        bit in_first;
        race(c, words[2], words[0], offset, in_first);
        if (in_first) begin
          seen_first = 1'b1;
          check(!seen_second, $sformatf(
                "collar %0d offset %0d: read in the earlier snapshot after a smaller offset put it in the later one",
                c, offset));
        end else begin
          seen_second = 1'b1;
        end
      end
      check(seen_first && seen_second, $sformatf(
            "collar %0d: the offsets did not span the capture (earlier snapshot %0b, later %0b)",
            c, seen_first, seen_second));
      board(c).auto_report = 1'b1;
      board(c).report.capture();
      board(c).report.capture();
      kit.expect_state(c, "after the capture races");
    end
    kit.expect_ints("capture races");
  endtask
endclass

// DR-19: A PERSISTENT UE UNDER ONLINE TEST
// The small ECC collars are set to zero codewords, and word X of each gets a double injection,
// so every online pass finds it. After the first pass of every collar INT_ONLINE_ERR is cleared
// and stays clear for two more passes, while INT_ECC_UE, ECC_VALID and the functional record
// stay empty. A functional UE at Y, half a pass away from the engine, then raises ECC_UE and
// fills the functional record with Y. After ONLINE_STOP the capture holds Y in the functional
// snapshot and X in the online one, with the online UE count equal to the engine's first reads
// of X in the macro log. A second ONLINE_START raises INT_ONLINE_ERR once more, leaves the
// earlier snapshot readable, and counts again from 0.
class amb_test_ecc_online_persistent extends amb_ecc_test_base;
  int unsigned list[$];
  int unsigned x_word[int unsigned];

  // Engine first reads of X since the log was started: two reads per word test
  function int unsigned engine_reads(int unsigned c);
    int unsigned reads;
    int unsigned writes;
    longint first;
    logged(c, phys(c, x_word[c]), reads, writes, first);
    return reads / 2;
  endfunction

  task automatic wait_found(longint unsigned max_cycles);
    longint unsigned start = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      foreach (list[k]) if (engine_reads(list[k]) == 0) all = 1'b0;
      if (all) break;
      if (env.vif.cycle - start > max_cycles) begin
        error("the online test did not reach word X of every collar");
        break;
      end
      wait_clk(200);
    end
    wait_clk(40);
  endtask

  // Online snapshot of X against the model, with the count from the macro log
  function void expect_online_model(int unsigned c);
    amb_ecc_report r = board(c).report;
    amb_ecc_read_t x = board(c).predict(x_word[c]);
    int unsigned n = engine_reads(c);
    r.clear_live(amb_ecc_report::ONLINE);
    for (int unsigned k = 0; k < n; k++) void'(r.error_read(1'b1, 1'b1, x_word[c], x.lane, x.syndrome));
    info($sformatf("collar %0d: the engine read word %0d %0d times", c, x_word[c], n));
  endfunction

  virtual task run();
    logic [63:0] which;
    logic [31:0] value;
    ecc_setup();
    ecc_collars_upto(1024, list);
    which = mask_of(list);
    zero_fill(list);
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned p;
      int unsigned q;
      x_word[c] = $urandom_range(int'(cfg.shape[c].words) - 1, 16);
      two_pos(c, p, q);
      kit.arm(c, $urandom_range(board(c).lanes - 1), 2'b11, p, q);
      kit.write(c, x_word[c], kit.random_data());
    end
    kit.quiesce();
    foreach (list[k]) kit.capture(list[k]);
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    kit.clear_ints();

    // First start
    online_config(0, 0, which);
    foreach (list[k]) log_on(list[k], 1'b1);
    online_start();
    wait_found(400000);
    expect_int(INT_ONLINE_ERR, 1'b1, "first online ECC error");
    reg_read(REG_ONLINE_STATUS, value);
    begin
      longint earliest = -1;
      bit first_ok = 1'b0;
      foreach (list[k]) begin
        int unsigned reads;
        int unsigned writes;
        longint first;
        logged(list[k], phys(list[k], x_word[list[k]]), reads, writes, first);
        if (earliest < 0 || first < earliest) earliest = first;
      end
      foreach (list[k]) begin
        int unsigned reads;
        int unsigned writes;
        longint first;
        logged(list[k], phys(list[k], x_word[list[k]]), reads, writes, first);
        // Collars whose first read of X came within a few cycles of each other may report in
        // either order, because their read latencies differ
        if (first <= earliest + 4 && value[7:2] == list[k]) first_ok = 1'b1;
      end
      check(value[1] && first_ok, $sformatf(
            "ONLINE_STATUS 0x%08h: error and the collar whose word X the engine read first expected",
            value));
    end
    foreach (list[k]) begin
      logic [31:0] state;
      reg_read(window(list[k], 40), state);
      check(state[2:1] == 2'b11, $sformatf(
            "collar %0d: ONLINE_STATE 0x%08h, error and online ECC error expected", list[k], state));
      reg_expect(window(list[k], 41), 32'h0, 32'h8000_0000, VIA_APB,
                 $sformatf("collar %0d ONLINE_ERROR (no compare error)", list[k]));
    end
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    begin
      int unsigned most = 0;
      foreach (list[k]) begin
        int unsigned now;
        bit err;
        passes_of(list[k], now, err);
        if (now > most) most = now;
      end
      // The pass under way and two more
      wait_passes(which, most + 3, 800000);
    end
    expect_int(INT_ONLINE_ERR, 1'b0, "two more passes over the same UE word");
    kit.expect_ints("online passes over UE words");
    kit.expect_valid("online passes over UE words");
    foreach (list[k]) begin
      expect_online_model(list[k]);
      kit.expect_state(list[k], "online passes over a UE word");
    end

    // A functional UE half a pass away from the engine, then Y written clean again
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned words = cfg.shape[c].words;
      int position = last_logged_word(c);
      int unsigned y = (position < 0 ? 0 : position + words / 2) % words;
      int unsigned p;
      int unsigned q;
      int unsigned from = main_array(c).access_log.size();
      if (y == x_word[c]) y = (y + 1) % words;
      two_pos(c, p, q);
      inject_and_read(c, y, 0, 2'b11, p, q);
      kit.write(c, y, kit.random_data());
      kit.quiesce();
      begin
        int unsigned reads;
        int unsigned writes;
        longint first;
        logged(c, phys(c, y), reads, writes, first, from);
        check(reads == 1 && writes == 2, $sformatf(
              "collar %0d: the engine reached word %0d while it held the UE (%0d reads, %0d writes)",
              c, y, reads, writes));
      end
    end
    kit.expect_ints("functional UE during the online test");
    kit.expect_valid("functional UE during the online test");
    online_stop();
    foreach (list[k]) begin
      expect_online_model(list[k]);
      kit.capture_check(list[k], "first online start");
    end

    // Second start: one more ONLINE_ERR, the snapshot kept, the online counts from 0
    foreach (list[k]) log_on(list[k], 1'b1);
    online_start();
    foreach (list[k]) kit.expect_snapshot(list[k], "after the second ONLINE_START");
    wait_found(400000);
    expect_int(INT_ONLINE_ERR, 1'b1, "second ONLINE_START");
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    begin
      int unsigned most = 0;
      foreach (list[k]) begin
        int unsigned now;
        bit err;
        passes_of(list[k], now, err);
        if (now > most) most = now;
      end
      wait_passes(which, most + 2, 800000);
    end
    expect_int(INT_ONLINE_ERR, 1'b0, "passes after the second start");
    online_stop();
    foreach (list[k]) begin
      expect_online_model(list[k]);
      kit.capture_check(list[k], "second online start");
      log_on(list[k], 1'b0);
    end
    kit.expect_ints("end");
  endtask
endclass

// DR-20: CORE RESET IN A HOLD WINDOW
// On the smallest ECC collar, words 0 to 15 hold random data and the online test runs alone on
// it. The core reset falls in the cycle after the engine's inverse write to a random word W of
// them, so W is left inverted in every stored bit. After the reset a functional read of W
// returns the inverted data bits flagged uncorrectable in every lane, and not corrected, and the
// record, count and ECC_UE follow; the other words read back clean.
class amb_test_ecc_reset_hold extends amb_ecc_test_base;
  virtual task run();
    int unsigned list[$];
    int unsigned c;
    int unsigned w;
    int unsigned words[$];
    amb_word_t orig_word;
    amb_word_t after;
    amb_word_t data_bits;
    bit caught = 1'b0;
    longint unsigned start;
    ecc_setup();
    ecc_collars_upto(65536, list);
    c = list[0];
    foreach (list[k]) if (cfg.shape[list[k]].words < cfg.shape[c].words) c = list[k];
    list = '{c};
    zero_fill(list);
    for (int unsigned a = 0; a < 16; a++) words.push_back(a);
    kit.fill(c, words);
    w = $urandom_range(15, 2);
    orig_word = board(c).image[w];
    data_bits = (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
    online_config(0, 0, mask_of(list));
    log_on(c, 1'b1);
    command(CMD_ONLINE_START);
    check(!last_err, "ONLINE_START rejected");

    // Watch the macro log for the first write to W, which is the inverse write
    start = env.vif.cycle;
    while (!caught && env.vif.cycle - start < 20000) begin
      amb_fault_array main = main_array(c);
      @(negedge env.vif.clk);
      #1;
      foreach (main.access_log[i])
        if (main.access_log[i].write && main.access_log[i].word == phys(c, w)) caught = 1'b1;
      // Well inside the low half of the clock, so that no sampler meets the edge of rst_n
      if (caught) begin
        #100;
        env.vif.rst_n = 1'b0;
      end
    end
    check(caught, $sformatf("collar %0d: no online write to word %0d", c, w));
    wait_clk(5);
    env.release_core();
    wait_clk(40);
    log_on(c, 1'b0);
    env.forget_all();

    after = main_array(c).cells[phys(c, w)] & data_bits;
    check(after == (~orig_word & data_bits), $sformatf(
          "collar %0d: word %0d holds 0x%0h after the reset, the inverse of 0x%0h expected", c, w,
          after, orig_word));
    board(c).set_word(w, ~orig_word & data_bits);
    reg_write_ok(REG_INT_ENABLE, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE));
    kit.clear_ints();
    kit.expect_state(c, "after the core reset");
    kit.capture_check(c, "after the core reset");
    kit.read(c, w);
    kit.quiesce();
    begin
      amb_ecc_read_t r = board(c).last_return.r;
      check(board(c).last_return.addr == w && r.uncorrectable && !r.corrected, $sformatf(
            "collar %0d: the model does not find the inverted word uncorrectable", c));
      for (int unsigned l = 0; l < board(c).lanes; l++) begin
        amb_word_t data;
        int unsigned syn;
        amb_ecc_class_e kind = amb_ecc_code::decode_lane(
            cfg.shape[c].ecc, amb_ecc_code::lane_of(cfg.shape[c], ~orig_word & data_bits, l), data, syn);
        check(kind == ECC_UE, $sformatf("model: inverted lane %0d of word %0d decodes %s", l, w,
                                        kind.name()));
      end
    end
    kit.expect_ints("read of the inverted word");
    kit.expect_valid("read of the inverted word");
    kit.capture_check(c, "read of the inverted word");
    foreach (words[k]) if (words[k] != w) kit.read(c, words[k]);
    kit.quiesce();
    kit.capture_check(c, "the other words");
  endtask
endclass

// DR-21: MISREAD ON THE FIRST ONLINE READ
// The small ECC collars hold zero codewords with random data at a word V. A one-read transient
// on a random stored bit of V makes the engine's first read of V misread one bit: after a pass
// the macro still holds V's codeword, a functional read is clean, and the online snapshot holds
// one CE at V with that bit's syndrome, with no compare error. A word Z with an injected
// single-bit error is corrected in the macro by the restore, and counts as the second online CE
// of the pass, in address order. A two-bit transient in one lane
// of another word U then shows the stated write-back: U then holds the misread codeword, which
// the online record and a functional read find uncorrectable.
class amb_test_ecc_online_misread extends amb_ecc_test_base;
  int unsigned list[$];

  task automatic session(string what);
    logic [63:0] which = mask_of(list);
    online_config(0, 0, which);
    online_start();
    foreach (list[k]) board(list[k]).report.online_start();
    wait_passes(which, 2, 800000);
    online_stop();
  endtask

  virtual task run();
    int unsigned v[int unsigned];
    int unsigned u[int unsigned];
    int unsigned z[int unsigned];
    amb_fault_transient faults[int unsigned][$];
    amb_ecc_read_t misread[int unsigned];
    ecc_setup();
    ecc_collars_upto(1024, list);
    zero_fill(list);
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned words[$];
      kit.pick_words(c, 3, words);
      v[c] = words[0];
      u[c] = words[1];
      z[c] = words[2];
      kit.fill(c, words);
      kit.arm(c, $urandom_range(board(c).lanes - 1), 2'b01, random_pos(c), 0);
      kit.write(c, z[c], kit.random_data());
      kit.quiesce();
      kit.capture(c);
    end

    // One bit misread once
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned b = $urandom_range(cfg.shape[c].data_bits - 1);
      amb_fault_transient fault;
      amb_ecc_read_t r;
      amb_word_t stored = board(c).image[v[c]];
      stored[b] = !stored[b];
      r = amb_ecc_code::decode(cfg.shape[c], stored);
      fault = new(phys(c, v[c]), b, 1);
      main_array(c).inject(fault);
      faults[c].push_back(fault);
      misread[c] = r;
      info($sformatf("collar %0d: word %0d misreads stored bit %0d once", c, v[c], b));
    end
    session("one-bit misread");
    foreach (list[k]) begin
      int unsigned c = list[k];
      amb_word_t data_bits = (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
      amb_ecc_read_t stored_ce = board(c).predict(z[c]);
      // The engine walks up from word 0, and the restore removes Z's stored error
      if (v[c] < z[c]) begin
        void'(board(c).report.error_read(1'b1, 1'b0, v[c], misread[c].lane, misread[c].syndrome));
        void'(board(c).report.error_read(1'b1, 1'b0, z[c], stored_ce.lane, stored_ce.syndrome));
      end else begin
        void'(board(c).report.error_read(1'b1, 1'b0, z[c], stored_ce.lane, stored_ce.syndrome));
        void'(board(c).report.error_read(1'b1, 1'b0, v[c], misread[c].lane, misread[c].syndrome));
      end
      board(c).set_word(z[c], amb_ecc_code::encode(cfg.shape[c], stored_ce.data));
      check((main_array(c).cells[phys(c, z[c])] & data_bits) == board(c).image[z[c]], $sformatf(
            "collar %0d: word %0d holds 0x%0h after the online test, its corrected codeword 0x%0h",
            c, z[c], main_array(c).cells[phys(c, z[c])] & data_bits, board(c).image[z[c]]));
      check(faults[c][0].used(main_array(c)) == 1, $sformatf(
            "collar %0d: the transient was not read", c));
      check((main_array(c).cells[phys(c, v[c])] & data_bits) == board(c).image[v[c]], $sformatf(
            "collar %0d: word %0d holds 0x%0h after the online test, its codeword 0x%0h", c, v[c],
            main_array(c).cells[phys(c, v[c])] & data_bits, board(c).image[v[c]]));
      reg_expect(window(c, 41), 32'h0, 32'h8000_0000, VIA_APB,
                 $sformatf("collar %0d ONLINE_ERROR after a misread", c));
      reg_expect(window(c, 40), 32'h6, 32'h6, VIA_APB,
                 $sformatf("collar %0d ONLINE_STATE error and online ECC error", c));
      kit.read(c, v[c]);
      kit.read(c, z[c]);
    end
    kit.quiesce();
    foreach (list[k]) kit.capture_check(list[k], "one-bit misread and a stored CE under online test");
    expect_int(INT_ONLINE_ERR, 1'b1, "online CE");
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);

    // Two bits of one lane misread once: written back, as stated
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned w = kit.lane_w(c);
      int unsigned l = $urandom_range(board(c).lanes - 1);
      int unsigned p;
      int unsigned q;
      amb_fault_transient fault;
      amb_ecc_read_t r;
      amb_word_t stored = board(c).image[u[c]];
      two_pos(c, p, q);
      stored[l*w+p] = !stored[l*w+p];
      stored[l*w+q] = !stored[l*w+q];
      r = amb_ecc_code::decode(cfg.shape[c], stored);
      fault = new(phys(c, u[c]), l * w + p, 1);
      main_array(c).inject(fault);
      fault = new(phys(c, u[c]), l * w + q, 1);
      main_array(c).inject(fault);
      board(c).set_word(u[c], stored);
      misread[c] = r;
      log_on(c, 1'b1);
    end
    session("two-bit misread");
    foreach (list[k]) begin
      int unsigned c = list[k];
      amb_word_t data_bits = (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
      int unsigned reads;
      int unsigned writes;
      longint first;
      // Every later pass finds the written-back word again
      logged(c, phys(c, u[c]), reads, writes, first);
      check(reads >= 2, $sformatf("collar %0d: the engine did not read word %0d", c, u[c]));
      for (int unsigned n = 0; n < reads / 2; n++)
        void'(board(c).report.error_read(1'b1, 1'b1, u[c], misread[c].lane, misread[c].syndrome));
      log_on(c, 1'b0);
      check((main_array(c).cells[phys(c, u[c])] & data_bits) == board(c).image[u[c]], $sformatf(
            "collar %0d: word %0d holds 0x%0h, the misread codeword 0x%0h written back expected",
            c, u[c], main_array(c).cells[phys(c, u[c])] & data_bits, board(c).image[u[c]]));
      kit.read(c, u[c]);
    end
    kit.quiesce();
    foreach (list[k]) kit.capture_check(list[k], "two-bit misread on the first online read");
    kit.expect_ints("misreads");
  endtask
endclass

// BIST OF CHECK BITS
// On the two smallest ECC collars with spare columns: a stuck cell in a check bit is found by
// March C- in raw and in repaired mode, every record matching the model and naming only that
// check-bit IO. A stuck check-bit IO then makes functional reads corrected where it differs
// from the stored bit; a raw run allocates a spare column to it, and after REPAIR_APPLY random
// functional traffic reads back clean, with an empty snapshot and no ECC interrupt.
class amb_test_ecc_bist_checkbit extends amb_march_test_base;
  amb_ecc_kit kit;
  int unsigned list[$];
  int unsigned io[int unsigned];

  function logic [MAX_GROUPS-1:0] list_groups();
    logic [MAX_GROUPS-1:0] groups = '0;
    foreach (list[k]) groups[cfg.shape[list[k]].group] = 1'b1;
    return groups;
  endfunction

  task automatic raw_and_repaired();
    amb_march_prog prog = amb_march_prog::march_cm();
    amb_mode_e modes[2] = '{MODE_RAW, MODE_REPAIRED};
    foreach (modes[m]) begin
      bit pass;
      set_groups(list_groups(), PROG_MARCH_CM, modes[m]);
      run_collect(budget_cycles(prog, modes[m], list_groups()), pass);
      check(!pass, $sformatf("%s run over a stuck check-bit cell passed", modes[m].name()));
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
        if (!list_groups()[cfg.shape[c].group]) continue;
        void'(compare_collar(c, prog, modes[m]));
      end
      foreach (list[k]) begin
        int unsigned c = list[k];
        check(seen[c].size() != 0, $sformatf("collar %0d: no %s record of the check-bit cell", c,
                                             modes[m].name()));
        foreach (seen[c][j])
          check(seen[c][j].fail_bits == (amb_word_t'(1) << io[c]), $sformatf(
                "collar %0d: %s record names IOs 0x%0h, check-bit IO %0d expected", c,
                modes[m].name(), seen[c][j].fail_bits, io[c]));
      end
    end
  endtask

  virtual task run();
    bit pass;
    logic [31:0] value;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (shape_has_ecc(cfg.shape[c]) && cfg.shape[c].spare_cols != 0) list.push_back(c);
    list.sort() with (cfg.shape[item].words);
    while (list.size() > 2) void'(list.pop_back());
    check(list.size() != 0, "no ECC collar with spare columns");
    kit = new(this);
    kit.start();
    reg_write_ok(REG_INT_ENABLE, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE));

    // A stuck cell in a check bit
    foreach (list[k]) begin
      int unsigned c = list[k];
      amb_fault_array array = main_array(c);
      amb_fault_stuck fault;
      int unsigned l = $urandom_range(kit.boards[c].lanes - 1);
      io[c] = l * kit.lane_w(c) + kit.data_w(c) + $urandom_range(kit.lane_w(c) - kit.data_w(c) - 1);
      fault = new($urandom_range(array.words - 1), io[c], random_bit());
      array.inject(fault);
      info($sformatf("collar %0d: %s, a check bit of lane %0d", c, fault.describe(), l));
    end
    raw_and_repaired();
    foreach (list[k]) kit.capture_check(list[k], "raw and repaired runs, whose reads are not decoded");
    kit.expect_ints("raw and repaired runs");

    // A stuck check-bit IO, seen by functional reads
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned words[$];
      amb_fault_io_stuck fault;
      bit value_bit = random_bit();
      main_array(c).clear_faults();
      fault = new(io[c], value_bit);
      main_array(c).inject(fault);
      kit.pick_words(c, 8, words);
      kit.fill(c, words);
      foreach (words[j]) begin
        kit.boards[c].add_stuck(words[j], io[c], value_bit);
        kit.read(c, words[j]);
      end
    end
    kit.quiesce();
    foreach (list[k]) begin
      kit.capture_check(list[k], "stuck check-bit IO before the repair");
      kit.boards[list[k]].clear_faults();
    end
    kit.expect_ints("stuck check-bit IO before the repair");

    // Raw run, a spare column for the IO, applied
    set_groups(list_groups(), PROG_MARCH_CM, MODE_RAW);
    run_and_wait(budget_cycles(amb_march_prog::march_cm(), MODE_RAW, list_groups()), pass);
    check(!pass, "raw run over a stuck check-bit IO passed");
    wait_clk(1100);
    command(CMD_FIFO_CLEAR);
    foreach (list[k]) begin
      int unsigned c = list[k];
      bit named = 1'b0;
      reg_read(REG_COLLAR_WINDOW + 16'(256 * c + 4 * 5), value);
      check(value[0] && value[1] && value[10:8] != 0, $sformatf(
            "collar %0d: REPAIR_RESULT 0x%08h, a repairable result with a column entry expected",
            c, value));
      for (int j = 0; j < int'(cfg.shape[c].spare_cols); j++) begin
        reg_read(REG_COLLAR_WINDOW + 16'(256 * c + 4 * (12 + j)), value);
        if (value[31] && value[7:0] == io[c]) named = 1'b1;
      end
      check(named, $sformatf("collar %0d: no column entry for check-bit IO %0d", c, io[c]));
    end
    command(CMD_REPAIR_APPLY);
    check(!last_err, "REPAIR_APPLY rejected");
    wait_clk(200);
    reg_read(REG_STATUS, value);
    check(!value[ST_FUSE_BUSY], "REPAIR_APPLY still busy after 200 cycles");

    // Clean traffic through the spare column
    foreach (list[k]) begin
      int unsigned c = list[k];
      int unsigned words[$];
      kit.pick_words(c, 32, words);
      foreach (words[j]) kit.write(c, words[j], kit.random_data());
      for (int op = 0; op < 200; op++) begin
        int unsigned a = words[$urandom_range(31)];
        if ($urandom_range(1)) kit.read(c, a);
        else kit.write(c, a, kit.random_data(), $urandom_range(kit.boards[c].all_lanes(), 1));
      end
    end
    kit.quiesce();
    foreach (list[k]) begin
      kit.capture_check(list[k], "traffic after the spare column was applied");
      check(kit.boards[list[k]].checked > 50, $sformatf("collar %0d: only %0d reads checked",
                                                        list[k], kit.boards[list[k]].checked));
    end
    kit.expect_ints("traffic after the repair");
  endtask
endclass

// ECC REGISTERS
// ECC_CAPTURE and ECC_INJECT answer pslverr, set ERR_ILLEGAL_WRITE and change nothing for partial
// strobes, a collar at or above the build's count, a collar without ECC, a lane at or above the
// collar's lane count and a valid position at or above d + k; an invalid position out of range
// is accepted. ECC_CE_THRESHOLD takes partial strobes, the write-only registers read 0 and the
// read-only ones refuse writes. ECC_VALID shows each collar's live record, SHAPE1 its ECC field,
// and collars without ECC read 0 in the ECC window words. The TAP reaches capture and threshold.
class amb_test_ecc_regs extends amb_ecc_test_base;
  task automatic expect_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                string what);
    logic [31:0] value;
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    reg_write(addr, data, VIA_APB, strb);
    check(last_err, $sformatf("%s: write of 0x%08h with strobes %04b not refused", what, data,
                              strb));
    reg_read(REG_ERR_STATUS, value);
    check(value[3:0] == (4'h1 << ERR_ILLEGAL_WRITE), $sformatf(
          "%s: ERR_STATUS 0x%0h, ILLEGAL_WRITE alone expected", what, value));
  endtask

  virtual task run();
    int unsigned c0;
    int unsigned plain = cfg.num_collars;
    int unsigned words[$];
    logic [31:0] value;
    int unsigned w;
    int unsigned outside[$] = '{cfg.num_collars, cfg.num_collars + 1, 63};
    ecc_setup();
    c0 = kit.collars[0];
    w = kit.lane_w(c0);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (!shape_has_ecc(cfg.shape[c]) && plain == cfg.num_collars) plain = c;

    // SHAPE1 ECC field and the window of collars without ECC
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      reg_expect(REG_SHAPE1 + 16'(8 * c), 32'(cfg.shape[c].ecc) << 22, 32'h01C0_0000, VIA_APB,
                 $sformatf("collar %0d SHAPE1 ECC field", c));
      if (!shape_has_ecc(cfg.shape[c]))
        for (int unsigned r = WIN_ECC_STATE; r <= WIN_ECC_ONLINE_COUNT; r++)
          reg_expect(window(c, r), 32'h0, '1, VIA_APB,
                     $sformatf("collar %0d without ECC, window word %0d", c, r));
    end
    foreach (kit.collars[k]) kit.expect_state(kit.collars[k], "after reset");
    reg_expect(REG_ECC_CE_THRESHOLD, 32'h0, '1, VIA_APB, "ECC_CE_THRESHOLD after reset");
    kit.expect_valid("after reset");

    // An armed injection and a live CE record, which the refused writes must leave alone
    kit.pick_words(c0, 4, words);
    kit.fill(c0, words);
    inject_and_read(c0, words[0], 0, 2'b01, random_pos(c0), 0);
    kit.arm(c0, board(c0).lanes - 1, 2'b01, random_pos(c0), 0);
    kit.expect_state(c0, "armed with a live CE");
    kit.expect_valid("one live CE");

    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      for (int unsigned strb = 0; strb < 15; strb++) begin
        expect_refused(REG_ECC_CAPTURE, 32'(c), 4'(strb), $sformatf("ECC_CAPTURE strobes %0d", strb));
        expect_refused(REG_ECC_INJECT, kit.inject_word(c, 0, 2'b01, 0, 0), 4'(strb),
                       $sformatf("ECC_INJECT strobes %0d", strb));
      end
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, board(c).lanes, 2'b01, 0, 0), 4'hF,
                     "ECC_INJECT lane past the last");
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, 7, 2'b11, 0, 0), 4'hF,
                     "ECC_INJECT lane 7");
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, board(c).lanes, 2'b00, 0, 0), 4'hF,
                     "ECC_INJECT disarm with a lane past the last");
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, 0, 2'b01, kit.lane_w(c), 0), 4'hF,
                     "ECC_INJECT position 0 at d + k");
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, 0, 2'b10, 0, kit.lane_w(c)), 4'hF,
                     "ECC_INJECT position 1 at d + k");
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, 0, 2'b11, 0, 255), 4'hF,
                     "ECC_INJECT position 1 at 255");
    end
    foreach (kit.collars[k]) if (kit.collars[k] != c0) kit.expect_state(kit.collars[k], "after refused writes");
    foreach (outside[k]) begin
      int unsigned c = outside[k];
      expect_refused(REG_ECC_CAPTURE, 32'(c), 4'hF, $sformatf("ECC_CAPTURE collar %0d", c));
      expect_refused(REG_ECC_INJECT, kit.inject_word(c, 0, 2'b01, 0, 0), 4'hF,
                     $sformatf("ECC_INJECT collar %0d", c));
    end
    if (plain < cfg.num_collars) begin
      expect_refused(REG_ECC_CAPTURE, 32'(plain), 4'hF, $sformatf("ECC_CAPTURE collar %0d without ECC", plain));
      expect_refused(REG_ECC_INJECT, kit.inject_word(plain, 0, 2'b01, 0, 0), 4'hF,
                     $sformatf("ECC_INJECT collar %0d without ECC", plain));
    end else begin
      info("every collar of the build has ECC, so no write names a collar without it");
    end
    expect_refused(REG_ECC_VALID_LO, 32'hFFFF_FFFF, 4'hF, "ECC_VALID_LO");
    expect_refused(REG_ECC_VALID_HI, 32'hFFFF_FFFF, 4'hF, "ECC_VALID_HI");
    kit.expect_state(c0, "after the refused writes");
    kit.expect_valid("after the refused writes");
    kit.expect_snapshot(c0, "after the refused captures");

    // The armed injection is still the one taken; positions of an invalid slot are not checked
    kit.write(c0, words[1], kit.random_data());
    kit.read(c0, words[1]);
    kit.quiesce();
    kit.capture_check(c0, "the injection armed before the refused writes");
    kit.arm(c0, 0, 2'b01, w - 1, 255);
    kit.write(c0, words[2], kit.random_data());
    kit.read(c0, words[2]);
    kit.quiesce();
    kit.capture_check(c0, "the last position, with an invalid position 1 out of range");

    // Write-only registers read 0
    reg_expect(REG_ECC_CAPTURE, 32'h0, '1, VIA_APB, "ECC_CAPTURE read");
    reg_expect(REG_ECC_INJECT, 32'h0, '1, VIA_APB, "ECC_INJECT read");

    // Threshold: 16 bits, partial strobes write only their bytes
    reg_write_ok(REG_ECC_CE_THRESHOLD, 32'h1234_ABCD);
    reg_expect(REG_ECC_CE_THRESHOLD, 32'h0000_ABCD, '1, VIA_APB, "ECC_CE_THRESHOLD");
    reg_write(REG_ECC_CE_THRESHOLD, 32'h0000_5500, VIA_APB, 4'b0010);
    check(!last_err, "ECC_CE_THRESHOLD byte 1 write answered an error");
    reg_expect(REG_ECC_CE_THRESHOLD, 32'h0000_55CD, '1, VIA_APB, "ECC_CE_THRESHOLD after byte 1");
    reg_write(REG_ECC_CE_THRESHOLD, 32'h0000_0002, VIA_APB, 4'b0001);
    reg_expect(REG_ECC_CE_THRESHOLD, 32'h0000_5502, '1, VIA_APB, "ECC_CE_THRESHOLD after byte 0");
    reg_write_ok(REG_ECC_CE_THRESHOLD, 32'h2, VIA_TAP);
    reg_expect(REG_ECC_CE_THRESHOLD, 32'h2, '1, VIA_TAP, "ECC_CE_THRESHOLD through the TAP");
    wait_clk(12);
    kit.set_threshold_model(2);
    kit.clear_ints();
    reg_expect(REG_INT_ENABLE, (32'h1 << INT_ECC_UE) | (32'h1 << INT_ECC_CE), '1, VIA_APB,
               "INT_ENABLE with the ECC bits");

    // ECC_VALID bit by bit; capture through the TAP
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      int unsigned more[$];
      kit.pick_words(c, 2, more);
      kit.fill(c, more);
      inject_and_read(c, more[0], 0, 2'b01, random_pos(c), 0);
      kit.expect_valid($sformatf("CE on collar %0d", c));
    end
    foreach (kit.collars[k]) begin
      kit.capture(kit.collars[k], VIA_TAP);
      kit.expect_valid($sformatf("after the capture of collar %0d through the TAP",
                                 kit.collars[k]));
      kit.expect_snapshot(kit.collars[k], "captured through the TAP", VIA_TAP);
    end
    kit.expect_ints("ECC register test");
    reg_write_ok(REG_ECC_CE_THRESHOLD, 32'h0);
  endtask
endclass

// LANE-GRANULAR WRITES
// Every lane mask, none and all included, goes to a word that is read back after each write.
// First on words of every ECC collar, with an injection armed in the top lane that the masks
// without it leave armed; a whole-word collar gets the partial byte enables too and writes every
// lane. The macro words must then hold the model's codewords. The ECC collar with the most lanes
// then takes the masks on the word the online engine holds until each mask has met a hold
// window, a CAM word after a WORD repair takes them without reaching the main macro, and the
// words of a row moved to a spare row take them, with the spare-row macro holding the model's
// codewords.
class amb_test_ecc_lane_writes extends amb_ecc_test_base;
  int unsigned partial = 0;  // writes of some but not all lanes
  int unsigned empty = 0;  // writes of no lane

  function amb_word_t stored_bits(int unsigned c);
    return (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
  endfunction

  // Random data with the byte enables of the lane mask, then a read of the word
  function void lane_write(int unsigned c, int unsigned a, int unsigned lanes, bit read = 1'b1);
    env.func[c].push_write(a, kit.random_data() & board(c).func_mask(),
                           amb_ecc_code::lane_be(cfg.shape[c], lanes));
    if (read) kit.read(c, a);
    if (!cfg.shape[c].whole_word) begin
      if (lanes == 0) empty++;
      else if (lanes != board(c).all_lanes()) partial++;
    end
  endfunction

  function void every_mask(int unsigned c, int unsigned a);
    int unsigned masks[$];
    for (int unsigned m = 0; m <= board(c).all_lanes(); m++) masks.push_back(m);
    masks.shuffle();
    foreach (masks[k]) lane_write(c, a, masks[k]);
  endfunction

  // ECC collar without the whole-word flag with the most lanes, then the fewest words, then the
  // fewest spare rows; with spare rows only if asked
  function int pick_collar(bit need_spare_row);
    int best = -1;
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      amb_shape_t s = cfg.shape[c];
      amb_shape_t b;
      if (s.whole_word || (need_spare_row && s.spare_rows == 0)) continue;
      if (best < 0) begin
        best = c;
        continue;
      end
      b = cfg.shape[best];
      if (shape_lanes(s) > shape_lanes(b) ||
          (shape_lanes(s) == shape_lanes(b) &&
           (s.words < b.words || (s.words == b.words && s.spare_rows < b.spare_rows))))
        best = c;
    end
    return best;
  endfunction

  // Hold windows of physical word p in the main macro log: the engine's first read, inverse
  // write, second read and restore
  function bit in_window(int unsigned c, int unsigned p, longint cycle);
    amb_fault_array main = main_array(c);
    int step = 0;
    longint first = 0;
    foreach (main.access_log[i]) begin
      if (main.access_log[i].word != p) continue;
      case (step)
        0:
        if (!main.access_log[i].write) begin
          first = main.access_log[i].cycle;
          step = 1;
        end
        1, 3: step = main.access_log[i].write ? step + 1 : step;
        2: step = main.access_log[i].write ? 2 : 3;
        default: ;
      endcase
      if (step == 4) begin
        if (cycle >= first && cycle <= main.access_log[i].cycle) return 1'b1;
        step = 0;
      end
    end
    return 1'b0;
  endfunction

  // MACRO WORDS
  task automatic macro_words();
    int unsigned words[int unsigned][$];
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      kit.pick_words(c, 4, words[c]);
      kit.fill(c, words[c]);
    end
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      kit.arm(c, board(c).lanes - 1, 2'b01, random_pos(c), 0);
      // Ascending, so that every mask without the top lane comes before the write that takes it
      for (int unsigned m = 0; m <= board(c).all_lanes(); m++) lane_write(c, words[c][0], m);
      for (int j = 1; j < words[c].size(); j++) every_mask(c, words[c][j]);
    end
    kit.quiesce();
    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      check(board(c).report.taken, $sformatf("collar %0d: model did not take the injection", c));
      kit.expect_state(c, "after every lane mask");
      foreach (words[c][j]) begin
        int unsigned a = words[c][j];
        amb_word_t held = main_array(c).cells[phys(c, a)] & stored_bits(c);
        check(held == board(c).image[a], $sformatf(
              "collar %0d: macro word of word %0d holds 0x%0h, model 0x%0h", c, a, held,
              board(c).image[a]));
      end
      kit.capture_check(c, "every lane mask on macro words");
    end
    kit.expect_ints("every lane mask on macro words");
  endtask

  // WORD HELD BY THE ONLINE TEST
  task automatic held_words(int unsigned c);
    int unsigned list[$] = '{c};
    int unsigned all = board(c).all_lanes();
    int unsigned met[int unsigned];  // writes inside a hold window by lane mask
    bit targets[int unsigned];
    int trial = 0;
    zero_fill(list);
    online_config(0, 0, mask_of(list));
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    log_on(c, 1'b1);
    online_start();
    board(c).report.online_start();
    wait_clk(200);
    // Functional reads would reach the macro log, so the words are read after the stop
    while (trial < 400 && met.size() <= all) begin
      int unsigned m = trial % (all + 1);
      int position = last_logged_word(c);
      int unsigned t = position < 0 ? 0 : (position + (trial / (all + 1)) % 2) % cfg.shape[c].words;
      lane_write(c, t, m, 1'b0);
      kit.quiesce();
      targets[t] = 1'b1;
      if (in_window(c, phys(c, t), longint'(board(c).write_cycle[t])))
        met[m] = (met.exists(m) ? met[m] : 0) + 1;
      trial++;
    end
    online_stop();
    log_on(c, 1'b0);
    info($sformatf("collar %0d: %0d writes to the word under online test, %0d lane masks of %0d met a hold window",
                   c, trial, met.size(), all + 1));
    for (int unsigned m = 0; m <= all; m++)
      check(met.exists(m), $sformatf("collar %0d: no write of lane mask %0d met a hold window", c,
                                     m));
    expect_int(INT_ONLINE_ERR, 1'b0, "online test with lane writes to the held word");
    foreach (targets[t]) begin
      amb_word_t held = main_array(c).cells[phys(c, t)] & stored_bits(c);
      check(held == board(c).image[t], $sformatf(
            "collar %0d: macro word of word %0d holds 0x%0h after the online test, model 0x%0h", c,
            t, held, board(c).image[t]));
      kit.read(c, t);
    end
    kit.quiesce();
    kit.capture_check(c, "lane masks written to the held word");
  endtask

  // CAM WORD
  task automatic cam_word(int unsigned c);
    amb_result_t result;
    amb_fault_stuck fault;
    bit pass;
    int unsigned x = $urandom_range(int'(cfg.shape[c].words) - 1);
    int unsigned collars[$] = '{c};
    int unsigned reads;
    int unsigned writes;
    longint first;
    fault = new(phys(c, x), $urandom_range(int'(cfg.shape[c].data_bits) - 1), random_bit());
    main_array(c).inject(fault);
    march(collars, MODE_RAW, pass);
    fault_rows = new[cfg.num_collars];
    fault_words = new[cfg.num_collars];
    fail_ops = new[cfg.num_collars];
    maps = new[cfg.num_collars];
    model_map(c);
    check_result(c, 1, result);
    check(result.words_used == 1 && result.state.word[0] == x, $sformatf(
          "collar %0d: CAM entry for word %0d expected%s", c, x, amb_state_text(result.state)));
    repair_apply();
    foreach (kit.boards[k]) if (cfg.shape[k].group == cfg.shape[c].group) kit.boards[k].set_all('0);
    board(c).image.delete(x);
    board(c).known_lanes.delete(x);
    log_on(c, 1'b1);
    lane_write(c, x, board(c).all_lanes());
    every_mask(c, x);
    lane_write(c, x, 0);
    kit.quiesce();
    kit.capture_check(c, $sformatf("every lane mask on CAM word %0d", x));
    logged(c, phys(c, x), reads, writes, first);
    check(reads == 0 && writes == 0, $sformatf(
          "collar %0d: CAM word %0d reached the main macro (%0d reads, %0d writes)", c, x, reads,
          writes));
    log_on(c, 1'b0);
  endtask

  // SPARE ROW
  task automatic spare_row_words(int unsigned c);
    amb_result_t result;
    bit pass;
    int unsigned row = $urandom_range(rows_of(c) - 1);
    int unsigned collars[$] = '{c};
    int unsigned addrs[$];
    int spare = -1;
    bad_row(c, row);
    march(collars, MODE_RAW, pass);
    fault_rows = new[cfg.num_collars];
    fault_words = new[cfg.num_collars];
    fail_ops = new[cfg.num_collars];
    maps = new[cfg.num_collars];
    model_map(c);
    check_result(c, 1, result);
    for (int j = int'(cfg.shape[c].spare_rows) - 1; j >= 0; j--)
      if (result.state.row_valid[j] && result.state.row[j] == row) spare = j;
    check(spare >= 0, $sformatf("collar %0d: a spare row for row %0d expected%s", c, row,
                                amb_state_text(result.state)));
    if (spare < 0) return;
    repair_apply();
    foreach (kit.boards[k]) if (cfg.shape[k].group == cfg.shape[c].group) kit.boards[k].set_all('0);
    row_addresses(c, row, addrs);
    log_on(c, 1'b1);
    foreach (addrs[k]) every_mask(c, addrs[k]);
    foreach (addrs[k]) lane_write(c, addrs[k], 0);
    kit.quiesce();
    kit.capture_check(c, $sformatf("every lane mask on the words of row %0d in spare row %0d", row,
                                   spare));
    foreach (addrs[k]) begin
      int unsigned a = addrs[k];
      int unsigned reads;
      int unsigned writes;
      longint first;
      amb_word_t held = spare_array(c).cells[spare*cfg.shape[c].mux+a%cfg.shape[c].mux] &
          stored_bits(c);
      check(held == board(c).image[a], $sformatf(
            "collar %0d: spare-row word of word %0d holds 0x%0h, model 0x%0h", c, a, held,
            board(c).image[a]));
      logged(c, phys(c, a), reads, writes, first);
      check(reads == 0 && writes == 0, $sformatf(
            "collar %0d: word %0d of the replaced row reached the main macro (%0d reads, %0d writes)",
            c, a, reads, writes));
    end
    log_on(c, 1'b0);
  endtask

  virtual task run();
    int online_collar;
    int row_collar;
    bit cam = 1'b0;
    bit wide = 1'b0;
    ecc_setup();
    foreach (kit.collars[k])
      if (board(kit.collars[k]).lanes > 1 && !cfg.shape[kit.collars[k]].whole_word) wide = 1'b1;
    macro_words();

    online_collar = pick_collar(1'b0);
    check(online_collar >= 0, "no ECC collar with byte enables for the online test");
    if (online_collar >= 0) held_words(online_collar);

    foreach (kit.collars[k]) begin
      int unsigned c = kit.collars[k];
      if (!cam && cfg.shape[c].bira == BIRA_WORD) begin
        cam_word(c);
        cam = 1'b1;
      end
    end
    if (!cam) info("no ECC collar of the build has a word CAM, so no CAM word takes lane writes");

    row_collar = pick_collar(1'b1);
    if (row_collar >= 0) spare_row_words(row_collar);
    else info("no ECC collar of the build has a spare row, so no spare-row word takes lane writes");

    kit.expect_ints("lane writes");
    info($sformatf("%0d writes of some lanes, %0d of no lane", partial, empty));
    check(empty != 0, "no write of no lane");
    check(!wide || partial != 0, "no write of some lanes on a collar of several lanes");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_ecc_test_create(string name);
  case (name)
    "ecc_traffic": begin
      amb_test_ecc_traffic test = new();
      return test;
    end
    "ecc_inject": begin
      amb_test_ecc_inject test = new();
      return test;
    end
    "ecc_record_rules": begin
      amb_test_ecc_record_rules test = new();
      return test;
    end
    "ecc_capture_race": begin
      amb_test_ecc_capture_race test = new();
      return test;
    end
    "ecc_online_persistent": begin
      amb_test_ecc_online_persistent test = new();
      return test;
    end
    "ecc_reset_hold": begin
      amb_test_ecc_reset_hold test = new();
      return test;
    end
    "ecc_online_misread": begin
      amb_test_ecc_online_misread test = new();
      return test;
    end
    "ecc_bist_checkbit": begin
      amb_test_ecc_bist_checkbit test = new();
      return test;
    end
    "ecc_regs": begin
      amb_test_ecc_regs test = new();
      return test;
    end
    "ecc_lane_writes": begin
      amb_test_ecc_lane_writes test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
