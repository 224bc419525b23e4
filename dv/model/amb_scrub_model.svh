// SCRUB MODEL
// Stored codewords of one ECC collar under scrubbing, by logical word. The model starts from the
// main macro as found at ONLINE_START and its stuck cells, and takes the functional writes in
// acceptance order, the soft errors placed in the macro and later stuck cells. A word scrub
// corrects what its read decodes as correctable and leaves clean and uncorrectable lanes as
// stored, so whole passes give the contents once every error has been passed over. Stuck cells
// stay stuck, so a word with a stuck bit that differs from its codeword reads corrected after
// every write-back.
class amb_scrub_model;
  amb_shape_t shape;
  int unsigned collar;
  int unsigned lanes;
  int unsigned lane_w;
  amb_word_t data_bits;  // the W stored bits of a word

  amb_word_t found[];  // main macro at the start, by physical word
  amb_word_t spare_found[];
  amb_word_t stored[int unsigned];  // words changed since the start, without the stuck cells
  amb_word_t stuck_mask[int unsigned];
  amb_word_t stuck_value[int unsigned];
  bit io_undefined[int unsigned];  // whole-word writes leave the spare IOs undefined

  // Scrubs applied by the model since the start
  int unsigned writebacks = 0;

  function new(amb_shape_t shape, int unsigned collar);
    this.shape = shape;
    this.collar = collar;
    lanes = shape_lanes(shape);
    lane_w = shape_lane_w(shape);
    data_bits = (amb_word_t'(1) << int'(shape.data_bits)) - 1;
  endfunction

  // ADDRESSES
  function int unsigned phys(int unsigned a);
    int unsigned mux = int'(shape.mux);
    int unsigned row = a / mux;
    int unsigned result = row;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      result[i] = row[int'(shape.row_perm[i])] ^ shape.row_invert[i];
    return result * mux + a % mux;
  endfunction

  function int unsigned logical(int unsigned p);
    int unsigned mux = int'(shape.mux);
    int unsigned row = p / mux;
    int unsigned result = row;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      result[int'(shape.row_perm[i])] = row[i] ^ shape.row_invert[i];
    return result * mux + p % mux;
  endfunction

  // START
  // Contents and stuck cells of the macros at ONLINE_START; the earlier history is forgotten
  function void start(amb_fault_array main, amb_fault_array spare = null);
    found = main.cells;
    if (spare != null) spare_found = spare.cells;
    else spare_found.delete();
    stored.delete();
    stuck_mask.delete();
    stuck_value.delete();
    io_undefined.delete();
    writebacks = 0;
    foreach (main.faults[k]) begin
      amb_fault_stuck stuck_cell;
      if ($cast(stuck_cell, main.faults[k]))
        add_stuck(logical(stuck_cell.word), stuck_cell.bit_index, stuck_cell.value);
    end
  endfunction

  // EVENTS
  function amb_word_t image(int unsigned a);
    return stored.exists(a) ? stored[a] : found[phys(a)];
  endfunction

  // What the macro holds: the image with the stuck cells forced
  function amb_word_t value(int unsigned a);
    amb_word_t v = image(a);
    if (stuck_mask.exists(a)) v = (v & ~stuck_mask[a]) | (stuck_value[a] & stuck_mask[a]);
    return v;
  endfunction

  function void add_stuck(int unsigned a, int unsigned bit_index, bit v);
    amb_word_t m = stuck_mask.exists(a) ? stuck_mask[a] : '0;
    amb_word_t s = stuck_value.exists(a) ? stuck_value[a] : '0;
    m[bit_index] = 1'b1;
    s[bit_index] = v;
    stuck_mask[a] = m;
    stuck_value[a] = s;
  endfunction

  // A soft error: stored bits of word a inverted in the macro
  function void flip(int unsigned a, amb_word_t bits);
    stored[a] = value(a) ^ bits;
  endfunction

  // A functional write in acceptance order: the lanes of the mask take the codeword of the data,
  // with the bits that an armed injection inverts
  function void write(int unsigned a, logic [MAX_DATA_W-1:0] data, int unsigned lane_mask,
                      amb_word_t inverted = '0);
    amb_word_t code = amb_ecc_code::encode(shape, data) ^ inverted;
    amb_word_t v = image(a);
    if (shape.whole_word) begin
      lane_mask = (1 << lanes) - 1;
      io_undefined[a] = 1'b1;
    end
    for (int unsigned l = 0; l < lanes; l++)
      if (lane_mask[l]) begin
        amb_word_t bits = amb_ecc_code::lane_bits(shape, l);
        v = (v & ~bits) | (code & bits);
      end
    stored[a] = v;
  endfunction

  // WORD SCRUB
  // The word after one scrub of it, and whether the scrub writes back. Correctable lanes are
  // fixed; a whole-word collar writes every lane, and only when no lane is uncorrectable.
  function amb_word_t scrubbed(int unsigned a, output bit writes);
    amb_word_t read_value = value(a);
    amb_word_t result = image(a);
    bit any_ce = 1'b0;
    bit any_ue = 1'b0;
    amb_word_t fixed = read_value;
    for (int unsigned l = 0; l < lanes; l++) begin
      amb_word_t lane = amb_ecc_code::lane_of(shape, read_value, l);
      amb_word_t unused;
      int unsigned syn;
      amb_ecc_class_e kind = amb_ecc_code::decode_lane(shape.ecc, lane, unused, syn);
      if (kind == ECC_UE) any_ue = 1'b1;
      if (kind == ECC_CE) begin
        any_ce = 1'b1;
        for (int unsigned i = 0; i < lane_w; i++)
          if (amb_ecc_code::column(shape.ecc, i) == syn) fixed[l*lane_w+i] = !fixed[l*lane_w+i];
        if (!shape.whole_word) begin
          amb_word_t bits = amb_ecc_code::lane_bits(shape, l);
          result = (result & ~bits) | (fixed & bits);
        end
      end
    end
    writes = any_ce && !(shape.whole_word && any_ue);
    if (writes && shape.whole_word) result = (result & ~data_bits) | (fixed & data_bits);
    return result;
  endfunction

  // One word scrub with no functional write to the word meanwhile; 1 when it writes back
  function bit scrub(int unsigned a);
    bit writes;
    amb_word_t result = scrubbed(a, writes);
    if (!writes) return 1'b0;
    stored[a] = result;
    if (shape.whole_word) io_undefined[a] = 1'b1;
    writebacks++;
    return 1'b1;
  endfunction

  // A whole patrol pass, word 0 first; the scrub reads with an error go to the report's online
  // source when one is given. Returns the write-backs of the pass.
  function int unsigned pass(amb_ecc_report report = null);
    int unsigned count = 0;
    for (int unsigned a = 0; a < shape.words; a++) begin
      if (report != null) void'(report.read_result(1'b1, a, read(a)));
      count += scrub(a);
    end
    return count;
  endfunction

  // READS
  // A functional read now, and as it would be once the word has been scrubbed
  function amb_ecc_read_t read(int unsigned a);
    return amb_ecc_code::decode(shape, value(a));
  endfunction

  function amb_ecc_read_t read_scrubbed(int unsigned a);
    bit writes;
    amb_word_t result = scrubbed(a, writes);
    if (stuck_mask.exists(a))
      result = (result & ~stuck_mask[a]) | (stuck_value[a] & stuck_mask[a]);
    return amb_ecc_code::decode(shape, result);
  endfunction

  // Words whose scrub would write back, that is with a correctable error left
  function int unsigned pending(output int unsigned words[$]);
    words.delete();
    for (int unsigned a = 0; a < shape.words; a++) begin
      bit writes;
      void'(scrubbed(a, writes));
      if (writes) words.push_back(a);
    end
    return words.size();
  endfunction

  // PASS TIME
  // Cycles from the end of one pass to the end of the next, without traffic and demand words
  function longint unsigned pass_time(int unsigned rate);
    return longint'(shape.words) * (longint'(shape.read_lat) + 2 + longint'(rate));
  endfunction

  // COMPARE
  // Words whose macro contents differ from the model, the W stored bits always and the spare IOs
  // where no whole-word write has left them undefined; the first few go into report
  function int unsigned compare(amb_fault_array main, amb_fault_array spare, output string report);
    int unsigned errors = 0;
    report = "";
    for (int unsigned a = 0; a < shape.words; a++) begin
      amb_word_t seen = main.cells[phys(a)];
      amb_word_t want = value(a);
      amb_word_t bits = io_undefined.exists(a) ? data_bits : main.io_mask();
      if (((seen ^ want) & bits) != '0) begin
        errors++;
        if (errors <= 4)
          report = {report, $sformatf(" word %0d holds %0h, expected %0h;", a, seen & bits,
                                      want & bits)};
      end
    end
    if (spare != null && spare.cells != spare_found) begin
      errors++;
      report = {report, " spare-row macro changed;"};
    end
    return errors;
  endfunction
endclass
