// WORD SCRUB MODEL
// What the specification makes of one word scrub, on the reference model's ECC code: the lanes
// that the scrub read corrects, the lanes that it writes back once the lanes written by functional
// writes since the read are taken out, and the stored word after a functional write or a
// write-back.
class amb_scrub_race_word;
  static function int unsigned all_lanes(amb_shape_t s);
    return (1 << shape_lanes(s)) - 1;
  endfunction

  static function amb_word_t lanes_bits(amb_shape_t s, int unsigned lanes);
    amb_word_t bits = '0;
    for (int unsigned l = 0; l < shape_lanes(s); l++)
      if (lanes[l]) bits |= amb_ecc_code::lane_bits(s, l);
    return bits;
  endfunction

  // Lanes of a stored word that decode corrected and uncorrectable
  static function void classes(amb_shape_t s, amb_word_t stored, output int unsigned ce,
                               output int unsigned ue);
    ce = 0;
    ue = 0;
    for (int unsigned l = 0; l < shape_lanes(s); l++) begin
      amb_word_t data;
      int unsigned syn;
      case (amb_ecc_code::decode_lane(s.ecc, amb_ecc_code::lane_of(s, stored, l), data, syn))
        ECC_CE: ce |= 1 << l;
        ECC_UE: ue |= 1 << l;
        default: ;
      endcase
    end
  endfunction

  // A whole-word collar writes every lane, and only a word with a corrected lane, no
  // uncorrectable one and no functional write since the read
  static function int unsigned due(amb_shape_t s, amb_word_t at_read, int unsigned written);
    int unsigned ce;
    int unsigned ue;
    classes(s, at_read, ce, ue);
    if (s.whole_word) return (ce != 0 && ue == 0 && written == 0) ? all_lanes(s) : 0;
    return ce & ~written;
  endfunction

  // The lanes take the save register's contents: the read's data, decoded and encoded again
  static function amb_word_t write_back(amb_shape_t s, amb_word_t stored, amb_word_t at_read,
                                        int unsigned lanes);
    amb_ecc_read_t r = amb_ecc_code::decode(s, at_read);
    amb_word_t fixed = amb_ecc_code::encode(s, r.data);
    amb_word_t bits = lanes_bits(s, lanes);
    return (stored & ~bits) | (fixed & bits);
  endfunction

  static function amb_word_t func_write(amb_shape_t s, amb_word_t stored,
                                        logic [MAX_DATA_W-1:0] data, int unsigned lanes);
    amb_word_t bits = lanes_bits(s, lanes);
    return (stored & ~bits) | (amb_ecc_code::encode(s, data) & bits);
  endfunction

  // Codeword of the data with one inverted bit in each lane of ce and two in each lane of ue
  static function amb_word_t with_errors(amb_shape_t s, logic [MAX_DATA_W-1:0] data,
                                         int unsigned ce, int unsigned ue);
    int unsigned w = amb_ecc_code::lane_w(s.ecc);
    amb_word_t stored = amb_ecc_code::encode(s, data);
    for (int unsigned l = 0; l < shape_lanes(s); l++) begin
      int unsigned p = $urandom_range(w - 1);
      int unsigned q;
      if (ce[l]) stored[l*w+p] = !stored[l*w+p];
      if (ue[l]) begin
        do q = $urandom_range(w - 1); while (q == p);
        stored[l*w+p] = !stored[l*w+p];
        stored[l*w+q] = !stored[l*w+q];
      end
    end
    return stored;
  endfunction

  // One step of the transparent test's pass signature
  static function logic [31:0] misr_step(logic [31:0] m, amb_word_t value, int unsigned width);
    logic [31:0] f = '0;
    amb_word_t bits = value & ((amb_word_t'(1) << width) - 1);
    for (int unsigned k = 0; k < (width + 31) / 32; k++) f ^= bits[32*k+:32];
    return (m << 1) ^ (m[31] ? 32'h0040_0007 : 32'h0) ^ f;
  endfunction
endclass

// SCRUB RACE TEST BASE
// A case puts a word with errors a few words ahead of the patrol by setting the macro model's
// cells, and finds the scrub read of the word before it in the macro's access log. Without
// traffic the word's own scrub read then comes read_lat + 2 + rate cycles later, so a functional
// request can be queued for any cycle of the word scrub. The access log, the stored word and the
// write-back count are then compared with the word model.
typedef enum {
  RACE_NONE,  // no functional write to the word
  RACE_AT_READ,  // write presented in the cycle of the scrub read
  RACE_IN_FLIGHT,  // write in cycle t + offset, offset 1 to read_lat
  RACE_SLOT,  // write presented in the write-back slot
  RACE_AFTER,  // write in the cycle after the slot
  RACE_WAIT  // write while traffic holds the write-back back
} amb_scrub_race_kind_e;

typedef struct {
  amb_scrub_race_kind_e kind;
  int unsigned offset;
  int unsigned ce_lanes;
  int unsigned ue_lanes;
  int unsigned write_lanes;  // lane enables of the write, 0 for a write with none
} amb_scrub_race_case_t;

// A stored word set by the test, and what the model makes of the scrub reads that follow
typedef struct {
  int unsigned collar;
  int unsigned addr;
  int unsigned phys;
  longint set_cycle;
  amb_word_t found;
  amb_word_t at_read;
  amb_word_t final_word;
  longint read_cycle;  // the case's scrub read, -1 for the first read after set_cycle
} amb_scrub_race_rec_t;

class amb_scrub_race_base extends amb_scrub_test_base;
  localparam int unsigned GAP = 3;  // words between the engine and the word before a target
  int unsigned far_word[int unsigned];  // per collar, the word that traffic uses
  amb_scrub_race_rec_t recs[$];
  longint unsigned clk_period = 0;
  int unsigned scrub_rate;
  int unsigned scrub_threshold;

  // HELPERS
  function int unsigned phys(int unsigned c, int unsigned a);
    amb_repair_map mapping = new(cfg.shape[c]);
    return mapping.physical_word(a);
  endfunction

  function int unsigned logical(int unsigned c, int unsigned p);
    amb_repair_map mapping = new(cfg.shape[c]);
    return mapping.logical_word(p);
  endfunction

  function amb_word_t stored_mask(int unsigned c);
    return (amb_word_t'(1) << cfg.shape[c].data_bits) - 1;
  endfunction

  // Bits compared after a case: every IO, but only the stored bits on a whole-word collar, whose
  // other IOs take undefined values on a write
  function amb_word_t compared_mask(int unsigned c);
    if (cfg.shape[c].whole_word) return stored_mask(c);
    return (amb_word_t'(1) << shape_io_w(cfg.shape[c])) - 1;
  endfunction

  function logic [MAX_DATA_W-1:0] random_data(int unsigned c);
    logic [MAX_DATA_W-1:0] data;
    for (int k = 0; k < MAX_DATA_W / 32 + 1; k++) data[32*k+:32] = $urandom;
    return data & ((MAX_DATA_W'(1) << shape_func_w(cfg.shape[c])) - 1);
  endfunction

  function void log_on(int unsigned c);
    main_array(c).access_log.delete();
    main_array(c).access_log_on = 1'b1;
  endfunction

  function void log_off(int unsigned c);
    main_array(c).access_log_on = 1'b0;
    main_array(c).access_log.delete();
  endfunction

  // ECC collars without the whole-word flag, the shallowest of each port and latency
  function void collars_by_timing(output int unsigned list[$]);
    int best[string];
    list.delete();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      string kind = $sformatf("%s %0d", s.port.name(), s.read_lat);
      if (!shape_has_ecc(s) || s.whole_word) continue;
      if (!best.exists(kind) || s.words < cfg.shape[best[kind]].words) best[kind] = c;
    end
    foreach (best[k]) list.push_back(best[k]);
  endfunction

  // The ECC collar without the whole-word flag with the shortest pass
  function int smallest_ecc(bit want_sp);
    int best = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_shape_t s = cfg.shape[c];
      if (!shape_has_ecc(s) || s.whole_word || (want_sp && s.port != PORT_SP)) continue;
      if (best < 0 || s.words * s.read_lat < cfg.shape[best].words * cfg.shape[best].read_lat)
        best = c;
    end
    return best;
  endfunction

  task automatic writebacks(int unsigned c, output int unsigned value);
    logic [31:0] word;
    reg_read(window(c, WIN_SCRUB_WRITEBACKS), word);
    value = word[15:0];
  endtask

  task automatic scrub_start(int unsigned rate, int unsigned threshold, logic [63:0] which);
    scrub_rate = rate;
    scrub_threshold = threshold;
    scrub_config(rate, threshold, which);
    online_start();
  endtask

  // TIMING
  // The test acts 200 ps after a falling clock edge, when the drivers have presented their
  // requests for the next rising edge, so a request queued then is presented for the one after.
  task automatic sync();
    longint unsigned phase;
    if (clk_period == 0) begin
      longint unsigned first;
      @(negedge env.vif.clk);
      first = $time;
      @(negedge env.vif.clk);
      clk_period = $time - first;
    end
    phase = $time % clk_period;
    if (phase <= 200) #(200 - phase);
    else begin
      @(negedge env.vif.clk);
      #200;
    end
  endtask

  // Returns when a request queued now is presented for cycle when
  task automatic before_cycle(longint when);
    sync();
    if (longint'(env.vif.cycle) + 1 > when) begin
      error($sformatf("the test reached cycle %0d too late to queue a request for cycle %0d",
                      env.vif.cycle, when));
      return;
    end
    while (longint'(env.vif.cycle) + 1 < when) begin
      @(negedge env.vif.clk);
      #200;
    end
  endtask

  // First read of physical word p in collar c's log from entry from on, polled every cycle;
  // -1 after max_cycles
  task automatic wait_read(int unsigned c, int unsigned p, int unsigned from,
                           longint unsigned max_cycles, output longint cycle);
    amb_fault_array main = main_array(c);
    int unsigned next = from;
    longint unsigned start = env.vif.cycle;
    cycle = -1;
    sync();
    forever begin
      while (next < main.access_log.size()) begin
        if (!main.access_log[next].write && main.access_log[next].word == p) begin
          cycle = main.access_log[next].cycle;
          return;
        end
        next++;
      end
      if (env.vif.cycle - start > max_cycles) return;
      @(negedge env.vif.clk);
      #200;
    end
  endtask

  // Logical word of the engine's last read in the log, -1 if none
  function int engine_word(int unsigned c);
    amb_fault_array main = main_array(c);
    int unsigned far = far_word.exists(c) ? phys(c, far_word[c]) : 32'hFFFF_FFFF;
    for (int i = int'(main.access_log.size()) - 1; i >= 0; i--)
      if (!main.access_log[i].write && main.access_log[i].word != far)
        return int'(logical(c, main.access_log[i].word));
    return -1;
  endfunction

  // A target a few words ahead of the engine, with room for the word before it and after it
  function int unsigned pick_target(int unsigned c);
    int position = engine_word(c);
    int unsigned depth = cfg.shape[c].words;
    int unsigned a = position < 0 ? GAP + 1 : int'(position) + GAP + 1;
    if (a + 2 >= depth) a = GAP + 1;
    return a;
  endfunction

  // One access that holds the port the write-back needs: a read of the far word on a
  // single-port collar, a write of it on a 1R1W collar
  function void push_traffic(int unsigned c);
    if (cfg.shape[c].port == PORT_1R1W)
      env.func[c].push_write(far_word[c], random_data(c), '1);
    else env.func[c].push_read(far_word[c]);
  endfunction

  function void add_rec(int unsigned c, int unsigned a, longint set_cycle, amb_word_t found,
                        amb_word_t at_read, amb_word_t final_word, longint read_cycle);
    amb_scrub_race_rec_t r;
    r.collar = c;
    r.addr = a;
    r.phys = phys(c, a);
    r.set_cycle = set_cycle;
    r.found = found;
    r.at_read = at_read;
    r.final_word = final_word;
    r.read_cycle = read_cycle;
    recs.push_back(r);
  endfunction

  // The transparent test's model holds the stored words as found at ONLINE_START; a word that
  // the test set or the scrub wrote back is given its value after the case
  function void set_found(int unsigned c, int unsigned a, amb_word_t value);
    models[c].found[models[c].phys_word(a)] = value;
  endfunction

  // ONE CASE
  // The word's scrub read must reach the macro in cycle t, or in t + 1 on a single-port collar
  // that serves a write presented in t first. A write-back is made in the slot t + read_lat + 1,
  // one cycle later when a write presented in the slot takes it (the engine takes idle cycles
  // first, and the threshold is at least 1), and while traffic holds it back after the write at
  // most threshold + 4 cycles after that write.
  task automatic race_case(int unsigned c, amb_scrub_race_case_t rc, string what);
    amb_shape_t s = cfg.shape[c];
    amb_fault_array main = main_array(c);
    amb_func_driver drv = env.func[c];
    int unsigned lat = s.read_lat;
    int unsigned depth = s.words;
    int unsigned count_before;
    int unsigned count_after;
    int unsigned a;
    int unsigned p;
    int unsigned prev;
    int unsigned wlanes;
    int unsigned written;
    int unsigned due;
    int unsigned from;
    logic [MAX_DATA_W-1:0] wdata;
    logic [MAX_BE_W-1:0] be;
    amb_word_t found;
    amb_word_t at_read;
    amb_word_t want;
    amb_word_t seen;
    amb_word_t cmp;
    longint t0;
    longint t;
    longint t_read;
    longint accept = -1;
    longint accept_want;
    longint read_want;
    longint wb_cycle = -1;
    longint set_cycle;
    bit has_write = rc.kind != RACE_NONE;
    amb_fault_array::amb_port_access_t wbs[$];
    amb_fault_array::amb_port_access_t funcs[$];
    int unsigned reads = 0;
    string tag;

    writebacks(c, count_before);
    a = pick_target(c);
    p = phys(c, a);
    prev = phys(c, a - 1);
    far_word[c] = (a + depth / 2) % depth;
    tag = $sformatf("collar %0d word %0d, %s", c, a, what);

    // The word with its errors, set a few words ahead of the engine
    found = (main.cells[p] & ~stored_mask(c)) |
        amb_scrub_race_word::with_errors(s, random_data(c), rc.ce_lanes, rc.ue_lanes);
    main.cells[p] = found;
    set_cycle = env.vif.cycle;
    from = main.access_log.size();
    if (drv.mem_written.exists(a)) drv.mem_written.delete(a);
    wait_read(c, prev, from, longint'(depth) * (lat + 2 + scrub_rate) + 400, t0);
    if (t0 < 0) begin
      error($sformatf("%s: no scrub read of word %0d", tag, a - 1));
      return;
    end
    t = t0 + lat + 2 + scrub_rate;
    amb_report::debug($sformatf("%s: set in cycle %0d to 0x%0h, read of the word before in %0d", tag,
                                set_cycle, found, t0));

    // The functional write, queued for its cycle
    wdata = random_data(c);
    be = amb_ecc_code::lane_be(s, rc.write_lanes);
    wlanes = amb_ecc_code::write_lanes(s, be);
    case (rc.kind)
      RACE_AT_READ: accept_want = t;
      RACE_IN_FLIGHT: accept_want = t + rc.offset;
      RACE_SLOT: accept_want = t + lat + 1;
      default: accept_want = t + lat + 2;
    endcase
    if (rc.kind == RACE_WAIT) begin
      before_cycle(t + lat + 1);
      push_traffic(c);
      drv.push_write(a, wdata, be);
      repeat (scrub_threshold + 4) push_traffic(c);
    end else if (has_write) begin
      before_cycle(accept_want);
      drv.push_write(a, wdata, be);
    end
    before_cycle(t + lat + 24 + (rc.kind == RACE_WAIT ? scrub_threshold + 8 : 0));
    drv.wait_idle(2000);

    // The log of the word
    if (has_write) begin
      accept = drv.mem_written.exists(a) ? longint'(drv.mem_written[a]) : -1;
      check(accept == accept_want, $sformatf(
            "%s: functional write accepted in cycle %0d, expected %0d (t = %0d)", tag, accept,
            accept_want, t));
    end
    t_read = -1;
    for (int unsigned i = from; i < main.access_log.size(); i++) begin
      amb_fault_array::amb_port_access_t e = main.access_log[i];
      if (e.word != p) continue;
      if (!e.write) begin
        if (reads == 0) t_read = e.cycle;
        reads++;
      end else if (has_write && e.cycle == accept) funcs.push_back(e);
      else wbs.push_back(e);
    end
    read_want = (rc.kind == RACE_AT_READ && s.port != PORT_1R1W) ? t + 1 : t;
    check(reads == 1 && t_read == read_want, $sformatf(
          "%s: %0d reads of the word in the case, the first in cycle %0d, expected one scrub read in cycle %0d",
          tag, reads, t_read, read_want));
    if (reads == 0) return;
    if (wbs.size() != 0) wb_cycle = wbs[0].cycle;

    // The model, on the order seen: the read returns the write made before it, and the
    // write-back leaves out the lanes of a write made from the read on and before it
    at_read = (has_write && accept >= 0 && accept < t_read) ?
        amb_scrub_race_word::func_write(s, found, wdata, wlanes) : found;
    written = (has_write && accept >= t_read && (wb_cycle < 0 || accept < wb_cycle)) ? wlanes : 0;
    due = amb_scrub_race_word::due(s, at_read, written);
    check(wbs.size() == (due != 0 ? 1 : 0), $sformatf(
          "%s: %0d write-backs (first in cycle %0d), %0d expected: lanes due 0x%0h, read in cycle %0d, write in cycle %0d",
          tag, wbs.size(), wb_cycle, due != 0, due, t_read, accept));
    if (!s.whole_word && has_write && funcs.size() != 0)
      check((funcs[0].mask & stored_mask(c)) == amb_scrub_race_word::lanes_bits(s, wlanes),
            $sformatf("%s: functional write mask 0x%0h, lanes 0x%0h", tag, funcs[0].mask,
                      wlanes));
    if (due != 0 && wbs.size() != 0) begin
      amb_word_t bits = amb_scrub_race_word::lanes_bits(s, due);
      amb_word_t fixed = amb_scrub_race_word::write_back(s, '0, at_read, due);
      if (!s.whole_word)
        check((wbs[0].mask & stored_mask(c)) == bits, $sformatf(
              "%s: write-back mask 0x%0h, expected the lanes 0x%0h", tag, wbs[0].mask & stored_mask(c),
              due));
      check(((wbs[0].data ^ fixed) & bits & wbs[0].mask) == '0, $sformatf(
            "%s: write-back data 0x%0h, expected 0x%0h", tag, wbs[0].data & bits, fixed & bits));
      if (rc.kind == RACE_WAIT)
        check(wb_cycle > accept && wb_cycle <= accept + scrub_threshold + 4, $sformatf(
              "%s: write-back held by traffic made in cycle %0d, write in %0d, threshold %0d",
              tag, wb_cycle, accept, scrub_threshold));
      else
        check(wb_cycle == t_read + lat + 1 + (rc.kind == RACE_SLOT ? 1 : 0), $sformatf(
              "%s: write-back in cycle %0d, read in %0d, latency %0d", tag, wb_cycle, t_read,
              lat));
    end

    // The word: events in cycle order
    want = found;
    if (has_write && (wb_cycle < 0 || accept < wb_cycle))
      want = amb_scrub_race_word::func_write(s, want, wdata, wlanes);
    if (due != 0) want = amb_scrub_race_word::write_back(s, want, at_read, due);
    if (has_write && wb_cycle >= 0 && accept > wb_cycle)
      want = amb_scrub_race_word::func_write(s, want, wdata, wlanes);
    cmp = compared_mask(c);
    seen = main.cells[p];
    check((seen & cmp) == (want & cmp), $sformatf(
          "%s: the word holds 0x%0h, expected 0x%0h (found 0x%0h, lanes due 0x%0h, written 0x%0h)",
          tag, seen & cmp, want & cmp, found & cmp, due, wlanes));
    writebacks(c, count_after);
    check(count_after - count_before == (due != 0 ? 1 : 0), $sformatf(
          "%s: SCRUB_WRITEBACKS went from %0d to %0d, %0d write-back expected", tag, count_before,
          count_after,
          due != 0));
    set_found(c, a, (want & cmp) | (seen & ~cmp));
    add_rec(c, a, set_cycle, found, at_read, want, t_read);
  endtask

  // ONLINE RECORD
  // Feeds the model every scrub read of a word the test set, in log order, with the stored value
  // that the model gives it: as found up to the case's read, as the read returned it then, and
  // as the case left it afterwards
  function void feed_online(int unsigned c, amb_ecc_report model);
    amb_fault_array main = main_array(c);
    foreach (main.access_log[i]) begin
      amb_fault_array::amb_port_access_t e = main.access_log[i];
      int best = -1;
      amb_word_t value;
      amb_ecc_read_t r;
      if (e.write) continue;
      foreach (recs[k])
        if (recs[k].collar == c && recs[k].phys == e.word && recs[k].set_cycle < e.cycle)
          best = k;
      if (best < 0) continue;
      if (recs[best].read_cycle < 0) recs[best].read_cycle = e.cycle;
      if (e.cycle == recs[best].read_cycle) value = recs[best].at_read;
      else if (e.cycle > recs[best].read_cycle) value = recs[best].final_word;
      else value = recs[best].found;
      r = amb_ecc_code::decode(cfg.shape[c], value);
      void'(model.read_result(1'b1, recs[best].addr, r));
    end
  endfunction

  // Captures collar c and compares both snapshots with the model, the functional one empty
  task automatic expect_online_record(int unsigned c, amb_ecc_report model, string what);
    logic [31:0] seen[6];
    logic [31:0] want[6];
    reg_write_ok(REG_ECC_CAPTURE, 32'(c));
    wait_clk(12);
    model.capture();
    for (int unsigned k = 0; k < 6; k++) begin
      int unsigned src = k / 3;
      reg_read(window(c, WIN_ECC_FUNC_REC + k), seen[k]);
      case (k % 3)
        0: want[k] = model.rec_word(src);
        1: want[k] = model.addr_word(src);
        default: want[k] = model.count_word(src);
      endcase
    end
    check(seen[0] == want[0] && seen[1] == want[1] && seen[2] == want[2] && seen[3] == want[3] &&
          seen[4] == want[4] && seen[5] == want[5], $sformatf(
          "collar %0d %s: snapshots FUNC %08h %08h %08h ONLINE %08h %08h %08h, model FUNC %08h %08h %08h ONLINE %08h %08h %08h (%s)",
          c, what, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], want[0], want[1], want[2],
          want[3], want[4], want[5], model.rec_text(model.snap[1], model.snap_ce[1],
                                                    model.snap_ue[1])));
  endtask

  // ONLINE_STATE bits 1 to 3 of the collar, and ONLINE_STATUS error and first failing collar
  task automatic expect_online_flags(int unsigned c, bit err, bit scrub, string what);
    logic [31:0] state;
    logic [31:0] status;
    reg_read(window(c, 40), state);
    check(state[1] == err && state[2] == err && state[3] == scrub, $sformatf(
          "collar %0d %s: ONLINE_STATE 0x%08h, error bits %0d and mode bit %0d expected", c, what,
          state, err, scrub));
    reg_read(REG_ONLINE_STATUS, status);
    check(status[1] == err && (!err || status[7:2] == c), $sformatf(
          "collar %0d %s: ONLINE_STATUS 0x%08h, error %0d expected", c, what, status, err));
  endtask
endclass

// DR-24: FUNCTIONAL WRITES IN EVERY CYCLE OF A WORD SCRUB
// On the shallowest ECC collar of each port and latency, a word with a corrected error meets a
// functional write in the cycle of its scrub read (on a single-port collar the write is served
// first and the read follows it), in each cycle the read is in flight, in the cycle its data
// reaches the save register, in the write-back slot, after the write-back and while traffic holds
// the write-back back, at a random rate and at rate 0. Writes enable one lane, every lane or none.
// After each case the word holds the functional data in the written lanes and the corrected
// codeword in the other corrected lanes, and SCRUB_WRITEBACKS counts the write-back the model
// expects.
class amb_test_scrub_write_cycles extends amb_scrub_race_base;
  function void cases_of(int unsigned c, output amb_scrub_race_case_t list[$]);
    amb_shape_t s = cfg.shape[c];
    int unsigned all = amb_scrub_race_word::all_lanes(s);
    amb_scrub_race_case_t base;
    list.delete();
    base.kind = RACE_NONE;
    base.offset = 0;
    base.ce_lanes = all;
    base.ue_lanes = 0;
    base.write_lanes = all;
    list.push_back(base);
    for (int k = 0; k < 4 + int'(s.read_lat); k++) begin
      amb_scrub_race_case_t rc = base;
      if (k == 0) rc.kind = RACE_AT_READ;
      else if (k <= int'(s.read_lat)) begin
        rc.kind = RACE_IN_FLIGHT;
        rc.offset = k;
      end else if (k == int'(s.read_lat) + 1) rc.kind = RACE_SLOT;
      else if (k == int'(s.read_lat) + 2) rc.kind = RACE_AFTER;
      else rc.kind = RACE_WAIT;
      if (all == 1) begin
        list.push_back(rc);
        // A write with no lane enabled takes nothing out of the write-back
        if ((rc.kind == RACE_IN_FLIGHT && rc.offset == s.read_lat) || rc.kind == RACE_WAIT) begin
          rc.write_lanes = 0;
          list.push_back(rc);
        end
      end else begin
        // Errors in every lane and a write of one, then a write of every lane over errors in some
        rc.write_lanes = 1 << $urandom_range(shape_lanes(s) - 1);
        list.push_back(rc);
        rc.write_lanes = all;
        rc.ce_lanes = $urandom_range(all, 1);
        list.push_back(rc);
      end
    end
  endfunction

  virtual task run();
    int unsigned list[$];
    logic [63:0] which = '0;
    logic [31:0] status;
    collars_by_timing(list);
    check(list.size() != 0, "the build has no ECC collar for the cases");
    foreach (list[k]) which[list[k]] = 1'b1;
    reg_write_ok(REG_INT_STATUS, 32'hFF);

    // A random rate, then rate 0, where the next word's read is wanted right after the slot
    for (int round = 0; round < 2; round++) begin
      scrub_start(round == 0 ? $urandom_range(3, 1) : 0, 4, which);
      foreach (list[k]) begin
        log_on(list[k]);
        env.func[list[k]].check_waits = 1'b1;
        env.func[list[k]].reset_waits();
      end
      wait_clk(50);
      foreach (list[k]) begin
        int unsigned c = list[k];
        amb_scrub_race_case_t cases[$];
        cases_of(c, cases);
        info($sformatf("collar %0d (%s, latency %0d, %0d lanes): %0d cases at rate %0d", c,
                       cfg.shape[c].port.name(), cfg.shape[c].read_lat, shape_lanes(cfg.shape[c]),
                       cases.size(), scrub_rate));
        foreach (cases[i])
          race_case(c, cases[i], $sformatf(
                    "rate %0d, %s offset %0d, errors in lanes 0x%0h, write of lanes 0x%0h",
                    scrub_rate, cases[i].kind.name(), cases[i].offset, cases[i].ce_lanes,
                    cases[i].write_lanes));
        log_off(c);
      end
      foreach (list[k]) expect_online_flags(list[k], 1'b0, 1'b1, "after corrected scrub reads only");
      online_stop();
      reg_read(REG_INT_STATUS, status);
      check(status[INT_ONLINE_ERR] == 0 && status[INT_ECC_UE] == 0 && status[INT_ECC_CE] == 0,
            $sformatf("INT_STATUS 0x%02h after corrected scrub reads only", status));
      check_as_found(all_collars());
      report_waits(which, $sformatf("writes to scrubbed words at rate %0d", scrub_rate));
    end
  endtask
endclass

// DR-26: WHOLE-WORD COLLAR
// On collar 3 of the ECC sweep build, two 16-bit lanes written whole: a word with one corrected
// lane is written back whole, one with a functional write since its scrub read is not written
// back, and one with a corrected and an uncorrectable lane is left as stored and reported. Only
// that word sets INT_ONLINE_ERR and the error flags. After ONLINE_STOP the online snapshot follows
// the model fed with every scrub read of the words the test set.
class amb_test_scrub_whole_word extends amb_scrub_race_base;
  function amb_scrub_race_case_t one(amb_scrub_race_kind_e kind, int unsigned offset,
                                     int unsigned ce, int unsigned ue);
    amb_scrub_race_case_t rc;
    rc.kind = kind;
    rc.offset = offset;
    rc.ce_lanes = ce;
    rc.ue_lanes = ue;
    rc.write_lanes = 3;
    return rc;
  endfunction

  virtual task run();
    int unsigned c = 3;
    amb_scrub_race_case_t plain[$];
    amb_scrub_race_case_t mixed[$];
    amb_ecc_report model;
    logic [31:0] value;
    if (cfg.num_collars <= c || !cfg.shape[c].whole_word || !shape_has_ecc(cfg.shape[c])) begin
      error("collar 3 of this build is not a whole-word ECC collar");
      return;
    end
    plain.push_back(one(RACE_NONE, 0, 1, 0));
    plain.push_back(one(RACE_NONE, 0, 2, 0));
    plain.push_back(one(RACE_IN_FLIGHT, 1, 1, 0));
    plain.push_back(one(RACE_IN_FLIGHT, 2, 3, 0));
    plain.push_back(one(RACE_SLOT, 0, 2, 0));
    plain.push_back(one(RACE_AFTER, 0, 1, 0));
    plain.push_back(one(RACE_AT_READ, 0, 3, 0));
    mixed.push_back(one(RACE_NONE, 0, 1, 2));
    mixed.push_back(one(RACE_NONE, 0, 2, 1));
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_ONLINE_ERR);
    model = new(cfg.shape[c], c);
    log_on(c);
    scrub_start($urandom_range(2), 4, 64'h1 << c);
    model.online_start();
    info($sformatf("collar %0d at rate %0d", c, scrub_rate));
    wait_clk(40);
    foreach (plain[i])
      race_case(c, plain[i], $sformatf("%s offset %0d, errors in lanes 0x%0h", plain[i].kind.name(),
                                       plain[i].offset, plain[i].ce_lanes));
    expect_int(INT_ONLINE_ERR, 1'b0, "whole-word words with corrected lanes only");
    check(env.vif.irq === 1'b0, "irq high after corrected scrub reads only");
    expect_online_flags(c, 1'b0, 1'b1, "after corrected scrub reads only");
    foreach (mixed[i])
      race_case(c, mixed[i], $sformatf("corrected lane 0x%0h and uncorrectable lane 0x%0h",
                                       mixed[i].ce_lanes, mixed[i].ue_lanes));
    wait_clk(12);
    expect_int(INT_ONLINE_ERR, 1'b1, "a word with an uncorrectable lane");
    check(env.vif.irq === 1'b1, "irq low after an uncorrectable scrub read");
    expect_online_flags(c, 1'b1, 1'b1, "after an uncorrectable scrub read");

    // Another pass reads the uncorrectable words again and leaves them as they are
    wait_clk(cfg.shape[c].words * (cfg.shape[c].read_lat + 2 + scrub_rate) + 50);
    online_stop();
    foreach (recs[k]) begin
      bit later = 1'b0;
      for (int j = k + 1; j < recs.size(); j++) if (recs[j].phys == recs[k].phys) later = 1'b1;
      if (!later)
        check((main_array(c).cells[recs[k].phys] & stored_mask(c)) ==
            (recs[k].final_word & stored_mask(c)), $sformatf(
            "collar %0d word %0d holds 0x%0h after the stop, expected 0x%0h", c, recs[k].addr,
            main_array(c).cells[recs[k].phys] & stored_mask(c), recs[k].final_word & stored_mask(c)));
    end
    feed_online(c, model);
    expect_online_record(c, model, "after the whole-word cases");
    reg_read(window(c, 41), value);
    check(!value[31], $sformatf("ONLINE_ERROR 0x%08h after a scrub", value));
    reg_read(window(c, 42), value);
    check(value == 0, $sformatf("ONLINE_EXP 0x%08h after a scrub", value));
    reg_read(window(c, 43), value);
    check(value == 0, $sformatf("ONLINE_OBS 0x%08h after a scrub", value));
    log_off(c);
    check_as_found(all_collars());
    reg_read(REG_INT_STATUS, value);
    check(value[INT_ECC_UE] == 0 && value[INT_ECC_CE] == 0, $sformatf(
          "INT_STATUS 0x%02h: scrub reads set a functional ECC interrupt", value));
    reg_write_ok(REG_INT_ENABLE, 32'h0);
  endtask
endclass

// DR-27: CORE RESET BETWEEN A WRITE TO THE SCRUBBED WORD AND ITS WRITE-BACK
// A word with a corrected lane, a functional write to it (another lane where the collar has two)
// in the cycle after its scrub read and one to a far word, and rst_n alone asserted just ahead of
// the write-back slot. A functional read of the word and an APB read of SCRUB_WRITEBACKS are
// presented during the reset and served from the first cycle after it. No write is lost, the
// corrected lane keeps its error, the online registers and scrub counts read their reset values,
// and a new start writes the word back. On a one-lane collar a second case writes only the far
// word, so that the word itself keeps its error over the reset.
class amb_test_scrub_reset extends amb_scrub_race_base;
  logic [31:0] apb_value;
  bit apb_err;
  bit apb_done;

  task automatic reset_case(int unsigned c, bit write_word);
    amb_shape_t s = cfg.shape[c];
    amb_fault_array main = main_array(c);
    amb_func_driver drv = env.func[c];
    int unsigned lat = s.read_lat;
    int unsigned lanes = shape_lanes(s);
    int unsigned depth = s.words;
    int unsigned wlanes = lanes > 1 ? 2 : 1;
    int unsigned a;
    int unsigned b;
    int unsigned p;
    int unsigned q;
    int unsigned count;
    logic [MAX_DATA_W-1:0] wdata = random_data(c);
    logic [MAX_DATA_W-1:0] bdata = random_data(c);
    amb_word_t found;
    amb_word_t want;
    amb_word_t want_b;
    amb_word_t cmp = compared_mask(c);
    amb_ecc_read_t r;
    longint t0;
    longint t;
    longint t2;
    string tag;

    scrub_start(2, 4, 64'h1 << c);
    log_on(c);
    drv.read_log_on = 1'b1;
    drv.read_log.delete();
    wait_clk(30);
    a = pick_target(c);
    b = (a + depth / 2) % depth;
    p = phys(c, a);
    q = phys(c, b);
    tag = $sformatf("collar %0d word %0d", c, a);
    if (!write_word) tag = {tag, " (far word written only)"};
    found = (main.cells[p] & ~stored_mask(c)) |
        amb_scrub_race_word::with_errors(s, random_data(c), 1, 0);
    main.cells[p] = found;
    drv.set_ecc_flags(a, '1, ECC_FLAGS_ANY);
    wait_read(c, phys(c, a - 1), main.access_log.size(), longint'(depth) * (lat + 2 + scrub_rate) + 400,
              t0);
    if (t0 < 0) begin
      error($sformatf("%s: no scrub read of word %0d", tag, a - 1));
      return;
    end
    t = t0 + lat + 2 + scrub_rate;

    // The writes: the far word in cycle t on a 1R1W collar (its write port is free then), in
    // t + 2 on a single-port collar of latency 2, and not at all on one of latency 1
    if (s.port == PORT_1R1W) begin
      before_cycle(t);
      drv.push_write(b, bdata, '1);
    end
    before_cycle(t + 1);
    if (write_word) drv.push_write(a, wdata, amb_ecc_code::lane_be(s, wlanes));
    if (s.port != PORT_1R1W && (lat > 1 || !write_word)) drv.push_write(b, bdata, '1);
    want = write_word ? amb_scrub_race_word::func_write(s, found, wdata, wlanes) : found;
    want_b = amb_scrub_race_word::func_write(s, main.cells[q], bdata,
                                             amb_scrub_race_word::all_lanes(s));

    // rst_n low ahead of the rising edge of the slot, and requests waiting for its end
    before_cycle(t + lat + 2);
    env.vif.rst_n = 1'b0;
    drv.push_read(a);
    apb_done = 1'b0;
    fork
      begin
        env.apb.read(window(c, WIN_SCRUB_WRITEBACKS), apb_value, apb_err, 0);
        apb_done = 1'b1;
      end
    join_none
    wait_clk(5);
    env.release_core();
    while (!apb_done) @(negedge env.vif.clk);
    drv.wait_idle(2000);
    check(!apb_err && apb_value == 0, $sformatf(
          "%s: SCRUB_WRITEBACKS read during the reset answered %0d with error %0d", tag,
          apb_value, apb_err));

    // Every write landed and no write-back was made
    check((main.cells[p] & cmp) == (want & cmp), $sformatf(
          "%s: after the reset the word holds 0x%0h, expected 0x%0h", tag, main.cells[p] & cmp,
          want & cmp));
    if (write_word || s.port == PORT_1R1W || lat > 1)
      check((main.cells[q] & stored_mask(c)) == (want_b & stored_mask(c)), $sformatf(
            "%s: far word %0d holds 0x%0h after the reset, expected 0x%0h", tag, b,
            main.cells[q] & stored_mask(c), want_b & stored_mask(c)));
    r = amb_ecc_code::decode(s, want);
    check(drv.read_log.size() == 1, $sformatf("%s: %0d reads returned after the reset", tag,
                                               drv.read_log.size()));
    if (drv.read_log.size() != 0)
      check(drv.read_log[0].addr == a && drv.read_log[0].data == r.data &&
            drv.read_log[0].corrected == r.corrected && !drv.read_log[0].uncorrectable,
            $sformatf(
            "%s: read after the reset returned 0x%0h corrected %0b uncorrectable %0b, expected 0x%0h corrected %0b",
            tag, drv.read_log[0].data, drv.read_log[0].corrected, drv.read_log[0].uncorrectable,
            r.data, r.corrected));

    // Reset values
    reg_expect(REG_ONLINE_CTRL, 32'h0004_0010, '1, VIA_APB, "after the reset");
    reg_expect(REG_ONLINE_MASK_LO, 32'h0, '1, VIA_APB, "after the reset");
    reg_expect(REG_ONLINE_STATUS, 32'h0, '1, VIA_APB, "after the reset");
    reg_expect(REG_STATUS, 32'h0, 32'h1 << ST_ONLINE_ACTIVE, VIA_APB, "after the reset");
    reg_expect(window(c, 40), 32'h0, '1, VIA_APB, "ONLINE_STATE after the reset");
    reg_expect(window(c, WIN_SCRUB_WRITEBACKS), 32'h0, '1, VIA_APB, "after the reset");
    reg_expect(window(c, WIN_SCRUB_DEMANDS), 32'h0, '1, VIA_APB, "after the reset");
    reg_expect(window(c, WIN_SCRUB_DROPS), 32'h0, '1, VIA_APB, "after the reset");

    // A new start writes the corrected lane back
    drv.read_log_on = 1'b0;
    log_off(c);
    scrub_start(2, 4, 64'h1 << c);
    log_on(c);
    wait_read(c, p, 0, longint'(depth) * (lat + 2 + scrub_rate) + 400, t2);
    check(t2 >= 0, $sformatf("%s: no scrub read after the new start", tag));
    wait_clk(lat + 10);
    begin
      int unsigned due = amb_scrub_race_word::due(s, want, 0);
      amb_word_t fixed = amb_scrub_race_word::write_back(s, want, want, due);
      writebacks(c, count);
      check(count == (due != 0 ? 1 : 0), $sformatf(
            "%s: SCRUB_WRITEBACKS %0d after the new start passed the word, lanes due 0x%0h", tag,
            count, due));
      check((main.cells[p] & cmp) == (fixed & cmp), $sformatf(
            "%s: after the new start's scrub the word holds 0x%0h, expected 0x%0h", tag,
            main.cells[p] & cmp, fixed & cmp));
      set_found(c, a, fixed);
    end
    online_stop();
    log_off(c);
    check_as_found(all_collars());
  endtask

  virtual task run();
    int unsigned list[$];
    collars_by_timing(list);
    foreach (list[k]) begin
      int unsigned c = list[k];
      if (cfg.shape[c].read_lat == 1 && cfg.shape[c].port == PORT_SP) continue;
      reset_case(c, 1'b1);
      if (shape_lanes(cfg.shape[c]) == 1) reset_case(c, 1'b0);
    end
  endtask
endclass

// DR-25: ONE INTERRUPT PER START, FOR AN UNCORRECTABLE SCRUB READ
// On the shallowest ECC collar, injected single-bit errors in a dozen words and a double-bit
// error in a word past them. The corrected scrub reads are only counted, recorded and written
// back: irq, INT_ONLINE_ERR, ONLINE_STATUS and the collar's error flags stay clear until the
// uncorrectable read, which sets them all. With the bit cleared, a second pass with a new
// corrected and a new uncorrectable word and the old one read again leaves it clear. After
// ONLINE_STOP the online snapshot follows the model, and a new start raises the interrupt again.
class amb_test_scrub_interrupt extends amb_scrub_race_base;
  amb_ecc_report model;
  longint irq_rise = -1;  // first cycle with irq high

  // Writes the word through the functional port with the positions injected in one lane, and
  // returns the stored word the model expects
  task automatic inject_write(int unsigned c, int unsigned a, bit two, output amb_word_t stored);
    amb_shape_t s = cfg.shape[c];
    int unsigned lane = $urandom_range(shape_lanes(s) - 1);
    int unsigned w = amb_ecc_code::lane_w(s.ecc);
    int unsigned p0 = $urandom_range(w - 1);
    int unsigned p1;
    logic [MAX_DATA_W-1:0] data = random_data(c);
    do p1 = $urandom_range(w - 1); while (p1 == p0);
    reg_write_ok(REG_ECC_INJECT, 32'(c) | (32'(lane) << ECC_INJ_LANE) |
                 (32'(two ? 2'b11 : 2'b01) << ECC_INJ_VALID) | (32'(p0) << ECC_INJ_POS0) |
                 (32'(p1) << ECC_INJ_POS1));
    wait_clk(12);
    model.inject_write(lane, two ? 2'b11 : 2'b01, p0, p1);
    env.func[c].push_write(a, data, '1, two ? ECC_FLAGS_UE : ECC_FLAGS_CE);
    env.func[c].wait_idle(2000);
    stored = amb_ecc_code::encode(s, data) ^ model.take(amb_scrub_race_word::all_lanes(s));
    check((main_array(c).cells[phys(c, a)] & stored_mask(c)) == stored, $sformatf(
          "collar %0d word %0d: the injected write stored 0x%0h, expected 0x%0h", c, a,
          main_array(c).cells[phys(c, a)] & stored_mask(c), stored));
  endtask

  function void note(int unsigned c, int unsigned a, amb_word_t stored, longint when);
    amb_word_t fixed = amb_scrub_race_word::write_back(cfg.shape[c], stored, stored,
                                                       amb_scrub_race_word::due(cfg.shape[c],
                                                                                stored, 0));
    add_rec(c, a, when, stored, stored, fixed, -1);
  endfunction

  virtual task run();
    int c = smallest_ecc(1'b0);
    amb_shape_t s;
    int unsigned depth;
    int unsigned ce_words[$];
    int unsigned ue_word;
    int unsigned late_ce;
    int unsigned late_ue;
    int unsigned count;
    int unsigned expected_writebacks;
    amb_word_t stored;
    longint t_last;
    longint t_ue;
    logic [31:0] value;
    bit used[int unsigned];
    if (c < 0) begin
      error("the build has no ECC collar");
      return;
    end
    s = cfg.shape[c];
    depth = s.words;
    model = new(s, c);
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_ONLINE_ERR);

    // Errors before the start, a dozen corrected in the first quarter, one uncorrectable at
    // three quarters
    while (ce_words.size() < 12) begin
      int unsigned a = $urandom_range(depth / 4, 2);
      if (used.exists(a)) continue;
      used[a] = 1'b1;
      ce_words.push_back(a);
    end
    ce_words.sort();
    ue_word = depth * 3 / 4;
    foreach (ce_words[k]) begin
      inject_write(c, ce_words[k], 1'b0, stored);
      note(c, ce_words[k], stored, 0);
    end
    inject_write(c, ue_word, 1'b1, stored);
    note(c, ue_word, stored, 0);
    expected_writebacks = ce_words.size();

    log_on(c);
    scrub_start(1, 4, 64'h1 << c);
    model.online_start();
    foreach (ce_words[k]) set_found(c, ce_words[k], recs[k].final_word);
    fork
      begin
        while (env.vif.irq !== 1'b1) @(posedge env.vif.clk);
        irq_rise = env.vif.cycle;
      end
    join_none

    // Past the corrected words and short of the uncorrectable one
    wait_read(c, phys(c, ce_words[$]), 0, longint'(depth) * 4 + 400, t_last);
    check(t_last >= 0, $sformatf("collar %0d: no scrub read of word %0d", c, ce_words[$]));
    expect_int(INT_ONLINE_ERR, 1'b0, "corrected scrub reads");
    expect_online_flags(c, 1'b0, 1'b1, "after corrected scrub reads");
    check(irq_rise < 0, $sformatf("irq rose in cycle %0d, before any uncorrectable scrub read",
                                  irq_rise));
    wait_read(c, phys(c, ue_word), 0, longint'(depth) * 4 + 400, t_ue);
    check(t_ue >= 0, $sformatf("collar %0d: no scrub read of word %0d", c, ue_word));
    wait_clk(16);
    expect_int(INT_ONLINE_ERR, 1'b1, "an uncorrectable scrub read");
    expect_online_flags(c, 1'b1, 1'b1, "after an uncorrectable scrub read");
    check(irq_rise > t_ue + longint'(s.read_lat), $sformatf(
          "irq rose in cycle %0d, the uncorrectable scrub read reached the macro in cycle %0d",
          irq_rise, t_ue));

    // With the bit cleared, a new corrected word, a new uncorrectable word and the old one
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_ONLINE_ERR);
    late_ce = 1;
    late_ue = depth / 2;
    inject_write(c, late_ce, 1'b0, stored);
    note(c, late_ce, stored, env.func[c].mem_written[late_ce]);
    inject_write(c, late_ue, 1'b1, stored);
    note(c, late_ue, stored, env.func[c].mem_written[late_ue]);
    expected_writebacks++;
    wait_read(c, phys(c, ue_word), main_array(c).access_log.size(), longint'(depth) * 8 + 400,
              t_ue);
    check(t_ue >= 0, $sformatf("collar %0d: no second scrub read of word %0d", c, ue_word));
    wait_clk(16);
    expect_int(INT_ONLINE_ERR, 1'b0, "uncorrectable scrub reads after the first");
    check(env.vif.irq === 1'b0, "irq high after the first uncorrectable scrub read was cleared");
    expect_online_flags(c, 1'b1, 1'b1, "in the second pass");
    online_stop();

    // The words the drivers wrote hold the injected errors, not the written data
    env.func[c].forget();
    foreach (recs[k]) set_found(c, recs[k].addr, recs[k].final_word);
    writebacks(c, count);
    check(count == expected_writebacks, $sformatf(
          "collar %0d: SCRUB_WRITEBACKS %0d, %0d corrected words were scrubbed", c, count,
          expected_writebacks));
    feed_online(c, model);
    expect_online_record(c, model, "after two passes");
    check_as_found(all_collars());
    reg_read(REG_INT_STATUS, value);
    check(value[INT_ECC_UE] == 0 && value[INT_ECC_CE] == 0, $sformatf(
          "INT_STATUS 0x%02h: scrub reads set a functional ECC interrupt", value));

    // A new start raises it again
    scrub_start(1, 4, 64'h1 << c);
    wait_read(c, phys(c, late_ue), main_array(c).access_log.size(), longint'(depth) * 8 + 400,
              t_ue);
    wait_clk(16);
    expect_int(INT_ONLINE_ERR, 1'b1, "the first uncorrectable scrub read after a new start");
    online_stop();
    log_off(c);
    check_as_found(all_collars());
    reg_write_ok(REG_INT_ENABLE, 32'h0);
  endtask
endclass

// START RULES, MODE CHANGES AND A STOP WITH A WRITE-BACK PENDING
// A scrub start whose mask selects a collar without ECC is rejected through either master and
// starts nothing (only on builds that have such a collar), and mask bits of collars the build
// lacks are dropped. On the shallowest ECC collar the transparent test, scrubbing and the
// transparent test again follow each other through ONLINE_STOP and ONLINE_START: each shows its
// mode in ONLINE_STATE bit 3, only the transparent test writes clean words and has signatures
// (equal to the signature model), and a corrected word is an online error only there. Finally
// ONLINE_STOP comes while traffic holds a write-back back, which is made, or dropped by a
// functional write of its lane, before the release.
class amb_test_scrub_start_rules extends amb_scrub_race_base;
  task automatic expect_rejected(logic [63:0] which, amb_via_e via);
    logic [31:0] value;
    reg_write_ok(REG_ERR_STATUS, 32'hF);
    command(CMD_ONLINE_START, via);
    check(last_err, $sformatf("scrub start through %s with mask 0x%0h not rejected", via.name(),
                              which));
    reg_read(REG_ERR_STATUS, value);
    check(value[via == VIA_APB ? ERR_APB_CMD_REJECTED : ERR_TAP_CMD_REJECTED] &&
          !value[ERR_ILLEGAL_WRITE], $sformatf(
          "rejected scrub start through %s: ERR_STATUS 0x%0h", via.name(), value));
    reg_read(REG_STATUS, value);
    check(!value[ST_ONLINE_ACTIVE], $sformatf("STATUS 0x%08h after a rejected scrub start", value));
    reg_read(REG_ONLINE_STATUS, value);
    check(!value[0], $sformatf("ONLINE_STATUS 0x%08h after a rejected scrub start", value));
  endtask

  task automatic start_rules();
    logic [63:0] ecc = ecc_collars();
    logic [63:0] which;
    logic [31:0] value;
    int plain = -1;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) if (!ecc[c]) plain = c;

    // Bits of collars the build lacks are dropped
    if (cfg.num_collars < 64) begin
      which = ecc | (64'h1 << cfg.num_collars);
      scrub_config(0, 4, which);
      reg_expect(REG_ONLINE_MASK_LO, ecc[31:0], '1, VIA_APB, "with a bit past the last collar");
      reg_expect(REG_ONLINE_MASK_HI, ecc[63:32], '1, VIA_APB, "with a bit past the last collar");
      online_start();
      online_stop();
      check_as_found(all_collars());
    end
    if (plain < 0) begin
      info("every collar of the build has ECC, so no scrub start is rejected");
      return;
    end
    which = ecc | (64'h1 << plain);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) log_on(c);
    scrub_config(0, 4, which);
    expect_rejected(which, VIA_APB);
    expect_rejected(which, VIA_TAP);
    wait_clk(200);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      check(main_array(c).access_log.size() == 0, $sformatf(
            "collar %0d: %0d macro accesses after a rejected scrub start", c,
            main_array(c).access_log.size()));
      reg_read(window(c, 40), value);
      check(value[0] == 0, $sformatf("collar %0d: ONLINE_STATE 0x%08h after a rejected start", c,
                                     value));
      log_off(c);
    end

    // The same mask in the transparent mode is taken
    online_config(4, 4, which);
    online_start();
    online_stop();
    check_as_found(all_collars());
  endtask

  // Signature of a pass over the collar's words as found: each second read expects the inverse
  // of the word with its corrected lanes corrected
  function logic [31:0] pass_signature(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    logic [31:0] m = '0;
    for (int unsigned a = 0; a < s.words; a++) begin
      amb_word_t stored = models[c].found[models[c].phys_word(a)];
      amb_word_t fixed = amb_scrub_race_word::write_back(s, stored, stored,
                                                         amb_scrub_race_word::due(s, stored, 0));
      m = amb_scrub_race_word::misr_step(m, ~fixed, s.data_bits);
    end
    return m;
  endfunction

  // A corrected word put in before the start
  function int unsigned plant(int unsigned c, output amb_word_t stored);
    amb_shape_t s = cfg.shape[c];
    int unsigned a = $urandom_range(s.words / 4, 8);
    amb_fault_array main = main_array(c);
    int unsigned p = phys(c, a);
    stored = amb_scrub_race_word::with_errors(s, random_data(c), 1, 0);
    main.cells[p] = (main.cells[p] & ~stored_mask(c)) | stored;
    return a;
  endfunction

  // Writes to words other than the planted one, in the log
  function int unsigned clean_writes(int unsigned c, int unsigned a);
    amb_fault_array main = main_array(c);
    int unsigned p = phys(c, a);
    int unsigned n = 0;
    foreach (main.access_log[i]) if (main.access_log[i].write && main.access_log[i].word != p) n++;
    return n;
  endfunction

  task automatic transparent_phase(int unsigned c, string what);
    amb_shape_t s = cfg.shape[c];
    amb_word_t stored;
    int unsigned a = plant(c, stored);
    bit had_error = amb_scrub_race_word::due(s, stored, 0) != 0;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] observed;
    int unsigned wb;
    logic [31:0] signature;
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    log_on(c);
    online_config(0, 4, 64'h1 << c);
    online_start();
    signature = pass_signature(c);
    reg_read(window(c, 40), value);
    check(!value[3], $sformatf("collar %0d %s: ONLINE_STATE 0x%08h, mode bit set", c, what, value));
    wait_passes(64'h1 << c, 1, longint'(s.words) * (s.read_lat + 4) * 3 + 20000);
    reg_read(window(c, 42), expected);
    reg_read(window(c, 43), observed);
    check(expected == signature && observed == expected, $sformatf(
          "collar %0d %s: pass signatures 0x%08h and 0x%08h, model 0x%08h", c, what, expected,
          observed, signature));
    check(clean_writes(c, a) >= 2 * (s.words - 1), $sformatf(
          "collar %0d %s: %0d writes to clean words in a pass of the word test", c, what,
          clean_writes(c, a)));
    expect_online_flags(c, had_error, 1'b0, what);
    expect_int(INT_ONLINE_ERR, had_error, {what, " with a corrected word"});
    writebacks(c, wb);
    check(wb == 0, $sformatf("collar %0d %s: SCRUB_WRITEBACKS %0d", c, what, wb));
    online_stop();
    log_off(c);
    set_found(c, a, amb_scrub_race_word::write_back(s, stored, stored,
                                                    amb_scrub_race_word::due(s, stored, 0)));
    check_as_found(all_collars());
  endtask

  task automatic scrub_phase(int unsigned c);
    amb_shape_t s = cfg.shape[c];
    amb_word_t stored;
    int unsigned a = plant(c, stored);
    logic [31:0] value;
    int unsigned wb;
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    log_on(c);
    scrub_start(0, 4, 64'h1 << c);
    reg_read(window(c, 40), value);
    check(value[3], $sformatf("collar %0d scrub: ONLINE_STATE 0x%08h, mode bit clear", c, value));
    reg_expect(window(c, 42), 32'h0, '1, VIA_APB, "ONLINE_EXP after a scrub start");
    reg_expect(window(c, 43), 32'h0, '1, VIA_APB, "ONLINE_OBS after a scrub start");
    wait_passes(64'h1 << c, 1, longint'(s.words) * (s.read_lat + 2) * 3 + 20000);
    reg_expect(window(c, 41), 32'h0, 32'h8000_0000, VIA_APB, "ONLINE_ERROR after scrub passes");
    reg_expect(window(c, 42), 32'h0, '1, VIA_APB, "ONLINE_EXP after scrub passes");
    reg_expect(window(c, 43), 32'h0, '1, VIA_APB, "ONLINE_OBS after scrub passes");
    check(clean_writes(c, a) == 0, $sformatf("collar %0d scrub: %0d writes to clean words", c,
                                             clean_writes(c, a)));
    expect_online_flags(c, 1'b0, 1'b1, "scrub");
    expect_int(INT_ONLINE_ERR, 1'b0, "scrub with a corrected word");
    writebacks(c, wb);
    check(wb == 1, $sformatf("collar %0d scrub: SCRUB_WRITEBACKS %0d, one corrected word", c, wb));
    online_stop();
    log_off(c);
    set_found(c, a, amb_scrub_race_word::write_back(s, stored, stored,
                                                    amb_scrub_race_word::due(s, stored, 0)));
    check_as_found(all_collars());
  endtask

  // ONLINE_STOP with the write-back of word a held back by a long run of traffic, under the
  // highest threshold
  task automatic stop_pending(int unsigned c, bit write_word);
    amb_shape_t s = cfg.shape[c];
    amb_fault_array main = main_array(c);
    amb_func_driver drv = env.func[c];
    int unsigned lat = s.read_lat;
    int unsigned all = amb_scrub_race_word::all_lanes(s);
    int unsigned wlanes = all > 1 ? 2 : 1;
    int unsigned a;
    int unsigned p;
    int unsigned due;
    int unsigned count;
    int unsigned reads = 0;
    logic [MAX_DATA_W-1:0] wdata = random_data(c);
    amb_word_t found;
    amb_word_t want;
    amb_word_t held;
    amb_word_t cmp = compared_mask(c);
    logic [31:0] value;
    longint t0;
    longint t;
    longint released = -1;
    longint stopped;
    longint wb_cycle = -1;
    string tag;
    scrub_start(2, 255, 64'h1 << c);
    log_on(c);
    wait_clk(30);
    a = pick_target(c);
    p = phys(c, a);
    far_word[c] = (a + s.words / 2) % s.words;
    tag = $sformatf("collar %0d word %0d, stop with the write-back pending", c, a);
    if (write_word) tag = {tag, " and a write of it"};
    found = (main.cells[p] & ~stored_mask(c)) |
        amb_scrub_race_word::with_errors(s, random_data(c), all, 0);
    main.cells[p] = found;
    wait_read(c, phys(c, a - 1), 0, longint'(s.words) * (lat + 4) + 400, t0);
    if (t0 < 0) begin
      error($sformatf("%s: no scrub read of word %0d", tag, a - 1));
      return;
    end
    t = t0 + lat + 4;
    // The write of the word comes well after the stop, while the write-back still waits
    before_cycle(t + lat + 1);
    repeat (40) push_traffic(c);
    if (write_word) drv.push_write(a, wdata, amb_ecc_code::lane_be(s, wlanes));
    repeat (60) push_traffic(c);
    before_cycle(t + lat + 6);
    command(CMD_ONLINE_STOP);
    check(!last_err, "ONLINE_STOP rejected");
    stopped = env.apb.last_access_cycle;
    forever begin
      reg_read(REG_STATUS, value);
      if (!value[ST_ONLINE_ACTIVE]) begin
        released = env.apb.last_access_cycle;
        break;
      end
      if (env.vif.cycle > t + 2000) break;
    end
    held = main.cells[p];
    check(released >= 0, $sformatf("%s: still active 2,000 cycles after the stop", tag));
    drv.wait_idle(2000);

    // The model: the write-back of the corrected lanes the write did not take first
    foreach (main.access_log[i])
      if (main.access_log[i].word == p) begin
        if (!main.access_log[i].write) reads++;
        else if (!(write_word && main.access_log[i].cycle == drv.mem_written[a]))
          wb_cycle = main.access_log[i].cycle;
      end
    due = amb_scrub_race_word::due(s, found, write_word ? wlanes : 0);
    want = write_word ? amb_scrub_race_word::func_write(s, found, wdata, wlanes) : found;
    want = amb_scrub_race_word::write_back(s, want, found, due);
    check(reads == 1, $sformatf("%s: %0d reads of the word", tag, reads));
    if (write_word)
      check(longint'(drv.mem_written[a]) > stopped, $sformatf(
            "%s: the write was accepted in cycle %0d, not after the stop in cycle %0d", tag,
            drv.mem_written[a], stopped));
    if (wb_cycle >= 0)
      check(wb_cycle > stopped, $sformatf(
            "%s: write-back in cycle %0d, not after the stop in cycle %0d", tag, wb_cycle,
            stopped));
    check((due != 0) == (wb_cycle >= 0), $sformatf(
          "%s: write-back in cycle %0d, lanes due 0x%0h", tag, wb_cycle, due));
    if (wb_cycle >= 0 && released >= 0)
      check(wb_cycle < released, $sformatf(
            "%s: write-back in cycle %0d, STATUS showed the release in cycle %0d", tag, wb_cycle,
            released));
    check((held & cmp) == (want & cmp), $sformatf(
          "%s: at the release the word holds 0x%0h, expected 0x%0h", tag, held & cmp, want & cmp));
    writebacks(c, count);
    check(count == (due != 0 ? 1 : 0), $sformatf("%s: SCRUB_WRITEBACKS %0d after the stop", tag,
                                                  count));
    reg_read(window(c, 40), value);
    check(!value[0] && value[3], $sformatf("%s: ONLINE_STATE 0x%08h after the release", tag, value));
    set_found(c, a, (want & cmp) | (held & ~cmp));
    log_off(c);
    check_as_found(all_collars());
  endtask

  virtual task run();
    int c = smallest_ecc(1'b0);
    int sp = smallest_ecc(1'b1);
    if (c < 0 || sp < 0) begin
      error("the build has no ECC collar without the whole-word flag");
      return;
    end
    start_rules();
    transparent_phase(c, "transparent test");
    scrub_phase(c);
    transparent_phase(c, "transparent test after scrubbing");
    stop_pending(sp, 1'b0);
    stop_pending(sp, 1'b1);
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_scrub_race_test_create(string name);
  case (name)
    "scrub_write_cycles": begin
      amb_test_scrub_write_cycles test = new();
      return test;
    end
    "scrub_whole_word": begin
      amb_test_scrub_whole_word test = new();
      return test;
    end
    "scrub_reset": begin
      amb_test_scrub_reset test = new();
      return test;
    end
    "scrub_interrupt": begin
      amb_test_scrub_interrupt test = new();
      return test;
    end
    "scrub_start_rules": begin
      amb_test_scrub_start_rules test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
