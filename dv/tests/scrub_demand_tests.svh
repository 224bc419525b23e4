// DEMAND SCRUB TEST BASE
// One ECC collar scrubs alone. A watcher follows that collar cycle by cycle, one cycle behind:
// the main macro's accesses tell the functional reads (those the driver has accepted in that
// cycle) from the engine's scrub reads and write-backs, and the driver's read log gives the
// responses. Each cycle goes to the demand queue model, which checks the word of every scrub
// read and every write-back, and to the scrub model, which holds the stored bits: the contents
// at the start (all 0) with the test's flipped and stuck bits and the write-backs. Every
// functional read's data and flags are checked against the stored bits its macro read met, so
// the driver leaves the flags to the watcher.
typedef struct {
  longint unsigned due;
  int unsigned word;
  amb_ecc_read_t r;
} amb_demand_expect_t;

class amb_scrub_demand_base extends amb_scrub_test_base;
  int unsigned collar;
  amb_shape_t shape;
  amb_scrub_queue_model queue_model;
  amb_scrub_model contents;
  amb_repair_map mapping;
  amb_fault_array main;
  amb_func_driver drv;
  int unsigned read_lat;

  // Watcher
  bit watcher_started = 1'b0;
  bit watching = 1'b0;
  int unsigned queued_at_release;
  amb_demand_expect_t expects[$];
  longint unsigned func_reads[$];  // cycles of functional reads at the macro
  longint last_scrub_read = -1;
  int unsigned last_scrub_word;
  amb_scrub_kind_e last_scrub_kind;
  int unsigned responses = 0;
  int unsigned writes_at_start;
  bit trace = $test$plusargs("SCRUB_TRACE");  // every event of the watched collar

  // COLLAR AND WORDS
  // The collar given for the build, or else the build's first ECC collar. +SCRUB_COLLAR=<n>
  // takes another ECC collar, to look at one shape alone while diagnosing.
  function int unsigned pick_collar(int unsigned on_default, int unsigned on_sweep);
    int unsigned want = build == 6 ? on_sweep : on_default;
    if ($value$plusargs("SCRUB_COLLAR=%d", want)) info($sformatf("collar %0d chosen", want));
    if (want < cfg.num_collars && shape_has_ecc(cfg.shape[want])) return want;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (shape_has_ecc(cfg.shape[c])) return c;
    error("the build has no ECC collar");
    return 0;
  endfunction

  function void use_collar(int unsigned c);
    collar = c;
    shape = cfg.shape[c];
    read_lat = int'(shape.read_lat);
    main = main_array(c);
    contents = new(shape, c);
    contents.start(main, spare_array(c));
    queue_model = new(shape, c, contents);
    mapping = new(shape);
    drv = env.func[c];
    drv.ecc_check = 1'b0;
    drv.util_pct = 0;
    info($sformatf("collar %0d: %0d x %0d, %s, read latency %0d, %0d lanes%s", c, shape.words,
                   shape.data_bits, shape.port.name(), read_lat, shape_lanes(shape),
                   shape.whole_word ? ", whole word" : ""));
  endfunction

  function int unsigned phys(int unsigned word);
    return mapping.physical_word(word);
  endfunction

  function int unsigned stored_w();
    return shape_lanes(shape) * amb_ecc_code::lane_w(shape.ecc);
  endfunction

  function amb_word_t stored(int unsigned word);
    return contents.value(word);
  endfunction

  // Distinct words from the upper half, far ahead of a patrol that starts at word 0
  function void far_words(int unsigned count, output int unsigned list[$]);
    int unsigned depth = shape.words;
    bit taken[int unsigned];
    list.delete();
    while (list.size() < count) begin
      int unsigned w = $urandom_range(depth - 1, depth / 2);
      if (taken.exists(w)) continue;
      taken[w] = 1'b1;
      list.push_back(w);
    end
  endfunction

  // One stored bit inverted in some lanes (at least one): every read of the word corrects it
  function void flip_bits(int unsigned word);
    int unsigned w = amb_ecc_code::lane_w(shape.ecc);
    int unsigned lanes = shape_lanes(shape);
    int unsigned chosen = $urandom_range((1 << lanes) - 1, 1);
    int unsigned where = phys(word);
    amb_word_t flip = '0;
    for (int unsigned l = 0; l < lanes; l++)
      if (chosen[l]) flip[l*w+$urandom_range(w-1)] = 1'b1;
    contents.flip(word, flip);
    main.cells[where] = main.cells[where] ^ flip;
    info($sformatf("collar %0d: word %0d stored bits 0x%0h inverted", collar, word, flip));
  endfunction

  // A cell of the word stuck at the inverse of the codeword's bit
  function void stuck_bit(int unsigned word);
    int unsigned position = $urandom_range(stored_w() - 1);
    bit value = !stored(word)[position];
    amb_fault_stuck fault = new(phys(word), position, value);
    contents.add_stuck(word, position, value);
    main.inject(fault);
    info($sformatf("collar %0d: word %0d stored bit %0d stuck at %0d", collar, word, position,
                   value));
  endfunction

  // The stored bits of the word against the expectation, every stored bit
  function void expect_stored(int unsigned word, amb_word_t want, string what);
    amb_word_t mask = (amb_word_t'(1) << stored_w()) - 1;
    amb_word_t seen = main.cells[phys(word)] & mask;
    check(seen == (want & mask), $sformatf("collar %0d %s: word %0d stores 0x%0h, expected 0x%0h",
                                           collar, what, word, seen, want & mask));
  endfunction

  // WATCHER
  function bit functional_read(longint unsigned c, int unsigned word);
    foreach (drv.rd_expect[k])
      if (drv.rd_expect[k].due == c + drv.lat && drv.rd_expect[k].addr == word) return 1'b1;
    return 1'b0;
  endfunction

  function void take_cycle(longint unsigned c);
    amb_fault_array::amb_port_access_t reads[$];
    amb_fault_array::amb_port_access_t writes[$];
    queue_model.begin_cycle(longint'(c));
    while (main.access_log.size() != 0 && main.access_log[0].cycle <= longint'(c)) begin
      amb_fault_array::amb_port_access_t entry = main.access_log.pop_front();
      if (entry.cycle != longint'(c)) continue;
      if (entry.write) writes.push_back(entry);
      else reads.push_back(entry);
    end

    // Reads first: a 1R1W macro reads before it writes
    foreach (reads[k]) begin
      int unsigned word = mapping.logical_word(reads[k].word);
      if (word >= shape.words) begin
        error($sformatf("collar %0d: macro read of raw word %0d", collar, reads[k].word));
        continue;
      end
      if (trace)
        $display("TRACE %0d c%0d %s read %0d", c, collar,
                 functional_read(c, word) ? "func" : "scrub", word);
      if (functional_read(c, word)) begin
        amb_demand_expect_t e;
        e.due = c + drv.lat;
        e.word = word;
        e.r = amb_ecc_code::decode(shape, stored(word));
        expects.push_back(e);
        func_reads.push_back(c);
      end else begin
        expect_stored(word, stored(word), $sformatf("scrub read in cycle %0d", c));
        queue_model.scrub_read(word);
        last_scrub_read = longint'(c);
        last_scrub_word = word;
        last_scrub_kind = queue_model.current.kind;
      end
    end

    // Every write while watching is the engine's: the tests write nothing then
    foreach (writes[k]) begin
      int unsigned word = mapping.logical_word(writes[k].word);
      if (word >= shape.words) begin
        error($sformatf("collar %0d: macro write of raw word %0d", collar, writes[k].word));
        continue;
      end
      if (trace)
        $display("TRACE %0d c%0d write %0d data %0h mask %0h", c, collar, word, writes[k].data,
                 writes[k].mask);
      queue_model.write_back(word, writes[k].data, writes[k].mask);
    end

    // Responses of this cycle, against the stored bits their macro read met
    foreach (drv.read_log[k]) begin
      amb_func_read_t got = drv.read_log[k];
      amb_demand_expect_t e;
      if (got.cycle != c) continue;
      if (expects.size() == 0 || expects[0].due != c) begin
        error($sformatf("collar %0d: response in cycle %0d without a functional read at the macro",
                        collar, c));
        continue;
      end
      e = expects.pop_front();
      responses++;
      if (trace)
        $display("TRACE %0d c%0d response %0d corrected %0b uncorrectable %0b queue %0d", c,
                 collar, got.addr, got.corrected, got.uncorrectable, queue_model.queue.size());
      check(got.addr == e.word && (got.data & drv.data_mask()) == e.r.data &&
            got.corrected == e.r.corrected && got.uncorrectable == e.r.uncorrectable, $sformatf(
            "collar %0d: read of word %0d returned 0x%0h corrected %0b uncorrectable %0b in cycle %0d, expected 0x%0h %0b %0b",
            collar, got.addr, got.data & drv.data_mask(), got.corrected, got.uncorrectable, c,
            e.r.data, e.r.corrected, e.r.uncorrectable));
      if (got.corrected) void'(queue_model.response(got.addr));
    end
    while (drv.read_log.size() != 0 && drv.read_log[0].cycle <= c) void'(drv.read_log.pop_front());
    queue_model.end_cycle();

    while (queue_model.mismatches.size() != 0) error(queue_model.mismatches.pop_front());
    if (drv.writes != writes_at_start) begin
      error($sformatf("collar %0d: a functional write while watching", collar));
      writes_at_start = drv.writes;
    end
  endfunction

  task automatic watch();
    forever begin
      @(negedge env.vif.clk);
      #10;
      if (watching) take_cycle(env.vif.cycle - 1);
    end
  endtask

  // Waits are taken after the watcher has followed the last cycle
  task automatic next_cycle();
    @(negedge env.vif.clk);
    #20;
  endtask

  // ONLINE_START in scrub mode on the collar alone, followed from the command on
  task automatic scrub_start(int unsigned rate, int unsigned threshold);
    scrub_arm(rate, threshold);
    online_start();
  endtask

  // Everything up to the command: the mode, rate and mask, and the watcher and models restarted
  task automatic scrub_arm(int unsigned rate, int unsigned threshold);
    logic [63:0] which = '0;
    which[collar] = 1'b1;
    scrub_config(rate, threshold, which);
    if (!watcher_started)
      fork
        watch();
      join_none
    watcher_started = 1'b1;
    main.access_log.delete();
    main.access_log_on = 1'b1;
    drv.read_log.delete();
    drv.read_log_on = 1'b1;
    expects.delete();
    func_reads.delete();
    writes_at_start = drv.writes;
    contents.start(main, spare_array(collar));
    queue_model.start(longint'(env.vif.cycle), rate);
    watching = 1'b1;
  endtask

  // ONLINE_STOP; once released, the queue empties and the window counts must be the model's
  task automatic scrub_stop(string what);
    logic [31:0] state;
    logic [31:0] value;
    int unsigned writebacks;
    int unsigned demands;
    int unsigned drops;
    online_stop();
    repeat (4) next_cycle();
    watching = 1'b0;
    queued_at_release = queue_model.queue.size();
    queue_model.release_port();
    while (queue_model.mismatches.size() != 0) error(queue_model.mismatches.pop_front());
    check(expects.size() == 0, $sformatf("collar %0d: %0d reads not returned", collar,
                                         expects.size()));
    scrub_counts(collar, writebacks, demands, drops);
    info($sformatf(
         "%s: collar %0d, %0d scrubs (%0d demand), %0d passes, %0d write-backs, %0d drops, %0d inserts, %0d in queue, %0d in scrub, %0d alternations",
         what, collar, queue_model.history.size(), queue_model.demands, queue_model.passes,
         queue_model.writebacks, queue_model.drops, queue_model.inserts, queue_model.dup_queued,
         queue_model.dup_scrubbing, queue_model.alternations));
    check(writebacks == queue_model.writebacks && demands == queue_model.demands &&
          drops == queue_model.drops, $sformatf(
          "%s: collar %0d SCRUB_WRITEBACKS %0d, SCRUB_DEMANDS %0d, SCRUB_DROPS %0d, model %0d %0d %0d",
          what, collar, writebacks, demands, drops, queue_model.writebacks, queue_model.demands,
          queue_model.drops));
    reg_read(window(collar, 40), state);
    check(state[31:16] == queue_model.passes && state[3] && !state[1], $sformatf(
          "%s: collar %0d ONLINE_STATE 0x%08h, model %0d passes, scrub mode and no error", what,
          collar, state, queue_model.passes));
    reg_read(REG_ONLINE_STATUS, value);
    check(value[31:16] == queue_model.passes && !value[1], $sformatf(
          "%s: ONLINE_STATUS 0x%08h, model %0d passes and no error", what, value,
          queue_model.passes));
    check(queue_model.unresolved == 0, $sformatf(
          "%s: %0d word choices that the macro port does not tell apart", what,
          queue_model.unresolved));
    expect_int(INT_ONLINE_ERR, 1'b0, what);
  endtask

  // WAITS
  task automatic wait_until_scrubs(int unsigned count, int unsigned max_cycles, string what);
    longint unsigned start = env.vif.cycle;
    while (queue_model.history.size() < count) begin
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("collar %0d: %0d word scrubs %0d cycles into %s, %0d expected", collar,
                        queue_model.history.size(), max_cycles, what, count));
        return;
      end
      next_cycle();
    end
  endtask

  // Until the queue is empty and no demand word is being scrubbed
  task automatic wait_queue_empty(int unsigned max_cycles, string what);
    longint unsigned start = env.vif.cycle;
    while (queue_model.queue.size() != 0 || expects.size() != 0 || !drv.idle() ||
           (queue_model.scrubbing && queue_model.current.kind == SCRUB_DEMAND)) begin
      if (env.vif.cycle - start > max_cycles) begin
        error($sformatf("collar %0d: demand queue not empty %0d cycles into %s", collar,
                        max_cycles, what));
        return;
      end
      next_cycle();
    end
  endtask

  // Reads presented from the given cycle on, one a cycle
  task automatic reads_at(int unsigned list[$], longint unsigned cycle);
    while (env.vif.cycle + 1 < cycle) @(negedge env.vif.clk);
    #10;
    check(env.vif.cycle + 1 == cycle && drv.queue.size() == 0 && !drv.rd_held, $sformatf(
          "collar %0d: reads for cycle %0d pushed in cycle %0d with %0d reads waiting", collar,
          cycle, env.vif.cycle, drv.queue.size() + int'(drv.rd_held)));
    foreach (list[k]) drv.push_read(list[k]);
  endtask

  function bit read_in(longint unsigned cycle);
    foreach (func_reads[k]) if (func_reads[k] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  // SCRUB_DEMANDS against the model, which may move on while the window is read
  task automatic expect_demands(string what);
    logic [31:0] value;
    int unsigned earlier = queue_model.demands;
    reg_read(window(collar, WIN_SCRUB_DEMANDS), value);
    check(value[15:0] >= earlier && value[15:0] <= queue_model.demands, $sformatf(
          "%s: collar %0d SCRUB_DEMANDS %0d, model %0d to %0d", what, collar, value[15:0], earlier,
          queue_model.demands));
  endtask

  function int unsigned demand_scrubs_of(int unsigned word);
    int unsigned count = 0;
    foreach (queue_model.history[k])
      if (queue_model.history[k].kind == SCRUB_DEMAND && queue_model.history[k].word == word)
        count++;
    return count;
  endfunction
endclass

// DEMAND SCRUB AHEAD OF THE PATROL
// A correctable error in one or more lanes of a word in the upper half of the collar. The
// function reads it once, a few words into the first pass; the demand scrub writes the corrected
// lanes back long before the patrol could reach the word, and a second read finds it clean.
class amb_test_scrub_demand_first extends amb_scrub_demand_base;
  virtual task run();
    int unsigned words[$];
    int unsigned target;
    int unsigned rate = $urandom_range(3);
    amb_word_t clean;
    int unsigned pass_words;
    use_collar(pick_collar(6, 0));
    far_words(1, words);
    target = words[0];
    clean = stored(target);
    flip_bits(target);
    info($sformatf("collar %0d: word %0d stores 0x%0h, rate %0d", collar, target, stored(target),
                   rate));
    scrub_start(rate, 4);
    wait_until_scrubs(3, 2000, "the first patrol words");
    drv.push_read(target);
    while (demand_scrubs_of(target) == 0 && env.vif.cycle - start_cycle < 4000) next_cycle();
    check(demand_scrubs_of(target) == 1, $sformatf("collar %0d: word %0d not demand-scrubbed",
                                                   collar, target));

    // The patrol is still far behind
    pass_words = 0;
    foreach (queue_model.history[k]) if (queue_model.history[k].kind == SCRUB_PATROL) pass_words++;
    check(queue_model.patrol < target && pass_words < target, $sformatf(
          "collar %0d: patrol at word %0d after %0d patrol scrubs, word %0d ahead of it", collar,
          queue_model.patrol, pass_words, target));
    expect_stored(target, clean, "after its demand scrub");
    check(queue_model.inserts == 1 && queue_model.writebacks == 1, $sformatf(
          "collar %0d: %0d inserts and %0d write-backs, one of each expected", collar,
          queue_model.inserts, queue_model.writebacks));

    // Read clean now
    drv.push_read(target);
    wait_queue_empty(200, "the second read");
    check(queue_model.inserts == 1, "the read after the demand scrub was queued");
    scrub_stop("demand scrub ahead of the patrol");
    check(queue_model.demands == 1, $sformatf("collar %0d: %0d demand scrubs, one expected",
                                              collar, queue_model.demands));
  endtask
endclass

// DR-28: CORRECTED READS OF A QUEUED WORD AND OF THE WORD BEING SCRUBBED
// Four words with correctable errors are read back to back, the last one (A) three more times
// while it waits in the queue, where those reads must not add it again. Then, from the patrol
// read that comes before A's demand scrub, the test places reads of A so that their responses
// return in every cycle from A's scrub read through the cycle its data is back (no insert), and
// reads that meet the macro between the scrub read and the write-back, so that they return
// corrected after the scrub has ended: the first of them queues A again, and A is scrubbed a
// second time. SCRUB_DEMANDS is read after each step.
class amb_test_scrub_demand_dups extends amb_scrub_demand_base;
  virtual task run();
    int unsigned words[$];
    int unsigned target;
    int unsigned rate = 6 + $urandom_range(2);
    int unsigned again[$];
    int unsigned during[$];
    int unsigned after[$];
    longint unsigned scrub_at;
    longint unsigned start;
    int unsigned in_scrub_before;
    use_collar(pick_collar(7, 3));
    far_words(4, words);
    foreach (words[k]) flip_bits(words[k]);
    target = words[3];
    info($sformatf("collar %0d: words %p with correctable errors, rate %0d", collar, words, rate));
    scrub_start(rate, 4);
    wait_until_scrubs(3, 2000, "the first patrol words");

    // Queued: A again while it waits behind three others
    foreach (words[k]) drv.push_read(words[k]);
    start = env.vif.cycle;
    while (!queue_model.queued(target) && env.vif.cycle - start < 200) next_cycle();
    check(queue_model.queued(target), $sformatf("collar %0d: word %0d never queued", collar,
                                                target));
    repeat (3) again.push_back(target);
    foreach (again[k]) drv.push_read(again[k]);
    while (expects.size() != 0 || !drv.idle()) next_cycle();
    check(queue_model.dup_queued != 0 && queue_model.queued(target), $sformatf(
          "collar %0d: the reads of queued word %0d were not all back while it waited (%0d ignored)",
          collar, target, queue_model.dup_queued));
    expect_demands("with the word queued");

    // During the scrub: the patrol read just before A's, then A's read rate + read_lat + 2
    // cycles later
    start = env.vif.cycle;
    forever begin
      if (queue_model.queue.size() != 0 && queue_model.queue[0].word == target &&
          last_scrub_kind == SCRUB_PATROL && last_scrub_read > longint'(start))
        break;
      if (env.vif.cycle - start > 2000) begin
        error($sformatf("collar %0d: no patrol read with word %0d at the head", collar, target));
        break;
      end
      next_cycle();
    end
    scrub_at = longint'(last_scrub_read) + read_lat + 2 + rate;
    for (int unsigned k = 0; k <= read_lat; k++) begin
      during.push_back(target);
      after.push_back(target);
    end
    after.delete(0);
    in_scrub_before = queue_model.dup_scrubbing;
    reads_at(during, scrub_at - read_lat - 1);
    reads_at(after, scrub_at + 1);
    wait_queue_empty(2000, "the reads around the scrub");
    check(!read_in(scrub_at), "a functional read met the scrub read");
    begin
      bit found = 1'b0;
      foreach (queue_model.history[k]) begin
        amb_scrub_word_t s = queue_model.history[k];
        if (s.kind != SCRUB_DEMAND || s.word != target || found) continue;
        found = 1'b1;
        info($sformatf("collar %0d: word %0d scrubbed from cycle %0d to %0d", collar, target,
                       s.read, s.ended));
        check(s.read == longint'(scrub_at), $sformatf(
              "collar %0d: scrub read of word %0d in cycle %0d, %0d cycles after the patrol read expected (%0d)",
              collar, target, s.read, read_lat + 2 + rate, scrub_at));
      end
    end
    check(queue_model.dup_scrubbing > in_scrub_before, $sformatf(
          "collar %0d: no response of word %0d returned while it was being scrubbed", collar,
          target));
    check(demand_scrubs_of(target) == 2, $sformatf(
          "collar %0d: word %0d demand-scrubbed %0d times, twice expected", collar, target,
          demand_scrubs_of(target)));
    foreach (words[k]) expect_stored(words[k], '0, "after the demand scrubs");
    expect_demands("after the reads around the scrub");
    scrub_stop("duplicate demand addresses");
    check(queue_model.demands == 5 && queue_model.writebacks == 4, $sformatf(
          "collar %0d: %0d demand scrubs and %0d write-backs, 5 and 4 expected", collar,
          queue_model.demands, queue_model.writebacks));
  endtask
endclass

// A FULL QUEUE
// Five to eight words with correctable errors are read back to back inside the wait after a
// patrol read, with the rate long enough that every response returns before the engine wants its
// next word: the first four are queued in read order and the rest dropped, except a fifth read of
// a queued word, which is ignored and not counted as a drop. The engine then alternates demand
// and patrol words, and only the queued words are written back. Then, after a new start, four
// other words are queued and the test stops at once; after the release and a third start the
// engine must take patrol words only.
class amb_test_scrub_demand_drops extends amb_scrub_demand_base;
  virtual task run();
    int unsigned words[$];
    int unsigned burst_words[$];
    int unsigned extra[$];
    int unsigned count = 5 + $urandom_range(3);
    int unsigned rate = 16;
    longint unsigned burst;
    int unsigned first;
    int unsigned order[$];
    string kinds;
    use_collar(pick_collar(4, 2));
    far_words(count + 4, words);
    foreach (words[k]) flip_bits(words[k]);
    for (int unsigned k = 0; k < 4; k++) extra.push_back(words.pop_back());
    info($sformatf("collar %0d: %0d words %p with correctable errors", collar, count, words));
    scrub_start(rate, 4);
    wait_until_scrubs(2, 2000, "the first patrol words");

    // The burst, inside the wait of the next patrol word
    while (!queue_model.scrubbing) next_cycle();
    first = queue_model.history.size();
    burst = longint'(last_scrub_read) + read_lat + 2;
    check(last_scrub_kind == SCRUB_PATROL && queue_model.queue.size() == 0,
          "the burst does not follow a patrol read with the queue empty");
    burst_words = words;
    burst_words.insert(4, words[$urandom_range(3)]);
    reads_at(burst_words, burst);
    wait_queue_empty(4000, "the burst");
    check(queue_model.drops == count - 4 && queue_model.inserts == 4 &&
          queue_model.dup_queued == 1, $sformatf(
          "collar %0d: %0d inserts, %0d drops and %0d ignored of %0d reads, 4, %0d and 1 expected",
          collar, queue_model.inserts, queue_model.drops, queue_model.dup_queued, count + 1,
          count - 4));
    for (int unsigned k = 0; k <= count; k++)
      check(read_in(burst + k), $sformatf("collar %0d: read %0d of the burst not in cycle %0d",
                                          collar, k, burst + k));

    // Order and alternation after the burst
    wait_until_scrubs(first + 8, 2000, "the queued words");
    kinds = queue_model.kinds(first);
    foreach (queue_model.history[k])
      if (k > first && queue_model.history[k].kind == SCRUB_DEMAND)
        order.push_back(queue_model.history[k].word);
    check(kinds.substr(0, 7) == "PDPDPDPD", $sformatf(
          "collar %0d: scrubs after the burst %s, PDPDPDPD expected", collar, kinds));
    check(order.size() == 4 && order[0] == words[0] && order[1] == words[1] &&
          order[2] == words[2] && order[3] == words[3], $sformatf(
          "collar %0d: demand words %p, the first four read %p expected", collar, order, words));
    check(queue_model.alternations >= 3, $sformatf("collar %0d: %0d alternations", collar,
                                                   queue_model.alternations));
    foreach (words[k]) expect_stored(words[k], stored(words[k]), "after the queued scrubs");
    for (int unsigned k = 0; k < count; k++)
      check((stored(words[k]) == '0) == (k < 4), $sformatf(
            "collar %0d: word %0d (read %0d of the burst) %s", collar, words[k], k,
            k < 4 ? "not written back" : "written back after a drop"));
    scrub_stop("full queue");
    check(queue_model.demands == 4 && queue_model.writebacks == 4 &&
          queue_model.drops == count - 4, $sformatf(
          "collar %0d: %0d demand scrubs, %0d write-backs, %0d drops", collar,
          queue_model.demands, queue_model.writebacks, queue_model.drops));

    // Four more words queued, and ONLINE_STOP at once: the release empties the queue, so after
    // a new start the engine takes patrol words only
    scrub_start(rate, 4);
    wait_until_scrubs(2, 2000, "the restart");
    reads_at(extra, env.vif.cycle + 2);
    while (queue_model.inserts < extra.size() && env.vif.cycle - start_cycle < 4000) next_cycle();
    scrub_stop("stop with words queued");
    check(queued_at_release != 0, $sformatf(
          "collar %0d: the queue was empty when the collar released", collar));
    scrub_start(rate, 4);
    wait_until_scrubs(6, 2000, "the start after the release");
    kinds = queue_model.kinds();
    check(kinds.substr(0, 5) == "PPPPPP", $sformatf(
          "collar %0d: scrubs %s after a start that follows a release with words queued", collar,
          kinds));
    scrub_stop("start after a release");
  endtask
endclass

// DR-23: A STUCK CELL READ IN A LOOP
// One word has a stuck cell, and the function reads it every other cycle, so it is queued again
// after every scrub and takes a demand scrub after every patrol word. The patrol must still finish
// passes: each one, from the end of the last, within twice the pass time plus one cycle per
// functional access in it, and the window's pass count must follow the passes as they end.
class amb_test_scrub_stuck_loop extends amb_scrub_demand_base;
  bit looping;

  task automatic loop_reads(int unsigned word, int unsigned gap);
    while (looping) begin
      if (drv.queue.size() == 0 && !drv.rd_held) drv.push_read(word);
      repeat (gap) @(negedge env.vif.clk);
    end
  endtask

  virtual task run();
    int unsigned target;
    int unsigned rate = build == 6 ? $urandom_range(2) : 0;
    int unsigned gap = 2;
    int unsigned want_passes = build == 6 ? 4 : 3;
    longint unsigned bound;
    longint unsigned limit;
    int unsigned seen_passes = 0;
    use_collar(pick_collar(7, 3));
    target = $urandom_range(shape.words - 1);
    stuck_bit(target);
    info($sformatf("collar %0d: word %0d read every %0d cycles, rate %0d", collar, target, gap,
                   rate));
    scrub_start(rate, $urandom_range(4));
    looping = 1'b1;
    fork
      loop_reads(target, gap);
    join_none
    limit = longint'(want_passes + 1) * (2 * queue_model.pass_time() + queue_model.pass_time());

    // Each pass as it ends: the window's count has moved to it
    while (queue_model.passes < want_passes && env.vif.cycle - start_cycle < limit) begin
      // The count may reach the window a few cycles after the pass ends at the macro
      if (queue_model.passes != seen_passes) begin
        int unsigned earlier = queue_model.passes;
        int unsigned passes;
        bit err;
        wait_clk(16);
        passes_of(collar, passes, err);
        check(passes >= earlier && passes <= queue_model.passes, $sformatf(
              "collar %0d: window shows %0d passes, the model %0d to %0d", collar, passes, earlier,
              queue_model.passes));
        seen_passes = earlier;
      end
      next_cycle();
    end
    looping = 1'b0;
    check(queue_model.passes >= want_passes, $sformatf(
          "collar %0d: %0d passes in %0d cycles with the stuck word read in a loop", collar,
          queue_model.passes, env.vif.cycle - start_cycle));

    // Pass times, the first pass left out for the enable's cycles
    for (int unsigned k = 1; k < queue_model.pass_ends.size(); k++) begin
      longint unsigned from = queue_model.pass_ends[k-1];
      longint unsigned to = queue_model.pass_ends[k];
      int unsigned accesses = 0;
      foreach (func_reads[i]) if (func_reads[i] > from && func_reads[i] <= to) accesses++;
      bound = 2 * queue_model.pass_time() + accesses;
      info($sformatf("collar %0d: pass %0d took %0d cycles, bound %0d (%0d functional reads)",
                     collar, k + 1, to - from, bound, accesses));
      check(to - from <= bound, $sformatf(
            "collar %0d: pass %0d took %0d cycles, more than twice %0d plus %0d reads", collar,
            k + 1, to - from, queue_model.pass_time(), accesses));
    end
    check(queue_model.demands >= queue_model.passes * shape.words / 2 &&
          demand_scrubs_of(target) == queue_model.demands, $sformatf(
          "collar %0d: %0d demand scrubs (%0d of word %0d) in %0d passes", collar,
          queue_model.demands, demand_scrubs_of(target), target, queue_model.passes));
    check(queue_model.dup_queued + queue_model.dup_scrubbing != 0, $sformatf(
          "collar %0d: no read of word %0d ignored", collar, target));
    while (!drv.idle()) next_cycle();
    scrub_stop("stuck cell read in a loop");
    main.clear_faults();
  endtask
endclass

// A CORRECTED READ AROUND THE START
// Every word is written and one stored bit of a word far up the collar inverted. ONLINE_START is
// issued with no idle cycles in a cycle chosen ahead, and a read of the word is placed so that its
// corrected response returns from a few cycles before the collar sees its enable rise to a few
// cycles after the engine chooses its first word, at rate 0 and a slower rate. The link delay of
// the enable is the build's, so a start without the read first gives, per rate, the cycle of the
// first scrub read, and the rise is rate + 1 cycles before it. A response before the rise is not
// queued, and the patrol scrubs words 0 to depth - 1. One from the rise through the choice cycle
// makes the word the first scrub, a demand scrub, followed by patrol words 0 to depth - 1. A later
// one lets patrol word 0 go first, then the demand word, then words 1 to depth - 1. ONLINE_STATE
// must show the pass from the end of the scrub of word depth - 1 and not before, and after each
// start SCRUB_DEMANDS, SCRUB_WRITEBACKS and every stored word are checked.
class amb_test_scrub_start_demand extends amb_scrub_demand_base;
  localparam int unsigned PASS_SLACK = 16;  // cycles for the pass count to reach the window
  localparam int unsigned LEAD = 16;  // cycles from arming to the command
  localparam int unsigned SHORT = 8;  // scrubs followed where the whole pass is not

  longint unsigned command_done;  // APB access of ONLINE_START after the chosen cycle
  longint unsigned command_at;  // that access at the last start
  longint unsigned first_read[int unsigned];  // first scrub read after the chosen cycle, by rate

  typedef struct {
    longint unsigned issued;
    longint unsigned done;
    int unsigned passes;
  } amb_pass_read_t;

  // ONLINE_START with no idle cycles ahead of it, its setup phase in the cycle after the given one
  task automatic start_in(longint unsigned at, string what);
    logic [31:0] value;
    while (env.vif.cycle < at) next_cycle();
    check(env.vif.cycle == at, $sformatf("%s: ONLINE_START for cycle %0d issued in cycle %0d", what,
                                         at, env.vif.cycle));
    env.apb.write(REG_CMD, 32'(CMD_ONLINE_START), last_err, 4'hF, 0);
    command_at = env.apb.last_access_cycle;
    check(!last_err, $sformatf("%s: ONLINE_START rejected", what));
    start_cycle = env.vif.cycle;
    reg_read(REG_STATUS, value);
    check(value[ST_ONLINE_ACTIVE], $sformatf("%s: STATUS 0x%08h after ONLINE_START", what, value));
  endtask

  // A start without functional reads: the cycle of the first scrub read, which must be patrol word
  // 0, and of the command's completion
  task automatic measure(int unsigned rate);
    longint unsigned at;
    string what = $sformatf("collar %0d rate %0d, start without reads", collar, rate);
    scrub_arm(rate, 4);
    at = env.vif.cycle + LEAD;
    start_in(at, what);
    wait_until_scrubs(2, 200 + 4 * (rate + read_lat + 2), what);
    if (queue_model.history.size() == 0) begin
      scrub_stop(what);
      return;
    end
    first_read[rate] = queue_model.history[0].read - at;
    if (first_read.size() == 1) command_done = command_at - at;
    check(command_at - at == command_done, $sformatf(
          "%s: ONLINE_START completed %0d cycles after its cycle, %0d at the first rate", what,
          command_at - at, command_done));
    check(queue_model.history[0].word == 0 && queue_model.history[0].kind == SCRUB_PATROL,
          $sformatf("%s: first scrub of word %0d", what, queue_model.history[0].word));
    info($sformatf("%s: command done after %0d cycles, first scrub read after %0d", what,
                   command_done, first_read[rate]));
    scrub_stop(what);
  endtask

  // The scrubs of the first pass as the specification orders them
  function void expected_pass(int unsigned target, int place, output int unsigned word[$],
                              output amb_scrub_kind_e kind[$]);
    word.delete();
    kind.delete();
    for (int unsigned w = 0; w < shape.words; w++) begin
      word.push_back(w);
      kind.push_back(SCRUB_PATROL);
    end
    if (place < 0) return;
    word.insert(place, target);
    kind.insert(place, SCRUB_DEMAND);
  endfunction

  // One start with the read's response offset cycles after the choice of the first word, followed
  // through the first pass or for the first few scrubs
  task automatic one_start(int unsigned rate, int offset, int unsigned target, bit whole);
    longint unsigned at;
    longint unsigned first;
    longint unsigned choice;
    longint unsigned rise;
    longint unsigned response;
    longint unsigned accept;
    longint unsigned pass_end;
    longint unsigned limit;
    int place;
    int unsigned want_word[$];
    amb_scrub_kind_e want_kind[$];
    int unsigned list[$];
    amb_pass_read_t reads[$];
    amb_pass_read_t r;
    amb_word_t clean;
    amb_word_t mask = (amb_word_t'(1) << stored_w()) - 1;
    int unsigned count;
    logic [31:0] value;
    string report;
    string what;
    string when;

    // The word clean, then one bit inverted
    clean = main.cells[phys(target)] & mask;
    check(!amb_ecc_code::decode(shape, clean).corrected, $sformatf(
          "collar %0d: word %0d not clean before the start", collar, target));
    scrub_arm(rate, 4);
    responses = 0;
    flip_bits(target);
    contents.start(main, spare_array(collar));
    at = env.vif.cycle + LEAD;
    first = at + first_read[rate];
    choice = first - 1;
    rise = choice - rate;
    response = longint'(choice) + offset;
    accept = response - drv.lat;
    if (response < rise) begin
      place = -1;
      when = "before the rise";
    end else if (response <= choice) begin
      place = 0;
      when = "from the rise to the choice";
    end else begin
      place = 1;
      when = "after the choice";
    end
    what = $sformatf("collar %0d rate %0d, response %0d cycles after the choice (%s)", collar, rate,
                     offset, when);
    expected_pass(target, place, want_word, want_kind);
    queue_model.enable_rise(longint'(rise));

    list.push_back(target);
    fork
      reads_at(list, accept);
    join_none
    start_in(at, what);
    check(command_at - at == command_done, $sformatf(
          "%s: ONLINE_START completed %0d cycles after its cycle, %0d without the read", what,
          command_at - at, command_done));

    // ONLINE_STATE read after read until the pass has ended and the count has had time to arrive
    limit = env.vif.cycle + (whole ? 2 * queue_model.pass_time() + 2000 : 0);
    pass_end = 0;
    if (!whole) wait_until_scrubs(SHORT, 200 + SHORT * 2 * (read_lat + 2 + rate), what);
    while (whole) begin
      if (queue_model.pass_ends.size() != 0) begin
        pass_end = longint'(queue_model.pass_ends[0]);
        if (env.vif.cycle > pass_end + PASS_SLACK) break;
      end
      if (env.vif.cycle > limit) break;
      r.issued = env.vif.cycle;
      reg_read(window(collar, 40), value);
      r.done = env.apb.last_access_cycle;
      r.passes = value[31:16];
      reads.push_back(r);
    end
    r.issued = env.vif.cycle;
    reg_read(window(collar, 40), value);
    r.done = env.apb.last_access_cycle;
    r.passes = value[31:16];
    if (whole) begin
      check(queue_model.pass_ends.size() != 0, $sformatf("%s: no pass ended in %0d cycles", what,
                                                         2 * queue_model.pass_time() + 2000));
      if (queue_model.pass_ends.size() == 0) begin
        scrub_stop(what);
        return;
      end
    end else begin
      check(queue_model.passes == 0 && r.passes == 0, $sformatf(
            "%s: %0d passes in the window and %0d in the model after %0d scrubs", what, r.passes,
            queue_model.passes, queue_model.history.size()));
    end

    // The read and its response
    check(read_in(accept), $sformatf("%s: the read was not accepted in cycle %0d", what, accept));
    check(responses != 0 && queue_model.inserts + queue_model.before_rise == 1, $sformatf(
          "%s: %0d responses queued and %0d before the rise, one corrected response expected",
          what, queue_model.inserts, queue_model.before_rise));
    check(queue_model.inserts == (place >= 0 ? 1 : 0), $sformatf(
          "%s: %0d addresses queued, %0d expected", what, queue_model.inserts, place >= 0));

    // Every scrub of the pass or the first few, and the pass ending with word depth - 1
    count = whole ? want_word.size() : SHORT;
    check(queue_model.history.size() >= count, $sformatf(
          "%s: %0d word scrubs by the end of the pass, %0d expected", what,
          queue_model.history.size(), count));
    for (int unsigned k = 0; k < count; k++) begin
      amb_scrub_word_t s;
      if (k >= queue_model.history.size()) break;
      s = queue_model.history[k];
      if (s.word == want_word[k] && s.kind == want_kind[k]) continue;
      error($sformatf("%s: scrub %0d of word %0d (%s) in cycle %0d, expected word %0d (%s)", what,
                      k, s.word, s.kind.name(), s.read, want_word[k], want_kind[k].name()));
      break;
    end
    if (whole)
      check(queue_model.history.size() >= count &&
            queue_model.history[count-1].ended == longint'(pass_end), $sformatf(
            "%s: the first pass ended in cycle %0d, not with scrub %0d of the pass", what,
            pass_end, count - 1));
    begin
      longint unsigned started = first + (accept == first ? 1 : 0);
      check(queue_model.history[0].read == longint'(started), $sformatf(
            "%s: first scrub read in cycle %0d, %0d expected", what, queue_model.history[0].read,
            started));
    end

    // The pass count in the window: none before the scrub of word depth - 1 that ends the pass,
    // one after it
    if (whole) begin
      longint unsigned ends = queue_model.history.size() >= count ?
          longint'(queue_model.history[count-1].ended) : env.vif.cycle;
      reads.push_back(r);
      foreach (reads[k]) begin
        if (reads[k].done < ends)
          check(reads[k].passes == 0, $sformatf(
                "%s: ONLINE_STATE read in cycles %0d to %0d shows %0d passes, before scrub %0d",
                what, reads[k].issued, reads[k].done, reads[k].passes, count - 1));
        else if (reads[k].issued > ends + PASS_SLACK)
          check(reads[k].passes == 1, $sformatf(
                "%s: ONLINE_STATE read in cycles %0d to %0d shows %0d passes, one ended in cycle %0d",
                what, reads[k].issued, reads[k].done, reads[k].passes, ends));
      end
    end

    // The word corrected once, by its demand scrub or by the patrol
    if (whole || place >= 0) expect_stored(target, clean, what);
    scrub_stop(what);
    check(queue_model.demands == (place >= 0 ? 1 : 0) &&
          queue_model.writebacks == (whole || place >= 0 ? 1 : 0), $sformatf(
          "%s: %0d demand scrubs and %0d write-backs, %0d and %0d expected", what,
          queue_model.demands, queue_model.writebacks, place >= 0, whole || place >= 0));
    check(contents.compare(main, spare_array(collar), report) == 0, $sformatf(
          "%s: stored words differ from the model:%s", what, report));

    // A word the patrol has not reached yet is put back for the next start
    if (!whole && place < 0)
      main.cells[phys(target)] = (main.cells[phys(target)] & ~mask) | clean;
  endtask

  virtual task run();
    int unsigned rates[$];
    int unsigned target;
    use_collar(pick_collar(7, 0));
    rates.push_back(0);
    rates.push_back(build == 6 ? 3 : 1);
    target = shape.words * 857 / 1024;

    // Every word written
    for (int unsigned w = 0; w < shape.words; w++)
      drv.push_write(w, {$urandom, $urandom, $urandom, $urandom, $urandom});
    drv.wait_idle(4 * shape.words);
    contents.start(main, spare_array(collar));

    foreach (rates[k]) measure(rates[k]);
    if (first_read.size() != rates.size()) return;
    check(first_read[rates[1]] - first_read[rates[0]] == rates[1] - rates[0], $sformatf(
          "collar %0d: first scrub read %0d cycles after the command at rate %0d, %0d at rate %0d",
          collar, first_read[rates[0]], rates[0], first_read[rates[1]], rates[1]));

    // The whole pass from the cycle before the rise to the cycle after the choice
    foreach (rates[k])
      for (int offset = -int'(rates[k]) - 3; offset <= int'(drv.lat) + 1; offset++)
        one_start(rates[k], offset, target, offset >= -int'(rates[k]) - 1 && offset <= 1);
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_scrub_demand_test_create(string name);
  case (name)
    "scrub_demand_first": begin
      amb_test_scrub_demand_first test = new();
      return test;
    end
    "scrub_demand_dups": begin
      amb_test_scrub_demand_dups test = new();
      return test;
    end
    "scrub_demand_drops": begin
      amb_test_scrub_demand_drops test = new();
      return test;
    end
    "scrub_stuck_loop": begin
      amb_test_scrub_stuck_loop test = new();
      return test;
    end
    "scrub_start_demand": begin
      amb_test_scrub_start_demand test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
