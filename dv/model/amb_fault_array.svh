// FAULTY ARRAY
// Cell state and faults of one macro, shared by the SRAM model and the predictor. Accesses
// carry the cycle number so that the dynamic faults can see back-to-back operations. A 1R1W
// macro reads before it writes in the same cycle and has one decoder per port.
class amb_fault_array;
  typedef struct {
    longint cycle;
    bit write;
    int unsigned word;
    amb_word_t data;
    amb_word_t mask;
  } amb_port_access_t;

  int unsigned words;
  int unsigned io_w;
  int unsigned mux;
  bit two_port;
  int unsigned collar;
  bit spare;
  amb_word_t cells[];
  amb_fault faults[$];

  // Access history for the dynamic faults
  longint read_cycle;
  longint write_cycle;
  amb_word_t read_out;
  amb_word_t write_line;
  longint decode_cycle[2];
  int unsigned decode_addr[2];

  // State of faults that remember earlier accesses, by fault id
  longint fault_state[int unsigned];

  // Counters and access trace seen by tests
  longint reads;
  longint writes;
  bit trace_on;
  longint trace_cycle[$];
  bit access_log_on;  // keep every access with its word and write data in access_log
  amb_port_access_t access_log[$];

  function new(int unsigned words, int unsigned io_w, int unsigned mux, bit two_port,
               int unsigned collar = 0, bit spare = 0);
    this.words = words;
    this.io_w = io_w;
    this.mux = mux;
    this.two_port = two_port;
    this.collar = collar;
    this.spare = spare;
    cells = new[words];
    reset_history();
    reads = 0;
    writes = 0;
    trace_on = 1'b0;
    access_log_on = 1'b0;
  endfunction

  function void reset_history();
    read_cycle = -8;
    write_cycle = -8;
    read_out = '0;
    write_line = '0;
    decode_cycle[0] = -8;
    decode_cycle[1] = -8;
    decode_addr[0] = 0;
    decode_addr[1] = 0;
  endfunction

  function amb_word_t io_mask();
    return (amb_word_t'(1) << io_w) - 1;
  endfunction

  // Random start state from the process seed
  function void fill_random();
    for (int unsigned w = 0; w < words; w++) begin
      amb_word_t value;
      for (int k = 0; k < (MAX_IO_W + 31) / 32; k++) value[32*k+:32] = $urandom;
      cells[w] = value & io_mask();
    end
    enforce_all();
  endfunction

  function void fill(amb_word_t value);
    foreach (cells[w]) cells[w] = value & io_mask();
    enforce_all();
  endfunction

  function amb_fault_array clone();
    amb_fault_array copy;
    copy = new(words, io_w, mux, two_port, collar, spare);
    copy.cells = cells;
    foreach (faults[k]) copy.faults.push_back(faults[k]);
    copy.read_cycle = read_cycle;
    copy.write_cycle = write_cycle;
    copy.read_out = read_out;
    copy.write_line = write_line;
    copy.decode_cycle = decode_cycle;
    copy.decode_addr = decode_addr;
    copy.fault_state = fault_state;
    return copy;
  endfunction

  // Copy with the same cells and only some of the faults
  function amb_fault_array clone_with(amb_fault keep[$]);
    amb_fault_array copy;
    copy = clone();
    copy.faults = keep;
    copy.enforce_all();
    return copy;
  endfunction

  // PHYSICAL CELLS
  function int unsigned rows();
    return words / mux;
  endfunction

  function int unsigned word_of(int unsigned row, int unsigned column);
    return row * mux + column % mux;
  endfunction

  function int unsigned bit_of(int unsigned column);
    return column / mux;
  endfunction

  function int unsigned column_of(int unsigned word, int unsigned bit_index);
    return bit_index * mux + word % mux;
  endfunction

  function bit get_bit(int unsigned word, int unsigned bit_index);
    return cells[word][bit_index];
  endfunction

  function void set_bit(int unsigned word, int unsigned bit_index, bit value);
    cells[word][bit_index] = value;
  endfunction

  // FAULTS
  function void inject(amb_fault fault);
    fault.id = faults.size();
    faults.push_back(fault);
    enforce_all();
  endfunction

  function void clear_faults();
    faults.delete();
    fault_state.delete();
  endfunction

  function void enforce_all();
    foreach (faults[k]) faults[k].enforce(this);
  endfunction

  function int unsigned decoder_port(bit is_read);
    return (two_port && !is_read) ? 1 : 0;
  endfunction

  function void select(bit is_read, int unsigned request, longint cycle,
                       output int unsigned targets[$]);
    int unsigned addr;
    int unsigned port;
    addr = request;
    foreach (faults[k]) addr = faults[k].delay_addr(this, is_read, request, addr, cycle);
    targets.delete();
    if (addr < words) targets.push_back(addr);
    foreach (faults[k]) faults[k].decode(addr, targets);
    port = decoder_port(is_read);
    decode_cycle[port] = cycle;
    decode_addr[port] = request;
  endfunction

  // ACCESSES
  function amb_word_t read(longint cycle, int unsigned addr);
    int unsigned targets[$];
    amb_word_t value;
    foreach (faults[k]) faults[k].age(this, cycle);
    select(1'b1, addr, cycle, targets);
    value = targets.size() == 0 ? '0 : io_mask();
    foreach (targets[k]) value &= cells[targets[k]];
    foreach (faults[k]) value = faults[k].filter_read(this, cycle, value);
    value &= io_mask();
    foreach (faults[k]) faults[k].observe(this, 1'b1, targets, cycle);
    read_cycle = cycle;
    read_out = value;
    reads++;
    if (trace_on) trace_cycle.push_back(cycle);
    if (access_log_on) log_port(cycle, 1'b0, addr, '0, '0);
    return value;
  endfunction

  function void write(longint cycle, int unsigned addr, amb_word_t data, amb_word_t mask);
    int unsigned targets[$];
    foreach (faults[k]) faults[k].age(this, cycle);
    select(1'b0, addr, cycle, targets);
    foreach (targets[k]) write_word(targets[k], data, mask);
    foreach (faults[k]) faults[k].observe(this, 1'b0, targets, cycle);
    write_cycle = cycle;
    write_line = data & io_mask();
    writes++;
    if (trace_on && read_cycle != cycle) trace_cycle.push_back(cycle);
    if (access_log_on) log_port(cycle, 1'b1, addr, data & mask & io_mask(), mask & io_mask());
  endfunction

  function void write_word(int unsigned word, amb_word_t data, amb_word_t mask);
    amb_word_t old_value;
    amb_word_t new_value;
    old_value = cells[word];
    new_value = ((old_value & ~mask) | (data & mask)) & io_mask();
    foreach (faults[k]) new_value = faults[k].filter_write(word, old_value, new_value);
    cells[word] = new_value;
    foreach (faults[k]) faults[k].after_write(this, word, old_value, new_value);
    enforce_all();
  endfunction

  function void log_port(longint cycle, bit write, int unsigned word, amb_word_t data,
                         amb_word_t mask);
    amb_port_access_t entry;
    entry.cycle = cycle;
    entry.write = write;
    entry.word = word;
    entry.data = data;
    entry.mask = mask;
    access_log.push_back(entry);
  endfunction

  // Fault-free view, for scoreboards that check plain memory behaviour
  function amb_word_t peek(int unsigned word);
    return cells[word];
  endfunction
endclass
