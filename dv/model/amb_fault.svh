// FAULT BASE
// A fault acts on the cells of one macro through hooks that the faulty array calls on every
// access. Cells are named by physical word address and IO bit; a physical column is
// bit x mux + mux select, so two cells are neighbours when their columns differ by one.
virtual class amb_fault;
  int unsigned id;
  string kind;

  function new(string kind);
    this.kind = kind;
    id = 0;
  endfunction

  pure virtual function string describe();

  // Words whose cells the fault touches, for the spacing of random placements
  pure virtual function void cover_words(inout int unsigned words[$]);

  // Bring the cell state in line with the fault (stuck values, state coupling)
  virtual function void enforce(amb_fault_array array);
  endfunction

  // Value a word takes when written, before coupling effects
  virtual function amb_word_t filter_write(int unsigned word, amb_word_t old_value,
                                           amb_word_t new_value);
    return new_value;
  endfunction

  // Effects of a completed word write on other cells
  virtual function void after_write(amb_fault_array array, int unsigned word,
                                    amb_word_t old_value, amb_word_t new_value);
  endfunction

  // Decoder input after a slow address line
  virtual function int unsigned delay_addr(amb_fault_array array, bit is_read,
                                           int unsigned request, int unsigned addr,
                                           longint cycle);
    return addr;
  endfunction

  // Words an address selects
  virtual function void decode(int unsigned addr, inout int unsigned targets[$]);
  endfunction

  // Value seen at the sense amplifiers
  virtual function amb_word_t filter_read(amb_fault_array array, longint cycle,
                                          amb_word_t value);
    return value;
  endfunction

  // Time passing before an access of the array in this cycle
  virtual function void age(amb_fault_array array, longint cycle);
  endfunction

  // A completed access and the words it selected
  virtual function void observe(amb_fault_array array, bit is_read, int unsigned targets[$],
                                longint cycle);
  endfunction
endclass

// STUCK-AT
// Innovative Design and Application of a High-Reliability SRAM Built-In Self-Test Circuit,
// section 2.2.1: the cell always holds one value whatever is written.
class amb_fault_stuck extends amb_fault;
  int unsigned word;
  int unsigned bit_index;
  bit value;

  function new(int unsigned word, int unsigned bit_index, bit value);
    super.new("stuck-at");
    this.word = word;
    this.bit_index = bit_index;
    this.value = value != 0;
  endfunction

  virtual function string describe();
    return $sformatf("SA%0d word %0d bit %0d", value, word, bit_index);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(word);
  endfunction

  virtual function void enforce(amb_fault_array array);
    array.set_bit(word, bit_index, value);
  endfunction

  virtual function amb_word_t filter_write(int unsigned word, amb_word_t old_value,
                                           amb_word_t new_value);
    amb_word_t result = new_value;
    if (word == this.word) result[bit_index] = value;
    return result;
  endfunction
endclass

// TRANSITION
// The same section: the cell fails one transition (up: 0 to 1, down: 1 to 0) and keeps its
// old value.
class amb_fault_transition extends amb_fault;
  int unsigned word;
  int unsigned bit_index;
  bit rising;

  function new(int unsigned word, int unsigned bit_index, bit rising);
    super.new("transition");
    this.word = word;
    this.bit_index = bit_index;
    this.rising = rising != 0;
  endfunction

  virtual function string describe();
    return $sformatf("TF%s word %0d bit %0d", rising ? "up" : "down", word, bit_index);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(word);
  endfunction

  virtual function amb_word_t filter_write(int unsigned word, amb_word_t old_value,
                                           amb_word_t new_value);
    amb_word_t result = new_value;
    if (word == this.word && old_value[bit_index] == !rising && new_value[bit_index] == rising)
      result[bit_index] = old_value[bit_index];
    return result;
  endfunction
endclass

// COUPLING
// The same section: a write transition of the aggressor cell inverts the victim (inversion),
// forces it to a value (idempotent), or the aggressor's state forces the victim (state).
typedef enum int {
  CF_INVERSION,
  CF_IDEMPOTENT,
  CF_STATE
} amb_cf_kind_e;

class amb_fault_coupling extends amb_fault;
  amb_cf_kind_e cf_kind;
  int unsigned aggressor_word;
  int unsigned aggressor_bit;
  int unsigned victim_word;
  int unsigned victim_bit;
  bit trigger;  // aggressor transition to this value, or aggressor state for CF_STATE
  bit forced;  // victim value for CF_IDEMPOTENT and CF_STATE

  function new(amb_cf_kind_e cf_kind, int unsigned aggressor_word, int unsigned aggressor_bit,
               int unsigned victim_word, int unsigned victim_bit, bit trigger, bit forced);
    super.new("coupling");
    this.cf_kind = cf_kind;
    this.aggressor_word = aggressor_word;
    this.aggressor_bit = aggressor_bit;
    this.victim_word = victim_word;
    this.victim_bit = victim_bit;
    this.trigger = trigger != 0;
    this.forced = forced != 0;
  endfunction

  virtual function string describe();
    string name;
    case (cf_kind)
      CF_INVERSION: name = $sformatf("CFin <%s;~>", trigger ? "up" : "down");
      CF_IDEMPOTENT: name = $sformatf("CFid <%s;%0d>", trigger ? "up" : "down", forced);
      default: name = $sformatf("CFst <%0d;%0d>", trigger, forced);
    endcase
    return $sformatf("%s aggressor word %0d bit %0d victim word %0d bit %0d", name,
                     aggressor_word, aggressor_bit, victim_word, victim_bit);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(aggressor_word);
    words.push_back(victim_word);
  endfunction

  virtual function void enforce(amb_fault_array array);
    if (cf_kind == CF_STATE && array.get_bit(aggressor_word, aggressor_bit) == trigger)
      array.set_bit(victim_word, victim_bit, forced);
  endfunction

  virtual function void after_write(amb_fault_array array, int unsigned word,
                                    amb_word_t old_value, amb_word_t new_value);
    if (cf_kind == CF_STATE || word != aggressor_word) return;
    if (old_value[aggressor_bit] == trigger || new_value[aggressor_bit] != trigger) return;
    if (cf_kind == CF_INVERSION)
      array.set_bit(victim_word, victim_bit, !array.get_bit(victim_word, victim_bit));
    else array.set_bit(victim_word, victim_bit, forced);
  endfunction
endclass

// ADDRESS DECODER
// Section 2.2.2 of the same document: the decoder selects another word, no word, or a second
// word as well. Two selected words read as the AND of both (wired bit lines); no word reads 0.
typedef enum int {
  AF_OTHER,
  AF_NONE,
  AF_MULTI
} amb_af_kind_e;

class amb_fault_decoder extends amb_fault;
  amb_af_kind_e af_kind;
  int unsigned addr;
  int unsigned other;

  function new(amb_af_kind_e af_kind, int unsigned addr, int unsigned other);
    super.new("decoder");
    this.af_kind = af_kind;
    this.addr = addr;
    this.other = other;
  endfunction

  virtual function string describe();
    case (af_kind)
      AF_OTHER: return $sformatf("AF address %0d selects word %0d", addr, other);
      AF_NONE: return $sformatf("AF address %0d selects no word", addr);
      default: return $sformatf("AF address %0d selects words %0d and %0d", addr, addr, other);
    endcase
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(addr);
    if (af_kind != AF_NONE) words.push_back(other);
  endfunction

  virtual function void decode(int unsigned addr, inout int unsigned targets[$]);
    if (addr != this.addr) return;
    case (af_kind)
      AF_OTHER: begin
        targets.delete();
        targets.push_back(other);
      end
      AF_NONE: targets.delete();
      default: targets.push_back(other);
    endcase
  endfunction
endclass

// DYNAMIC FAULTS
// Test Pattern Analysis of SRAM Dynamic Parameter, section 4 (fault models) and section 5.1:
// a read too soon after a write sees the data lines instead of the cell (write recovery), and
// the sense amplifier that has just read one value cannot at once read the opposite value
// (read recovery). "Too soon" is the next cycle of the same macro port. The fault sits on one
// data line, so it acts on that IO bit of every word.
class amb_fault_write_recovery extends amb_fault;
  int unsigned bit_index;

  function new(int unsigned bit_index);
    super.new("write-recovery");
    this.bit_index = bit_index;
  endfunction

  virtual function string describe();
    return $sformatf("write recovery on IO %0d", bit_index);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
  endfunction

  virtual function amb_word_t filter_read(amb_fault_array array, longint cycle,
                                          amb_word_t value);
    amb_word_t result = value;
    if (array.write_cycle == cycle - 1) result[bit_index] = array.write_line[bit_index];
    return result;
  endfunction
endclass

class amb_fault_read_recovery extends amb_fault;
  int unsigned bit_index;

  function new(int unsigned bit_index);
    super.new("read-recovery");
    this.bit_index = bit_index;
  endfunction

  virtual function string describe();
    return $sformatf("read recovery on IO %0d", bit_index);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
  endfunction

  virtual function amb_word_t filter_read(amb_fault_array array, longint cycle,
                                          amb_word_t value);
    amb_word_t result = value;
    if (array.read_cycle == cycle - 1) result[bit_index] = array.read_out[bit_index];
    return result;
  endfunction
endclass

// Section 4 and section 5.2 of the same document: the decoder needs time to settle, so when one
// address line changes between back-to-back accesses of a port, the access still decodes that
// line's old value. The walking address pattern of section 5.2 finds it.
class amb_fault_decoder_delay extends amb_fault;
  int unsigned line;

  function new(int unsigned line);
    super.new("decoder-delay");
    this.line = line;
  endfunction

  virtual function string describe();
    return $sformatf("decoder delay on address line %0d", line);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
  endfunction

  virtual function int unsigned delay_addr(amb_fault_array array, bit is_read,
                                           int unsigned request, int unsigned addr,
                                           longint cycle);
    int unsigned port;
    int unsigned result;
    port = array.decoder_port(is_read);
    result = addr;
    if (array.decode_cycle[port] == cycle - 1 &&
        array.decode_addr[port][line] != request[line]) begin
      result[line] = array.decode_addr[port][line];
    end
    return result;
  endfunction
endclass

// DATA RETENTION
// The same section of the high-reliability SRAM document lists data retention among the static
// faults: the cell keeps one value only for a limited time. Here a cell that was written with
// value loses it hold cycles after that write and reads the opposite value from then on. A
// pause element between the write and the read exposes it. The time of the last write lives in
// the array, so that copies of the array age on their own.
class amb_fault_retention extends amb_fault;
  int unsigned word;
  int unsigned bit_index;
  bit value;
  longint hold;

  function new(int unsigned word, int unsigned bit_index, bit value, longint hold);
    super.new("retention");
    this.word = word;
    this.bit_index = bit_index;
    this.value = value != 0;
    this.hold = hold;
  endfunction

  virtual function string describe();
    return $sformatf("DRF%0d word %0d bit %0d after %0d cycles", value, word, bit_index, hold);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(word);
  endfunction

  // A cell never written since injection counts from its first access
  virtual function void age(amb_fault_array array, longint cycle);
    if (!array.fault_state.exists(id)) begin
      array.fault_state[id] = cycle;
      return;
    end
    if (array.get_bit(word, bit_index) == value && cycle - array.fault_state[id] > hold)
      array.set_bit(word, bit_index, !value);
  endfunction

  virtual function void observe(amb_fault_array array, bit is_read, int unsigned targets[$],
                                longint cycle);
    if (is_read) return;
    foreach (targets[k])
      if (targets[k] == word && array.get_bit(word, bit_index) == value)
        array.fault_state[id] = cycle;
  endfunction
endclass

// READ DISTURB
// A hammer read repeats one read in consecutive cycles. This cell flips after threshold reads of
// its word in a row, so the read with repeat index threshold is the first to fail, and a hammer
// of threshold repeats or fewer leaves it intact. An access to any other word, or a write to
// this one, starts the count again.
class amb_fault_read_disturb extends amb_fault;
  int unsigned word;
  int unsigned bit_index;
  int unsigned threshold;

  function new(int unsigned word, int unsigned bit_index, int unsigned threshold);
    super.new("read-disturb");
    this.word = word;
    this.bit_index = bit_index;
    this.threshold = threshold;
  endfunction

  virtual function string describe();
    return $sformatf("RDF word %0d bit %0d after %0d reads", word, bit_index, threshold);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(word);
  endfunction

  virtual function void observe(amb_fault_array array, bit is_read, int unsigned targets[$],
                                longint cycle);
    bit hit = 1'b0;
    longint count;
    foreach (targets[k]) if (targets[k] == word) hit = 1'b1;
    count = array.fault_state.exists(id) ? array.fault_state[id] : 0;
    if (!is_read || !hit) begin
      array.fault_state[id] = 0;
      return;
    end
    count++;
    if (count == longint'(threshold))
      array.set_bit(word, bit_index, !array.get_bit(word, bit_index));
    array.fault_state[id] = count;
  endfunction
endclass

// TRANSIENT
// A cell that reads inverted for the next reads of its word and then reads true again, for
// example a particle strike on the bit line or sense amplifier. The cell itself keeps its value,
// so a write is not needed to clear it. Only reads of the word through the read port count.
class amb_fault_transient extends amb_fault;
  int unsigned word;
  int unsigned bit_index;
  int unsigned count;  // reads that see the inversion

  function new(int unsigned word, int unsigned bit_index, int unsigned count);
    super.new("transient");
    this.word = word;
    this.bit_index = bit_index;
    this.count = count;
  endfunction

  virtual function string describe();
    return $sformatf("transient word %0d bit %0d for %0d reads", word, bit_index, count);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    words.push_back(word);
  endfunction

  // Reads of the word taken so far, kept in the array so that copies count on their own
  function longint unsigned used(amb_fault_array array);
    return array.fault_state.exists(id) ? array.fault_state[id] : 0;
  endfunction

  function bit active(amb_fault_array array);
    return used(array) < longint'(count);
  endfunction

  virtual function amb_word_t filter_read(amb_fault_array array, longint cycle,
                                          amb_word_t value);
    amb_word_t result = value;
    if (array.decode_cycle[0] == cycle && array.decode_addr[0] == word && active(array))
      result[bit_index] = !result[bit_index];
    return result;
  endfunction

  virtual function void observe(amb_fault_array array, bit is_read, int unsigned targets[$],
                                longint cycle);
    bit hit = 1'b0;
    if (!is_read) return;
    foreach (targets[k]) if (targets[k] == word) hit = 1'b1;
    if (hit && active(array)) array.fault_state[id] = used(array) + 1;
  endfunction
endclass
