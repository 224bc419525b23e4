// STEAL TIMING AROUND A WRITE-BACK
// A case sets a word with corrected lanes a few words ahead of the patrol and meets its word
// scrub with functional requests: a write that takes the lanes out while the read is in flight,
// one in the write-back slot, one after traffic held the write-back for a cycle, one of only
// some of the lanes, or none, each followed by a stream of reads and writes of far words. The
// watcher's cycles are checked against the steal rules on every collar, and on a single-port
// collar against a port model that gives the cycle of every acceptance and engine access.
typedef enum {
  STEAL_EARLY,  // the write takes the lanes in the cycle the read's data returns
  STEAL_SLOT,  // the write in the write-back slot
  STEAL_HELD,  // a far access holds the write-back for a cycle, then the write
  STEAL_PARTIAL,  // the write in the slot takes only one of the corrected lanes
  STEAL_MADE  // no write to the word, the stream from the slot on
} amb_steal_kind_e;

// A functional request, queued when the driver can present it in cycle sched at the earliest
typedef struct {
  bit write;
  int unsigned addr;
  logic [MAX_DATA_W-1:0] data;
  logic [MAX_BE_W-1:0] be;
  longint sched;
} amb_steal_op_t;

typedef struct {
  longint cycle;
  bit write;
  int unsigned word;  // logical
} amb_steal_access_t;

// One cycle at a collar: the requests and readies that its rising edge takes, the engine's
// accesses at the main macro and the read response presented
typedef struct {
  bit rd_valid;
  bit rd_accept;
  int unsigned rd_addr;
  bit wr_valid;
  bit wr_accept;
  int unsigned wr_addr;
  logic [MAX_DATA_W-1:0] wr_data;
  logic [MAX_BE_W-1:0] wr_be;
  bit rsp_valid;
  bit rsp_corrected;
  bit engine_read;
  int unsigned read_word;
  bit engine_write;
  int unsigned write_word;
} amb_steal_cycle_t;

// PORT SHARING MODEL
// One case, cycle by cycle from the cycle after the case word's scrub read: the driver's queue,
// the write-back of the case word and the scrub reads of the clean words after it. An engine
// access is wanted from its cycle on (the write-back from the slot, a scrub read rate + 1 cycles
// after the slot, the write-back or its drop, whichever came last). In a cycle it is wanted it
// takes an idle port. With a functional request on the port it steals once it has been blocked
// for the threshold in cycles and no access is left waiting from the last run of steals, and
// otherwise it is blocked while the request is accepted. Its count starts at 0. Every request on
// a port that the engine leaves is accepted.
// With threshold 0 a scrub read can be wanted in the cycle after a stealing write-back while the
// request that the write-back made wait still waits. Whether that read continues the run or
// starts a new one is not stated, so run_of_two picks the reading. Above threshold 0 a scrub
// read right after a write-back is never ready to steal, and both readings agree.
// On a 1R1W collar the model takes a steal to hold only its own port and every request to be
// accepted as soon as its port is free, which the specification does not require, so there it
// only gives the length of the case.
class amb_steal_port_model;
  localparam int FLIGHT = 0;
  localparam int WRITE_BACK = 1;
  localparam int READING = 2;
  localparam longint HORIZON = 400;

  amb_shape_t shape;
  bit dual;
  int unsigned lat;
  int unsigned rate;
  int unsigned threshold;
  bit run_of_two;

  longint present[];
  longint accept[];
  longint wb_cycle;
  longint drop_cycle;
  amb_steal_access_t accesses[$];
  longint last;
  bit ended;

  function new(amb_shape_t shape, int unsigned rate, int unsigned threshold, bit run_of_two);
    this.shape = shape;
    dual = shape.port == PORT_1R1W;
    lat = int'(shape.read_lat);
    this.rate = rate;
    this.threshold = threshold;
    this.run_of_two = run_of_two;
  endfunction

  // Runs until every request is accepted and the given number of scrub reads follow the case word
  function void run(amb_steal_op_t ops[$], int unsigned word, longint t, int unsigned due_lanes,
                    int unsigned reads);
    int unsigned n = ops.size();
    int unsigned head = 0;
    int rd = -1;
    int wr = -1;
    bit waits[];
    int unsigned pending = due_lanes;
    int state = FLIGHT;
    longint read_from = -1;
    int unsigned read_word = word + 1;
    int unsigned blocked = 0;
    int unsigned reads_made = 0;
    int unsigned accepted = 0;
    longint last_steal = -8;
    int unsigned run_length = 0;
    longint slot = t + longint'(lat) + 1;
    present = new[n];
    accept = new[n];
    waits = new[n];
    foreach (present[k]) begin
      present[k] = -1;
      accept[k] = -1;
      waits[k] = 1'b0;
    end
    wb_cycle = -1;
    drop_cycle = -1;
    accesses.delete();
    ended = 1'b0;
    last = t + HORIZON;
    for (longint c = t + 1; c <= t + HORIZON; c++) begin
      bit wants;
      bit read_port;
      bit busy;
      bit uses = 1'b0;
      bit stole = 1'b0;
      bit waiting = 1'b0;

      // Driver: a held request stays, a new one comes from the head of the queue
      if (rd < 0 && wr < 0) begin
        if (dual) begin
          if (head < n && ops[head].sched <= c && !ops[head].write) begin
            rd = int'(head);
            head++;
          end
          if (head < n && ops[head].sched <= c && ops[head].write) begin
            wr = int'(head);
            head++;
          end
        end else if (head < n && ops[head].sched <= c) begin
          if (ops[head].write) wr = int'(head);
          else rd = int'(head);
          head++;
        end
      end else if (dual) begin
        if (rd < 0 && head < n && ops[head].sched <= c && !ops[head].write) begin
          rd = int'(head);
          head++;
        end
        if (wr < 0 && head < n && ops[head].sched <= c && ops[head].write) begin
          wr = int'(head);
          head++;
        end
      end
      if (rd >= 0 && present[rd] < 0) present[rd] = c;
      if (wr >= 0 && present[wr] < 0) present[wr] = c;

      // Engine
      if (state == FLIGHT && c == slot) begin
        blocked = 0;
        if (pending != 0) state = WRITE_BACK;
        else begin
          state = READING;
          read_from = slot + longint'(rate) + 1;
        end
      end
      wants = state == WRITE_BACK || (state == READING && c >= read_from);
      read_port = state == READING;
      busy = dual ? (read_port ? rd >= 0 : wr >= 0) : (rd >= 0 || wr >= 0);
      foreach (waits[k]) if (waits[k] && accept[k] < 0) waiting = 1'b1;
      if (wants && !busy) uses = 1'b1;
      else if (wants && blocked >= threshold) begin
        bit continues = last_steal == c - 1 && run_length == 1;
        if (continues ? (run_of_two || !waiting) : !waiting) begin
          uses = 1'b1;
          stole = 1'b1;
        end
      end
      if (stole) begin
        run_length = last_steal == c - 1 ? run_length + 1 : 1;
        last_steal = c;
        if (dual) waits[read_port ? rd : wr] = 1'b1;
        else waits[rd >= 0 ? rd : wr] = 1'b1;
      end
      if (wants && !uses) blocked++;

      // Requests on the ports that the engine leaves
      for (int k = 0; k < 2; k++) begin
        int h = k == 0 ? rd : wr;
        if (h < 0 || (uses && (!dual || read_port == (k == 0)))) continue;
        accept[h] = c;
        accepted++;
        if (k == 0) rd = -1;
        else wr = -1;
        if (ops[h].write && ops[h].addr == word && state != READING) begin
          pending &= ~amb_ecc_code::write_lanes(shape, ops[h].be);
          if (state == WRITE_BACK && pending == 0) begin
            drop_cycle = c;
            state = READING;
            read_from = c + longint'(rate) + 1;
            blocked = 0;
          end
        end
      end

      if (uses) begin
        amb_steal_access_t e;
        e.cycle = c;
        e.write = state == WRITE_BACK;
        e.word = e.write ? word : read_word;
        accesses.push_back(e);
        if (e.write) begin
          wb_cycle = c;
          state = READING;
          read_from = c + longint'(rate) + 1;
        end else begin
          reads_made++;
          read_word++;
          read_from = c + longint'(lat) + 2 + longint'(rate);
        end
        blocked = 0;
      end
      if (reads_made >= reads && accepted == n) begin
        last = c;
        ended = 1'b1;
        return;
      end
    end
  endfunction

  // The first difference from another outcome, "" when there is none
  function string differs(longint other_accept[], longint other_wb, amb_steal_access_t other[$]);
    foreach (accept[k])
      if (other_accept[k] != accept[k])
        return $sformatf("request %0d accepted in cycle %0d, %0d expected", k, other_accept[k],
                         accept[k]);
    if (other_wb != wb_cycle)
      return $sformatf("write-back in cycle %0d, %0d expected", other_wb, wb_cycle);
    foreach (accesses[k]) begin
      if (k >= other.size())
        return $sformatf("no engine %s of word %0d in cycle %0d", accesses[k].write ? "write" :
                         "read", accesses[k].word, accesses[k].cycle);
      if (other[k].cycle != accesses[k].cycle || other[k].write != accesses[k].write ||
          other[k].word != accesses[k].word)
        return $sformatf("engine %s of word %0d in cycle %0d, %s of word %0d in cycle %0d expected",
                         other[k].write ? "write" : "read", other[k].word, other[k].cycle,
                         accesses[k].write ? "write" : "read", accesses[k].word,
                         accesses[k].cycle);
    end
    if (other.size() > accesses.size())
      return $sformatf("engine %s of word %0d in cycle %0d not expected",
                       other[accesses.size()].write ? "write" : "read",
                       other[accesses.size()].word, other[accesses.size()].cycle);
    return "";
  endfunction
endclass

// COLLAR WATCHER
// Follows one collar one cycle behind: at each falling edge it samples the requests and readies
// for the next rising edge, and then takes the previous cycle with its macro accesses. A macro
// access in the cycle of an accepted functional request of its kind and word is that request's,
// and every other one is the engine's. Each cycle goes to the demand queue model, which checks
// the word of every scrub read and every write-back, and to the scrub model, which holds the
// stored words with the functional writes and the write-backs.
class amb_steal_watch;
  virtual amb_tb_if vif;
  int unsigned collar;
  amb_shape_t shape;
  amb_fault_array main;
  amb_fault_array spare;
  amb_repair_map mapping;
  amb_scrub_model contents;
  amb_scrub_queue_model queue_model;
  logic [MAX_DATA_W-1:0] func_mask;

  bit watching = 1'b0;
  bit recording = 1'b0;
  amb_steal_cycle_t seen[longint];  // cycles recorded in the current case
  longint scrub_reads[int unsigned];  // last scrub read of each logical word
  int last_scrub_word = -1;
  longint taken = -1;  // last cycle taken
  amb_steal_cycle_t sampled;
  longint sampled_cycle = -1;
  int unsigned read_words[$];  // accepted functional reads not yet returned

  function new(virtual amb_tb_if vif, int unsigned collar, amb_shape_t shape,
               amb_fault_array main, amb_fault_array spare);
    this.vif = vif;
    this.collar = collar;
    this.shape = shape;
    this.main = main;
    this.spare = spare;
    mapping = new(shape);
    contents = new(shape, collar);
    queue_model = new(shape, collar, contents);
    func_mask = (MAX_DATA_W'(1) << shape_func_w(shape)) - 1;
  endfunction

  function void start(longint at, int unsigned rate);
    main.access_log.delete();
    main.access_log_on = 1'b1;
    contents.start(main, spare);
    queue_model.start(at, rate);
    scrub_reads.delete();
    last_scrub_word = -1;
    read_words.delete();
    watching = 1'b1;
  endfunction

  function void sample(longint c);
    amb_func_req_t req = vif.func_req[collar];
    amb_func_rsp_t rsp = vif.func_rsp[collar];
    amb_steal_cycle_t r;
    r.rd_valid = req.rd_valid === 1'b1;
    r.rd_accept = r.rd_valid && rsp.rd_ready === 1'b1;
    r.rd_addr = int'(req.rd_addr);
    r.wr_valid = req.wr_valid === 1'b1;
    r.wr_accept = r.wr_valid && rsp.wr_ready === 1'b1;
    r.wr_addr = int'(req.wr_addr);
    r.wr_data = req.wr_data & func_mask;
    r.wr_be = req.wr_be;
    r.rsp_valid = rsp.rd_valid === 1'b1;
    r.rsp_corrected = rsp.rd_corrected === 1'b1;
    r.engine_read = 1'b0;
    r.read_word = 0;
    r.engine_write = 1'b0;
    r.write_word = 0;
    sampled = r;
    sampled_cycle = c;
  endfunction

  function void take(longint c);
    amb_steal_cycle_t r = sampled;
    bit func_read_seen = 1'b0;
    bit func_write_seen = 1'b0;
    amb_fault_array::amb_port_access_t reads[$];
    amb_fault_array::amb_port_access_t writes[$];
    while (main.access_log.size() != 0 && main.access_log[0].cycle <= c) begin
      amb_fault_array::amb_port_access_t entry = main.access_log.pop_front();
      if (entry.cycle != c) continue;
      if (entry.write) writes.push_back(entry);
      else reads.push_back(entry);
    end
    if (!watching) return;
    queue_model.begin_cycle(c);

    // Reads first: a 1R1W macro reads before it writes
    foreach (reads[k]) begin
      int unsigned word = mapping.logical_word(reads[k].word);
      if (r.rd_accept && !func_read_seen && reads[k].word == mapping.physical_word(r.rd_addr)) begin
        func_read_seen = 1'b1;
        continue;
      end
      if (word >= shape.words) begin
        amb_report::error($sformatf("collar %0d: macro read of raw word %0d in cycle %0d", collar,
                                    reads[k].word, c));
        continue;
      end
      if (r.engine_read)
        amb_report::error($sformatf("collar %0d: two engine reads in cycle %0d", collar, c));
      r.engine_read = 1'b1;
      r.read_word = word;
      scrub_reads[word] = c;
      last_scrub_word = int'(word);
      queue_model.scrub_read(word);
    end
    foreach (writes[k]) begin
      int unsigned word = mapping.logical_word(writes[k].word);
      if (r.wr_accept && !func_write_seen && writes[k].word == mapping.physical_word(r.wr_addr))
      begin
        func_write_seen = 1'b1;
        continue;
      end
      if (word >= shape.words) begin
        amb_report::error($sformatf("collar %0d: macro write of raw word %0d in cycle %0d",
                                    collar, writes[k].word, c));
        continue;
      end
      r.engine_write = 1'b1;
      r.write_word = word;
      queue_model.write_back(word, writes[k].data, writes[k].mask);
    end
    if (r.rd_accept && !func_read_seen)
      amb_report::error($sformatf("collar %0d: functional read of word %0d accepted in cycle %0d without a macro read",
                                  collar, r.rd_addr, c));
    if (r.wr_accept && !func_write_seen)
      amb_report::error($sformatf("collar %0d: functional write of word %0d accepted in cycle %0d without a macro write",
                                  collar, r.wr_addr, c));

    // Functional writes in acceptance order, and the responses
    if (r.wr_accept) begin
      int unsigned lanes = amb_ecc_code::write_lanes(shape, r.wr_be);
      queue_model.func_write(r.wr_addr, lanes);
      contents.write(r.wr_addr, r.wr_data, lanes);
    end
    if (r.rd_accept) read_words.push_back(r.rd_addr);
    if (r.rsp_valid) begin
      if (read_words.size() == 0)
        amb_report::error($sformatf("collar %0d: response in cycle %0d without a read", collar, c));
      else begin
        int unsigned word = read_words.pop_front();
        if (r.rsp_corrected) void'(queue_model.response(word));
      end
    end
    queue_model.end_cycle();
    while (queue_model.mismatches.size() != 0)
      amb_report::error(queue_model.mismatches.pop_front());
    if (recording) seen[c] = r;
    taken = c;
  endfunction

  task automatic run();
    forever begin
      @(negedge vif.clk);
      #10;
      if (sampled_cycle >= 0) take(sampled_cycle);
      sample(longint'(vif.cycle));
    end
  endtask
endclass

// STEAL THRESHOLD AFTER A DROPPED WRITE-BACK
// On the shallowest ECC collar of each port kind and latency, in scrub mode at rate 0 with
// thresholds 0, 1 and 2 and at rate 1 with threshold 1: no engine access steals a port before it
// has been blocked for the threshold or lets an idle port go, a steal comes once the threshold is
// reached, and no request waits more than 2 cycles. On a single-port collar every request is
// accepted, and the write-back and the scrub reads after it reach the macro, in the cycles of the
// port model. The word ends with the functional data in the written lanes and the corrected
// codeword in the others, and SCRUB_WRITEBACKS counts the write-backs made.
class amb_test_scrub_steal_wait extends amb_scrub_race_base;
  localparam int unsigned STEAL_GAP = 4;  // words between the engine and a case word
  localparam int unsigned READS_AFTER = 2;  // scrub reads followed after the case word
  localparam longint DUAL_SLACK = 8;  // cycles a 1R1W collar may take beyond the model

  amb_steal_watch watches[int unsigned];
  int unsigned collars[$];
  logic [63:0] which;
  int unsigned expected_writebacks[int unsigned];
  int unsigned cases = 0;
  int unsigned readings[2];  // threshold 0 cases that only one reading of a run matches
  bit trace = $test$plusargs("STEAL_TRACE");  // every cycle of every case, and the model's view

  function string collar_text(int unsigned c);
    return $sformatf("collar %0d (%s, latency %0d, %0d lanes)", c, cfg.shape[c].port.name(),
                     cfg.shape[c].read_lat, shape_lanes(cfg.shape[c]));
  endfunction

  task automatic phase_start(int unsigned rate, int unsigned threshold);
    scrub_rate = rate;
    scrub_threshold = threshold;
    scrub_config(rate, threshold, which);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      watches[c].start(longint'(env.vif.cycle), rate);
      expected_writebacks[c] = 0;
    end
    online_start();
    foreach (collars[k]) begin
      env.func[collars[k]].check_waits = 1'b1;
      env.func[collars[k]].reset_waits();
    end
  endtask

  task automatic phase_stop(string what);
    int unsigned passes = 0;
    logic [31:0] value;
    online_stop();
    wait_clk(4);
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      amb_steal_watch w = watches[c];
      int unsigned writebacks;
      int unsigned demands;
      int unsigned drops;
      int unsigned errors;
      string report;
      w.watching = 1'b0;
      w.queue_model.release_port();
      while (w.queue_model.mismatches.size() != 0) error(w.queue_model.mismatches.pop_front());
      scrub_counts(c, writebacks, demands, drops);
      check(writebacks == expected_writebacks[c] && writebacks == w.queue_model.writebacks &&
            demands == 0 && drops == 0, $sformatf(
            "%s, collar %0d: SCRUB_WRITEBACKS %0d, SCRUB_DEMANDS %0d, SCRUB_DROPS %0d, expected %0d write-backs (queue model %0d) and no demand",
            what, c, writebacks, demands, drops, expected_writebacks[c],
            w.queue_model.writebacks));
      reg_read(window(c, 40), value);
      check(value[31:16] == w.queue_model.passes && value[3] && !value[1], $sformatf(
            "%s, collar %0d: ONLINE_STATE 0x%08h, %0d passes in scrub mode without an error expected",
            what, c, value, w.queue_model.passes));
      passes += w.queue_model.passes;
      errors = w.contents.compare(main_array(c), spare_array(c), report);
      check(errors == 0, $sformatf("%s, collar %0d: %0d words differ from the scrub model:%s", what,
                                   c, errors, report));
    end
    reg_read(REG_ONLINE_STATUS, value);
    check(value[31:16] == passes && !value[1], $sformatf(
          "%s: ONLINE_STATUS 0x%08h, %0d passes without an error expected", what, value, passes));
    report_waits(which, what);
  endtask

  // A case word STEAL_GAP words ahead of the engine, with room for the reads after it
  function int unsigned pick_word(int unsigned c);
    int unsigned depth = cfg.shape[c].words;
    int unsigned a = int'(watches[c].last_scrub_word) + STEAL_GAP;
    if (a + READS_AFTER + 4 >= depth) a = STEAL_GAP;
    return a;
  endfunction

  // STEAL RULES ON THE OBSERVED CYCLES
  // Port k is the single port of an SP collar, or the read (0) and write (1) port of a 1R1W
  // collar. The engine access of each cycle is set against the cycle it is wanted from, which the
  // observed write-back, drop and reads give, and the accesses accepted on its port since then.
  // The rules: an engine access takes an idle port in the first cycle it is wanted, never steals
  // before it has been blocked for the threshold, steals once it has been unless a request that
  // an earlier steal held still waits, makes runs of at most two steals, and shares no cycle with
  // an accepted request on its port. A request is accepted within 2 cycles, and in every cycle in
  // which the engine does not use its port. On a 1R1W collar the specification leaves free
  // whether a steal also holds the other port and in which order requests to different words
  // are accepted, so there a request may also wait while the engine uses the other port or while
  // an older request waits on the other port.
  function void check_rules(int unsigned c, string tag, int unsigned a, longint t,
                            int unsigned due, longint last);
    localparam int FLIGHT = 0;
    localparam int WRITE_BACK = 1;
    localparam int READING = 2;
    amb_steal_watch w = watches[c];
    amb_shape_t s = cfg.shape[c];
    bit dual = s.port == PORT_1R1W;
    int unsigned ports = dual ? 2 : 1;
    longint slot = t + longint'(s.read_lat) + 1;
    longint from = -1;
    longint since[2] = '{-1, -1};
    bit held[2] = '{1'b0, 1'b0};
    longint last_steal = -8;
    int unsigned run_length = 0;
    int unsigned blocked = 0;
    int unsigned pending = due;
    int unsigned reads = 0;
    int state = FLIGHT;
    for (longint x = t + 1; x <= last; x++) begin
      amb_steal_cycle_t r = w.seen[x];
      bit presented[2];
      bit accepted[2];
      bit uses[2];
      bit wants;
      int port;
      bit waiting = held[0] || held[1];
      bit stole = 1'b0;
      string what;
      if (dual) begin
        presented = '{r.rd_valid, r.wr_valid};
        accepted = '{r.rd_accept, r.wr_accept};
        uses = '{r.engine_read, r.engine_write};
      end else begin
        presented = '{r.rd_valid || r.wr_valid, 1'b0};
        accepted = '{r.rd_accept || r.wr_accept, 1'b0};
        uses = '{r.engine_read || r.engine_write, 1'b0};
      end
      for (int k = 0; k < int'(ports); k++) if (presented[k] && since[k] < 0) since[k] = x;

      // The engine access wanted in this cycle, if any
      if (state == FLIGHT && x == slot) begin
        if (pending != 0) begin
          state = WRITE_BACK;
          from = slot;
        end else begin
          state = READING;
          from = slot + longint'(scrub_rate) + 1;
        end
        blocked = 0;
      end
      wants = state == WRITE_BACK || (state == READING && x >= from);
      port = (dual && state == WRITE_BACK) ? 1 : 0;
      what = state == WRITE_BACK ? $sformatf("write-back of word %0d", a) :
          $sformatf("scrub read of word %0d", a + 1 + reads);
      if (r.engine_write && !(wants && state == WRITE_BACK && r.write_word == a))
        error($sformatf("%s: engine write of word %0d in cycle %0d, no write-back wanted", tag,
                        r.write_word, x));
      if (r.engine_read && !(wants && state == READING && r.read_word == a + 1 + reads))
        error($sformatf("%s: scrub read of word %0d in cycle %0d, %s", tag, r.read_word, x,
                        state == READING ?
                        $sformatf("word %0d wanted from cycle %0d", a + 1 + reads, from) :
                        "a write-back pending"));
      if (wants) begin
        if (uses[port]) begin
          stole = presented[port];
          if (stole) begin
            check(blocked >= scrub_threshold, $sformatf(
                  "%s: %s in cycle %0d took the port from a waiting functional request after %0d blocked cycles (wanted from cycle %0d), threshold %0d",
                  tag, what, x, blocked, from, scrub_threshold));
            check(!waiting || (last_steal == x - 1 && run_length == 1), $sformatf(
                  "%s: %s stole the port in cycle %0d while a request held by a steal in cycle %0d still waited",
                  tag, what, x, last_steal));
          end
        end else if (!presented[port]) begin
          error($sformatf("%s: %s, wanted from cycle %0d, left the port idle in cycle %0d", tag,
                          what, from, x));
        end else begin
          check(blocked < scrub_threshold || waiting, $sformatf(
                "%s: %s, wanted from cycle %0d, blocked for %0d cycles, did not steal in cycle %0d, threshold %0d",
                tag, what, from, blocked, x, scrub_threshold));
          if (accepted[port]) blocked++;
        end
      end

      // Requests
      for (int k = 0; k < int'(ports); k++) begin
        if (uses[k] && accepted[k])
          error($sformatf("%s: functional access accepted in cycle %0d, in which the engine used its port",
                          tag, x));
        if (presented[k] && !accepted[k] && !uses[k] &&
            !(dual && (uses[1-k] || (presented[1-k] && since[1-k] < since[k]))))
          error($sformatf("%s: functional %s waits in cycle %0d, in which the engine does not use its port",
                          tag, dual && k == 1 ? "write" : "request", x));
        if (presented[k] && !accepted[k] && x - since[k] >= 2)
          error($sformatf("%s: functional %s presented in cycle %0d not accepted in cycle %0d", tag,
                          dual && k == 1 ? "write" : "request", since[k], x));
      end
      if (stole) begin
        run_length = last_steal == x - 1 ? run_length + 1 : 1;
        last_steal = x;
        check(run_length <= 2, $sformatf("%s: a run of %0d steals ending in cycle %0d", tag,
                                         run_length, x));
        for (int k = 0; k < int'(ports); k++) if (presented[k] && !accepted[k]) held[k] = 1'b1;
      end
      for (int k = 0; k < int'(ports); k++)
        if (accepted[k]) begin
          since[k] = -1;
          held[k] = 1'b0;
        end

      // The engine's next access
      if (r.wr_accept && r.wr_addr == a && state != READING) begin
        pending &= ~amb_ecc_code::write_lanes(s, r.wr_be);
        if (state == WRITE_BACK && pending == 0) begin
          state = READING;
          from = x + longint'(scrub_rate) + 1;
          blocked = 0;
        end
      end
      if (wants && uses[port]) begin
        if (state == WRITE_BACK) begin
          state = READING;
          from = x + longint'(scrub_rate) + 1;
        end else begin
          reads++;
          from = x + longint'(s.read_lat) + 2 + longint'(scrub_rate);
        end
        blocked = 0;
      end
    end
    check(state == READING && reads >= READS_AFTER, $sformatf(
          "%s: %0d scrub reads after the word by cycle %0d%s", tag, reads, last,
          state == WRITE_BACK ? ", the write-back still pending" : ""));
  endfunction

  // ONE CASE
  task automatic steal_case(int unsigned c, amb_steal_kind_e kind);
    amb_steal_watch w = watches[c];
    amb_shape_t s = cfg.shape[c];
    amb_fault_array main = main_array(c);
    amb_func_driver drv = env.func[c];
    bit dual = s.port == PORT_1R1W;
    int unsigned lat = s.read_lat;
    int unsigned depth = s.words;
    int unsigned all = amb_scrub_race_word::all_lanes(s);
    int unsigned stream = 2 * scrub_threshold + 4;
    int unsigned a;
    int unsigned p;
    int unsigned ce;
    int unsigned wlanes;
    int unsigned due;
    int unsigned far;
    amb_word_t found;
    amb_word_t want;
    amb_word_t cmp = compared_mask(c);
    longint t0 = -1;
    longint t;
    longint slot;
    longint last;
    longint window_end;
    longint waited;
    amb_steal_op_t ops[$];
    amb_steal_op_t op;
    amb_steal_port_model models[2];
    longint seen_present[];
    longint seen_accept[];
    longint seen_wb = -1;
    amb_steal_access_t engine[$];
    int unsigned read_ops[$];
    int unsigned write_ops[$];
    int cur_read = -1;
    int cur_write = -1;
    int unsigned next_read = 0;
    int unsigned next_write = 0;
    string tag;
    string diff[2];

    // The word and its errors
    waited = env.vif.cycle;
    while (w.last_scrub_word < 0 && env.vif.cycle - waited < 2000) @(negedge env.vif.clk);
    sync();
    a = pick_word(c);
    p = phys(c, a);
    far = (a + depth / 2) % depth;
    case (kind)
      STEAL_PARTIAL: begin
        ce = all;
        wlanes = 1 << $urandom_range(shape_lanes(s) - 1);
      end
      STEAL_MADE: begin
        ce = $urandom_range(all, 1);
        wlanes = 0;
      end
      default: begin
        ce = $urandom_range(all, 1);
        wlanes = ce | $urandom_range(all);
      end
    endcase
    tag = $sformatf("%s rate %0d threshold %0d, %s, word %0d, corrected lanes 0x%0h", collar_text(
                    c), scrub_rate, scrub_threshold, kind.name(), a, ce);
    found = (main.cells[p] & ~stored_mask(c)) |
        amb_scrub_race_word::with_errors(s, random_data(c), ce, 0);
    w.contents.flip(a, (found ^ w.contents.value(a)) & stored_mask(c));
    main.cells[p] = found;
    due = amb_scrub_race_word::due(s, found, 0);
    w.scrub_reads.delete(a - 1);
    w.scrub_reads.delete(a);
    w.seen.delete();
    w.recording = 1'b1;

    // The read of the word before it gives the cycle of the case word's read
    waited = env.vif.cycle;
    while (!w.scrub_reads.exists(a - 1)) begin
      if (env.vif.cycle - waited > longint'(depth) * (lat + 2 + scrub_rate) + 400) begin
        error($sformatf("%s: no scrub read of word %0d", tag, a - 1));
        w.recording = 1'b0;
        return;
      end
      @(negedge env.vif.clk);
      #20;
    end
    t0 = w.scrub_reads[a-1];
    t = t0 + lat + 2 + scrub_rate;
    slot = t + lat + 1;

    // Requests: the case's own, then a stream of far reads and writes (on a 1R1W collar reads,
    // with one write presented together with the first)
    op.data = '0;
    op.be = '0;
    if (kind == STEAL_HELD) begin
      op.write = dual;
      op.addr = (far + stream + 1) % depth;
      op.data = random_data(c);
      op.be = amb_ecc_code::lane_be(s, all);
      op.sched = slot;
      ops.push_back(op);
    end
    if (kind != STEAL_MADE) begin
      op.write = 1'b1;
      op.addr = a;
      op.data = random_data(c);
      op.be = amb_ecc_code::lane_be(s, wlanes);
      op.sched = kind == STEAL_EARLY ? t + lat : slot;
      ops.push_back(op);
    end
    for (int unsigned k = 0; k < stream; k++) begin
      op.write = dual ? k == 1 : k % 2 == 1;
      op.addr = (far + k) % depth;
      op.data = random_data(c);
      op.be = amb_ecc_code::lane_be(s, $urandom_range(all, 1));
      op.sched = kind == STEAL_EARLY ? slot + 1 + scrub_rate : slot;
      ops.push_back(op);
    end
    foreach (ops[k]) if (ops[k].write) write_ops.push_back(k);
    else read_ops.push_back(k);

    // What the specification makes of them
    for (int b = 0; b < 2; b++) begin
      models[b] = new(s, scrub_rate, scrub_threshold, b[0]);
      models[b].run(ops, a, t, due, READS_AFTER);
      if (!models[b].ended) error($sformatf("%s: the port model does not end", tag));
    end
    if (scrub_threshold != 0) begin
      string d = models[0].differs(models[1].accept, models[1].wb_cycle, models[1].accesses);
      check(d == "", $sformatf("%s: the readings of a run differ above threshold 0: %s", tag, d));
    end
    last = models[0].last > models[1].last ? models[0].last : models[1].last;
    window_end = last + (dual ? DUAL_SLACK : 0);

    // Queued for their cycles
    foreach (ops[k]) begin
      if (k == 0 || ops[k].sched != ops[k-1].sched) before_cycle(ops[k].sched);
      if (ops[k].write) drv.push_write(ops[k].addr, ops[k].data, ops[k].be);
      else drv.push_read(ops[k].addr);
    end
    while (w.taken < window_end + 4) begin
      @(negedge env.vif.clk);
      #20;
    end
    w.recording = 1'b0;

    // The port and the macro as seen
    if (!w.seen.exists(t) || !w.seen[t].engine_read || w.seen[t].read_word != a) begin
      error($sformatf("%s: no scrub read of the word in cycle %0d (word %0d read in %0d)", tag, t,
                      a - 1, t0));
      return;
    end
    seen_present = new[ops.size()];
    seen_accept = new[ops.size()];
    foreach (seen_present[k]) begin
      seen_present[k] = -1;
      seen_accept[k] = -1;
    end
    for (longint x = t + 1; x <= window_end + 4; x++) begin
      amb_steal_cycle_t r;
      if (!w.seen.exists(x)) begin
        error($sformatf("%s: cycle %0d not followed", tag, x));
        return;
      end
      r = w.seen[x];
      if (r.rd_valid && cur_read < 0) begin
        if (next_read < read_ops.size()) begin
          cur_read = int'(read_ops[next_read++]);
          seen_present[cur_read] = x;
          check(r.rd_addr == ops[cur_read].addr, $sformatf(
                "%s: read of word %0d presented in cycle %0d, word %0d expected", tag, r.rd_addr, x,
                ops[cur_read].addr));
        end else
          error($sformatf("%s: an unexpected read of word %0d in cycle %0d", tag, r.rd_addr, x));
      end
      if (r.rd_accept && cur_read >= 0) begin
        seen_accept[cur_read] = x;
        cur_read = -1;
      end
      if (r.wr_valid && cur_write < 0) begin
        if (next_write < write_ops.size()) begin
          cur_write = int'(write_ops[next_write++]);
          seen_present[cur_write] = x;
          check(r.wr_addr == ops[cur_write].addr, $sformatf(
                "%s: write of word %0d presented in cycle %0d, word %0d expected", tag, r.wr_addr,
                x, ops[cur_write].addr));
        end else error($sformatf("%s: an unexpected write of word %0d in cycle %0d", tag, r.wr_addr,
                                 x));
      end
      if (r.wr_accept && cur_write >= 0) begin
        seen_accept[cur_write] = x;
        cur_write = -1;
      end
      if (x <= window_end && (r.engine_read || r.engine_write)) begin
        amb_steal_access_t e;
        e.cycle = x;
        e.write = r.engine_write;
        e.word = r.engine_write ? r.write_word : r.read_word;
        if (r.engine_read && r.engine_write)
          error($sformatf("%s: engine read and write in cycle %0d", tag, x));
        engine.push_back(e);
        if (e.write && e.word == a && seen_wb < 0) seen_wb = x;
      end
    end

    if (trace) begin
      for (longint x = t; x <= window_end + 4; x++) begin
        amb_steal_cycle_t r = w.seen[x];
        string line = $sformatf("TRACE %s: cycle %0d", tag, x);
        if (r.rd_valid)
          line = {line, $sformatf(" read %0d%s", r.rd_addr, r.rd_accept ? "" : " waits")};
        if (r.wr_valid)
          line = {line, $sformatf(" write %0d%s", r.wr_addr, r.wr_accept ? "" : " waits")};
        if (r.engine_read) line = {line, $sformatf(" scrub read %0d", r.read_word)};
        if (r.engine_write) line = {line, $sformatf(" write-back %0d", r.write_word)};
        $display("%s", line);
      end
      foreach (ops[k])
        $display("TRACE %s: request %0d %s %0d queued for %0d, presented %0d accepted %0d, model %0d and %0d",
                 tag, k, ops[k].write ? "write" : "read", ops[k].addr, ops[k].sched,
                 seen_present[k], seen_accept[k], models[0].accept[k], models[1].accept[k]);
      foreach (models[1].accesses[k])
        $display("TRACE %s: model engine %s %0d in cycle %0d", tag,
                 models[1].accesses[k].write ? "write" : "read", models[1].accesses[k].word,
                 models[1].accesses[k].cycle);
    end

    // Waits and the steal rules, then on an SP collar every cycle against the model
    foreach (ops[k])
      check(seen_accept[k] >= 0 && seen_accept[k] - seen_present[k] <= 2, $sformatf(
            "%s: %s of word %0d presented in cycle %0d, accepted in cycle %0d", tag,
            ops[k].write ? "write" : "read", ops[k].addr, seen_present[k], seen_accept[k]));
    check_rules(c, tag, a, t, due, window_end);
    if (!dual) begin
      for (int b = 0; b < 2; b++) diff[b] = models[b].differs(seen_accept, seen_wb, engine);
      if (diff[0] != "" && diff[1] != "")
        error($sformatf("%s: %s (read of the word in cycle %0d)", tag, diff[1], t));
      else if (diff[0] != diff[1]) readings[diff[1] == "" ? 1 : 0]++;
    end

    // The word: functional writes and the write-back in the order seen
    want = found;
    begin
      int unsigned written = 0;
      for (longint x = t + 1; x <= window_end; x++) begin
        foreach (ops[k])
          if (ops[k].write && ops[k].addr == a && seen_accept[k] == x) begin
            int unsigned l = amb_ecc_code::write_lanes(s, ops[k].be);
            want = amb_scrub_race_word::func_write(s, want, ops[k].data, l);
            if (seen_wb < 0 || x < seen_wb) written |= l;
          end
        if (x == seen_wb) want = amb_scrub_race_word::write_back(s, want, found, due & ~written);
      end
      if (seen_wb >= 0) expected_writebacks[c]++;
    end
    check((main.cells[p] & cmp) == (want & cmp), $sformatf(
          "%s: the word holds 0x%0h, expected 0x%0h (found 0x%0h)", tag, main.cells[p] & cmp,
          want & cmp, found & cmp));

    // A read of it returns the written data with no error
    drv.push_read(a);
    drv.wait_idle(200);
    cases++;
    amb_report::debug($sformatf("%s: read in cycle %0d, write-back in %0d", tag, t, seen_wb));
  endtask

  virtual task run();
    int unsigned rates[4] = '{0, 0, 0, 1};
    int unsigned thresholds[4] = '{0, 1, 2, 1};
    collars_by_timing(collars);
    if (collars.size() == 0) begin
      error("the build has no ECC collar without the whole-word flag");
      return;
    end
    which = '0;
    foreach (collars[k]) begin
      int unsigned c = collars[k];
      which[c] = 1'b1;
      watches[c] = new(env.vif, c, cfg.shape[c], main_array(c), spare_array(c));
      fork
        watches[c].run();
      join_none
      info($sformatf("%s", collar_text(c)));
    end
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    foreach (rates[r]) begin
      string what = $sformatf("rate %0d, threshold %0d", rates[r], thresholds[r]);
      phase_start(rates[r], thresholds[r]);
      wait_clk(20);
      foreach (collars[k]) begin
        int unsigned c = collars[k];
        for (int kind = int'(STEAL_EARLY); kind <= int'(STEAL_MADE); kind++) begin
          if (kind == int'(STEAL_PARTIAL) && shape_lanes(cfg.shape[c]) < 2) continue;
          steal_case(c, amb_steal_kind_e'(kind));
        end
      end
      phase_stop(what);
    end
    expect_int(INT_ONLINE_ERR, 1'b0, "corrected scrub reads only");
    info($sformatf("%0d cases, threshold 0 runs matched by one reading only: %0d new run, %0d run of two",
                   cases, readings[0], readings[1]));
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_scrub_steal_test_create(string name);
  case (name)
    "scrub_steal_wait": begin
      amb_test_scrub_steal_wait test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
