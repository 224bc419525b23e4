// TRANSPARENT TEST MODEL
// A transparent test leaves every word as found, with the functional writes applied in order. The
// model keeps each collar's main macro as found at the start and the functional writes that
// followed, and checks the macro against both once the test has released the port. It also bounds
// the pass count: a word test is four accesses, one per cycle, and the collar waits rate cycles
// between word tests.
class amb_online_model;
  amb_shape_t shape;
  int unsigned collar;
  amb_word_t found[];  // main macro words at the start, by physical word
  logic [MAX_DATA_W-1:0] written[int unsigned];  // functional writes by logical word
  logic [MAX_DATA_W-1:0] written_bits[int unsigned];

  function new(amb_shape_t shape, int unsigned collar);
    this.shape = shape;
    this.collar = collar;
  endfunction

  function void start(amb_fault_array main);
    found = main.cells;
    written.delete();
    written_bits.delete();
  endfunction

  // Physical word of logical word a, as the collar addresses the main macro
  function int unsigned phys_word(int unsigned a);
    int unsigned mux = int'(shape.mux);
    int unsigned row = a / mux;
    int unsigned result = row;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      result[i] = row[shape.row_perm[i]] ^ shape.row_invert[i];
    return result * mux + a % mux;
  endfunction

  // A functional write in acceptance order; bits is the enabled bytes' mask
  function void write(int unsigned a, logic [MAX_DATA_W-1:0] data, logic [MAX_DATA_W-1:0] bits);
    logic [MAX_DATA_W-1:0] old_value = written.exists(a) ? written[a] : '0;
    logic [MAX_DATA_W-1:0] old_bits = written_bits.exists(a) ? written_bits[a] : '0;
    written[a] = (old_value & ~bits) | (data & bits);
    written_bits[a] = old_bits | bits;
  endfunction

  // On an ECC collar a written lane holds the codeword of its data, and writes are whole lanes
  function amb_word_t expected(int unsigned a);
    amb_word_t value = found[phys_word(a)];
    if (!written.exists(a)) return value;
    if (shape_has_ecc(shape)) begin
      amb_word_t stored = amb_ecc_code::encode(shape, written[a]);
      int unsigned d = ecc_data_w(shape.ecc);
      for (int unsigned l = 0; l < shape_lanes(shape); l++)
        if (written_bits[a][l*d]) begin
          amb_word_t lane = amb_ecc_code::lane_bits(shape, l);
          value = (value & ~lane) | (stored & lane);
        end
    end else begin
      amb_word_t bits = amb_word_t'(written_bits[a]);
      value = (value & ~bits) | (amb_word_t'(written[a]) & bits);
    end
    return value;
  endfunction

  // Words whose macro contents differ from the expectation, every IO compared; the first few
  // are described in report
  function int unsigned compare(amb_fault_array main, output string report);
    int unsigned errors = 0;
    report = "";
    for (int unsigned a = 0; a < shape.words; a++) begin
      amb_word_t seen = main.cells[phys_word(a)];
      amb_word_t want = expected(a);
      if (seen != want) begin
        errors++;
        if (errors <= 3)
          report = {report, $sformatf(" word %0d holds %0h, expected %0h;", a, seen, want)};
      end
    end
    return errors;
  endfunction

  // Most passes a collar can finish in the given cycles
  function longint unsigned max_passes(int unsigned rate, longint unsigned cycles);
    return cycles / (longint'(shape.words) * (4 + longint'(rate))) + 1;
  endfunction
endclass
