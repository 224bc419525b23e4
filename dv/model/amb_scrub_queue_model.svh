// DEMAND QUEUE MODEL
// One ECC collar's demand queue and word choice in scrub mode, fed cycle by cycle with what the
// testbench sees: corrected functional read responses at the port, and the engine's scrub reads
// and write-backs at the macro. Each cycle is fed as begin_cycle, scrub_read, write_back,
// func_write, response and end_cycle, in that order. The model checks the word of every scrub
// read and every write-back, and predicts the demand, drop, write-back and pass counts. The
// stored words and what a word scrub writes back come from the scrub model, which the
// write-backs keep up to date.
typedef enum {
  SCRUB_PATROL,
  SCRUB_DEMAND
} amb_scrub_kind_e;

typedef enum {
  DEMAND_INSERTED,
  DEMAND_IN_QUEUE,  // ignored, already queued
  DEMAND_IN_SCRUB,  // ignored, the word being scrubbed
  DEMAND_DROPPED,
  DEMAND_DISABLED  // ignored, before the collar saw its enable rise
} amb_demand_outcome_e;

typedef struct {
  int unsigned word;
  longint inserted;  // cycle of the response that queued it
} amb_demand_entry_t;

// One word scrub as the model followed it
typedef struct {
  amb_scrub_kind_e kind;
  int unsigned word;
  longint want;  // cycle the engine started wanting the read, -1 when unknown
  longint read;  // cycle the scrub read reached the macro
  longint ended;
  bit wrote_back;
} amb_scrub_word_t;

class amb_scrub_queue_model;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_MAX = 16'hFFFF;

  amb_shape_t shape;
  int unsigned collar;
  amb_scrub_model words;
  int unsigned depth;
  int unsigned lanes;
  int unsigned rate;

  // Engine state
  amb_demand_entry_t queue[$];
  amb_demand_entry_t queue_at_start[$];  // the queue at the start of the current cycle
  int unsigned patrol;  // next patrol word
  bit any_scrub;  // a word scrub since ONLINE_START
  amb_scrub_kind_e previous;
  longint want;  // cycle the next read is wanted, -1 while unknown
  longint want_earliest;  // bound on an unknown want: the start, or the last scrub's end
  longint rise;  // cycle the collar saw its enable rise, -1 while the test does not know it

  // The word being scrubbed
  bit scrubbing;
  amb_scrub_word_t current;
  int unsigned scrub_lanes;  // lanes the scrub read found to write back
  int unsigned pending_lanes;  // those still to write back
  amb_word_t repaired;  // the word after its write-back
  bit whole_word_pending;

  longint cycle;
  amb_scrub_word_t history[$];  // every word scrub ended since ONLINE_START
  longint pass_ends[$];  // cycles in which passes ended

  // Window counts since ONLINE_START, saturating
  int unsigned writebacks;
  int unsigned demands;
  int unsigned drops;
  int unsigned passes;

  // Events, for cover and for the tests' own checks
  int unsigned inserts;
  int unsigned dup_queued;
  int unsigned dup_scrubbing;
  int unsigned before_rise;
  int unsigned alternations;  // patrol words chosen while a demand word waited
  int unsigned unresolved;  // choices that the port does not tell apart (see scrub_read)
  string mismatches[$];

  function new(amb_shape_t shape, int unsigned collar, amb_scrub_model words);
    this.shape = shape;
    this.collar = collar;
    this.words = words;
    depth = int'(shape.words);
    lanes = shape_lanes(shape);
    reset();
  endfunction

  function void mismatch(string what);
    mismatches.push_back($sformatf("collar %0d cycle %0d: %s", collar, cycle, what));
  endfunction

  function void clear_counts();
    writebacks = 0;
    demands = 0;
    drops = 0;
    passes = 0;
    inserts = 0;
    dup_queued = 0;
    dup_scrubbing = 0;
    before_rise = 0;
    alternations = 0;
    unresolved = 0;
    history.delete();
    pass_ends.delete();
  endfunction

  function void clear_engine();
    queue.delete();
    queue_at_start.delete();
    patrol = 0;
    any_scrub = 1'b0;
    previous = SCRUB_PATROL;
    want = -1;
    rise = -1;
    scrubbing = 1'b0;
    current.ended = -1;
    pending_lanes = 0;
    whole_word_pending = 1'b0;
  endfunction

  // CONTROL
  // The core reset clears the queue, the counts and the engine
  function void reset();
    clear_engine();
    clear_counts();
    mismatches.delete();
  endfunction

  function void start(longint at, int unsigned rate);
    this.rate = rate;
    clear_engine();
    clear_counts();
    want_earliest = at;
  endfunction

  // The cycle in which the collar sees its enable rise, where the test knows it. The first read
  // is wanted rate + 1 cycles later, so the first word is chosen rate cycles after the rise. A
  // response before the rise meets a disabled engine and is not queued.
  function void enable_rise(longint at);
    rise = at;
    want = at + longint'(rate) + 1;
  endfunction

  // Once the collar has released the port the queue is emptied
  function void release_port();
    if (scrubbing) mismatch($sformatf("released while word %0d was being scrubbed", current.word));
    queue.delete();
    scrubbing = 1'b0;
  endfunction

  // CYCLE EVENTS
  function void begin_cycle(longint c);
    cycle = c;
    queue_at_start = queue;
  endfunction

  // Lanes the scrub writes back: those the scrub model corrects, every lane on a whole-word
  // collar, less the lanes that functional writes take out later
  function void decode_read(int unsigned word);
    bit writes;
    amb_word_t read_value = words.value(word);
    repaired = words.scrubbed(word, writes);
    pending_lanes = 0;
    scrub_lanes = 0;
    whole_word_pending = writes && shape.whole_word;
    if (!writes) return;
    for (int unsigned l = 0; l < lanes; l++)
      if (shape.whole_word || ((read_value ^ repaired) & amb_ecc_code::lane_bits(shape, l)) != '0)
        pending_lanes |= 1 << l;
    scrub_lanes = pending_lanes;
  endfunction

  // Which word the engine should have chosen, given the queue at the start of the read's cycle.
  // The choice falls in the cycle before the read is wanted and sees an address added in that
  // cycle, so a head queued from the wanted cycle on waits for the next choice. While that cycle
  // is unknown, a head queued from the bound on may or may not be seen, so either word is taken.
  function void expected_choice(output bit may_demand, output bit may_patrol);
    longint inserted;
    may_patrol = 1'b1;
    may_demand = 1'b0;
    if (queue_at_start.size() == 0 || (any_scrub && previous == SCRUB_DEMAND)) return;
    inserted = queue_at_start[0].inserted;
    if (want >= 0) begin
      may_demand = inserted < want;
      may_patrol = !may_demand;
    end else begin
      may_demand = 1'b1;
      may_patrol = inserted >= want_earliest;
    end
  endfunction

  // The engine's read of a logical word reached the macro
  function void scrub_read(int unsigned word);
    bit may_demand;
    bit may_patrol;
    bit demand_word;
    amb_scrub_kind_e kind;
    if (scrubbing)
      mismatch($sformatf("scrub read of word %0d while word %0d is still being scrubbed", word,
                         current.word));
    if (want >= 0 && cycle < want)
      mismatch($sformatf("scrub read of word %0d in cycle %0d, not wanted before %0d", word, cycle,
                         want));
    expected_choice(may_demand, may_patrol);
    demand_word = queue_at_start.size() != 0 && word == queue_at_start[0].word;
    if (may_demand && may_patrol && demand_word && word == patrol) begin
      unresolved++;
      kind = SCRUB_DEMAND;
    end else if (may_demand && demand_word) begin
      kind = SCRUB_DEMAND;
    end else if (may_patrol && word == patrol) begin
      kind = SCRUB_PATROL;
    end else begin
      mismatch($sformatf("scrub read of word %0d, expected %s", word,
                         may_demand ? $sformatf("demand word %0d", queue_at_start[0].word)
                                    : $sformatf("patrol word %0d", patrol)));
      // Follow the engine where the port tells which kind it took
      if (demand_word) kind = SCRUB_DEMAND;
      else begin
        kind = SCRUB_PATROL;
        patrol = word;
      end
    end
    if (kind == SCRUB_PATROL && queue_at_start.size() != 0 && any_scrub &&
        previous == SCRUB_DEMAND)
      alternations++;

    // The head leaves in the cycle its read reaches the macro
    if (kind == SCRUB_DEMAND) void'(queue.pop_front());
    current.kind = kind;
    current.word = word;
    current.want = want;
    current.read = cycle;
    current.ended = -1;
    current.wrote_back = 1'b0;
    scrubbing = 1'b1;
    decode_read(word);
  endfunction

  // The engine wrote the macro word of a logical word
  function void write_back(int unsigned word, amb_word_t data, amb_word_t mask);
    amb_word_t lanes_bits = '0;
    amb_word_t stored_bits = '0;
    for (int unsigned l = 0; l < lanes; l++) begin
      if (pending_lanes[l]) lanes_bits |= amb_ecc_code::lane_bits(shape, l);
      stored_bits |= amb_ecc_code::lane_bits(shape, l);
    end
    if (!scrubbing || word != current.word || pending_lanes == 0) begin
      mismatch($sformatf("write-back of word %0d, none pending", word));
      return;
    end
    if (cycle <= current.read + longint'(shape.read_lat))
      mismatch($sformatf("write-back of word %0d in cycle %0d, before its slot %0d", word, cycle,
                         current.read + longint'(shape.read_lat) + 1));
    // A whole-word macro has no write mask, so only the data is checked there
    if (!shape.whole_word && (mask & stored_bits) != lanes_bits)
      mismatch($sformatf("write-back of word %0d with mask 0x%0h, lanes 0x%0h expected", word,
                         mask & stored_bits, lanes_bits));
    if (((data ^ repaired) & lanes_bits) != '0)
      mismatch($sformatf("write-back of word %0d writes 0x%0h, 0x%0h expected", word,
                         data & lanes_bits, repaired & lanes_bits));
    if (pending_lanes == scrub_lanes) begin
      void'(words.scrub(word));
    end else begin
      words.stored[word] = (words.image(word) & ~lanes_bits) | (repaired & lanes_bits);
      words.writebacks++;
    end
    if (writebacks < COUNT_MAX) writebacks++;
    current.wrote_back = 1'b1;
    pending_lanes = 0;
    finish();
    want = cycle + longint'(rate) + 1;
  endfunction

  // A functional write accepted this cycle takes its lanes out of a pending write-back, and on a
  // whole-word collar cancels it
  function void func_write(int unsigned word, int unsigned written_lanes);
    if (!scrubbing || word != current.word || pending_lanes == 0) return;
    if (whole_word_pending) pending_lanes = 0;
    else pending_lanes &= ~written_lanes;
    // Before the read data is back nothing is pending yet, and the scrub ends with the data
    if (pending_lanes == 0 && cycle >= current.read + longint'(shape.read_lat)) begin
      finish();
      // The wait counts from the write-back slot; a later cancel leaves the next want unknown
      if (cycle <= current.read + longint'(shape.read_lat) + 1)
        want = current.read + longint'(shape.read_lat) + 2 + longint'(rate);
      else begin
        want = -1;
        want_earliest = cycle;
      end
    end
  endfunction

  // A functional read's response with the corrected flag was presented this cycle
  function amb_demand_outcome_e response(int unsigned word);
    amb_demand_entry_t entry;
    if (rise >= 0 && cycle < rise) begin
      before_rise++;
      return DEMAND_DISABLED;
    end
    foreach (queue_at_start[k]) begin
      if (queue_at_start[k].word == word) begin
        dup_queued++;
        return DEMAND_IN_QUEUE;
      end
    end
    if (being_scrubbed(word)) begin
      dup_scrubbing++;
      return DEMAND_IN_SCRUB;
    end
    if (queue_at_start.size() >= QUEUE_DEPTH) begin
      if (drops < COUNT_MAX) drops++;
      return DEMAND_DROPPED;
    end
    entry.word = word;
    entry.inserted = cycle;
    queue.push_back(entry);
    inserts++;
    return DEMAND_INSERTED;
  endfunction

  // Nothing to write back: the scrub ends read_lat cycles after its read
  function void end_cycle();
    if (!scrubbing || pending_lanes != 0) return;
    if (cycle == current.read + longint'(shape.read_lat)) begin
      finish();
      want = current.read + longint'(shape.read_lat) + 2 + longint'(rate);
    end
  endfunction

  function void finish();
    current.ended = cycle;
    scrubbing = 1'b0;
    any_scrub = 1'b1;
    previous = current.kind;
    if (current.kind == SCRUB_DEMAND) begin
      if (demands < COUNT_MAX) demands++;
    end else begin
      if (current.word == depth - 1) begin
        if (passes < COUNT_MAX) passes++;
        pass_ends.push_back(cycle);
      end
      patrol = (current.word + 1) % depth;
    end
    history.push_back(current);
  endfunction

  // QUERIES
  function bit queued(int unsigned word);
    foreach (queue[k]) if (queue[k].word == word) return 1'b1;
    return 1'b0;
  endfunction

  // From the cycle of its read through the cycle its scrub ends
  function bit being_scrubbed(int unsigned word);
    return (scrubbing || current.ended == cycle) && current.word == word;
  endfunction

  // Kinds of the scrubs ended, as a string of D and P
  function string kinds(int unsigned first = 0);
    string text = "";
    for (int unsigned k = first; k < history.size(); k++)
      text = {text, history[k].kind == SCRUB_DEMAND ? "D" : "P"};
    return text;
  endfunction

  // Cycles of a pass without functional traffic and without demand words
  function longint unsigned pass_time();
    return longint'(depth) * (longint'(shape.read_lat) + 2 + longint'(rate));
  endfunction
endclass
