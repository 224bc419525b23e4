// MARCH INTERPRETER
// Runs a program over the faulty arrays of one collar as the collar engine would issue it: one
// access per cycle inside an element, boundary_gap idle cycles between elements, pause elements
// idle for the programmed time. It returns the fail records in issue order. With a repair state
// set, repaired-mode accesses are steered as the collar steers them: the CAM first, then the
// spare row, then the IO shift.
class amb_march_interp;
  typedef struct {
    longint cycle;
    bit write;
    int unsigned addr;
    amb_word_t data;  // written, or expected by a read
    bit cam;  // served by a CAM entry, no macro access
    bit in_spare;  // spare-row macro
    int unsigned word;  // macro word
    amb_word_t io_data;  // written data as placed on the IOs
    amb_word_t io_mask;  // IOs written
  } amb_access_t;

  amb_shape_t shape;
  int unsigned collar;
  amb_fault_array main_start;
  amb_fault_array spare_start;
  amb_fault_array main_array;
  amb_fault_array spare_array;
  amb_run_param_t param;
  int unsigned boundary_gap;
  int unsigned boundary_gaps[$];  // idle cycles before element e, where given
  bit repaired_writes_spare_ios;  // repaired-mode writes also drive the spare IOs with 0
  bit swap_row_column;  // diagnosis only: run row-wise elements column-wise and the reverse
  longint cycle;
  longint accesses;
  amb_fail_t records[$];
  bit log_on;  // keep every access in access_log
  amb_access_t access_log[$];

  // Active repair state, used in repaired mode when repair_on is set
  amb_repair_t repair;
  bit repair_on;
  amb_word_t cam_data[MAX_SPARE_WORDS];
  int unsigned data_io[];  // IO that carries data bit i
  amb_word_t data_io_mask;
  amb_word_t listed_io_mask;  // IOs taken out by the column entries
  amb_mode_e run_mode;

  function new(amb_shape_t shape, int unsigned collar, amb_fault_array main_start,
               amb_fault_array spare_start = null);
    this.shape = shape;
    this.collar = collar;
    this.main_start = main_start;
    this.spare_start = spare_start;
    param = '0;
    param.hammer_count = HAMMER_W'(16);
    param.pause_cycles = PAUSE_W'(1024);
    boundary_gap = 2;
    repaired_writes_spare_ios = 1'b0;
    swap_row_column = 1'b0;
    log_on = 1'b0;
    repair = '0;
    repair_on = 1'b0;
    run_mode = MODE_RAW;
  endfunction

  // SHAPE
  function int unsigned depth();
    return int'(shape.words);
  endfunction

  function int unsigned mux();
    return int'(shape.mux);
  endfunction

  function int unsigned io_w();
    return shape_io_w(shape);
  endfunction

  function int unsigned num_words(amb_mode_e mode);
    return mode == MODE_RAW ? shape_raw_words(shape) : depth();
  endfunction

  function int unsigned addr_width(amb_mode_e mode);
    return clog2u(num_words(mode));
  endfunction

  function amb_word_t compare_mask(amb_mode_e mode);
    int unsigned width = mode == MODE_RAW ? io_w() : int'(shape.data_bits);
    return (amb_word_t'(1) << width) - 1;
  endfunction

  // ADDRESS MAPPING
  // Logical row = address / mux and mux select = address % mux. Physical row bit i is logical
  // row bit row_perm[i], inverted by row_invert[i], for the low scramble_bits bits.
  function int unsigned scramble_row(int unsigned row);
    int unsigned result = row;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      result[i] = row[shape.row_perm[i]] ^ shape.row_invert[i];
    return result;
  endfunction

  // Physical word of a logical address; spare words index the spare-row macro
  function int unsigned phys_word(int unsigned addr, output bit in_spare);
    in_spare = addr >= depth();
    if (in_spare) return addr - depth();
    return scramble_row(addr / mux()) * mux() + addr % mux();
  endfunction

  function int unsigned phys_row(int unsigned addr);
    if (addr >= depth()) return depth() / mux() + (addr - depth()) / mux();
    return scramble_row(addr / mux());
  endfunction

  // REPAIR STEERING
  function void set_repair(amb_repair_t state);
    repair = state;
    repair_on = 1'b1;
  endfunction

  function bit steering(amb_mode_e mode);
    return repair_on && mode == MODE_REPAIRED;
  endfunction

  // Data bit i goes to the i-th IO that no column entry lists
  function void build_io_map();
    int unsigned count = 0;
    listed_io_mask = '0;
    data_io_mask = '0;
    for (int k = 0; k < int'(shape.spare_cols); k++)
      if (repair.col_valid[k]) listed_io_mask[repair.col[k]] = 1'b1;
    data_io = new[shape.data_bits];
    for (int unsigned io = 0; io < io_w() && count < int'(shape.data_bits); io++) begin
      if (listed_io_mask[io]) continue;
      data_io[count] = io;
      data_io_mask[io] = 1'b1;
      count++;
    end
  endfunction

  function amb_word_t to_ios(amb_word_t data);
    amb_word_t value = '0;
    foreach (data_io[i]) value[data_io[i]] = data[i];
    return value;
  endfunction

  function amb_word_t from_ios(amb_word_t value);
    amb_word_t data = '0;
    foreach (data_io[i]) data[i] = value[data_io[i]];
    return data;
  endfunction

  function int cam_entry(int unsigned addr);
    for (int k = 0; k < int'(shape.spare_words); k++)
      if (repair.word_valid[k] && int'(repair.word[k]) == int'(addr)) return k;
    return -1;
  endfunction

  // Macro word that an access reaches; cam is the CAM entry that serves it instead, or -1
  function int unsigned target(int unsigned addr, amb_mode_e mode, output bit in_spare,
                               output int cam);
    cam = -1;
    if (steering(mode)) begin
      int unsigned row;
      cam = cam_entry(addr);
      in_spare = 1'b0;
      if (cam >= 0) return 0;
      row = scramble_row(addr / mux());
      for (int k = 0; k < int'(shape.spare_rows); k++)
        if (repair.row_valid[k] && int'(repair.row[k]) == int'(row)) begin
          in_spare = 1'b1;
          return k * mux() + addr % mux();
        end
    end
    return phys_word(addr, in_spare);
  endfunction

  // ADDRESS ORDER
  // Index k of the binary and complement orders becomes an address through M: row-fast
  // (col_fast 0) steps the row first, M(k) = (k mod rows) x mux + k / rows, and column-fast
  // steps the mux select first, M(k) = k.
  function int unsigned index_to_addr(int unsigned index, int unsigned count, bit col_fast);
    int unsigned rows;
    if ((col_fast ^ swap_row_column) || mux() == 1) return index;
    rows = count / mux();
    return (index % rows) * mux() + index / rows;
  endfunction

  function int unsigned walk_base(int unsigned count);
    return int'(param.walk_base) < count ? int'(param.walk_base) : 0;
  endfunction

  // Up sequence of an element; down runs it in reverse
  function void up_sequence(amb_elem_t elem, amb_mode_e mode, output int unsigned seq[$]);
    int unsigned count;
    int unsigned width;
    count = num_words(mode);
    width = addr_width(mode);
    seq.delete();
    case (elem.amode)
      AMODE_BINARY: begin
        for (int unsigned i = 0; i < count; i++) seq.push_back(index_to_addr(i, count, elem.col_fast));
      end
      // Gray codes are addresses as they stand, so their one-bit steps survive
      AMODE_GRAY: begin
        for (int unsigned i = 0; i < (1 << width); i++) begin
          int unsigned code = i ^ (i >> 1);
          if (code < count) seq.push_back(code);
        end
      end
      AMODE_COMPLEMENT: begin
        for (int unsigned j = 0; j < count / 2; j++) begin
          seq.push_back(index_to_addr(j, count, elem.col_fast));
          seq.push_back(index_to_addr(count - 1 - j, count, elem.col_fast));
        end
        if (count % 2 == 1) seq.push_back(index_to_addr((count - 1) / 2, count, elem.col_fast));
      end
      AMODE_LFSR: begin
        int unsigned state = 0;
        for (longint k = 0; k < (longint'(1) << width); k++) begin
          if (state < count) seq.push_back(state);
          state = lfsr_next(state, width);
        end
      end
      AMODE_WALKING: begin
        int unsigned base = walk_base(count);
        int unsigned lines = 0;
        while (longint'(base) + (longint'(1) << lines) < longint'(count)) lines++;
        if (lines == 0) seq.push_back(base);
        for (int unsigned j = 0; j < lines; j++) begin
          seq.push_back(base);
          seq.push_back(base + (1 << j));
        end
      end
      default: $fatal(1, "address mode %0d is not defined", elem.amode);
    endcase
  endfunction

  function void addresses(amb_elem_t elem, amb_mode_e mode, output int unsigned seq[$]);
    up_sequence(elem, mode, seq);
    if (elem.order == ORDER_DOWN) seq.reverse();
  endfunction

  // Fibonacci register shifting left. The z term splices the all-zero state in after
  // 2^(n-1), so the register steps through all 2^n values.
  static function int unsigned lfsr_mask(int unsigned bits);
    case (bits)
      6: return 'h30;
      7: return 'h60;
      8: return 'hB8;
      9: return 'h110;
      10: return 'h240;
      11: return 'h500;
      12: return 'h829;
      13: return 'h100D;
      14: return 'h2015;
      15: return 'h6000;
      16: return 'hD008;
      17: return 'h12000;
      default: $fatal(1, "no LFSR taps for width %0d", bits);
    endcase
    return 0;
  endfunction

  static function int unsigned lfsr_next(int unsigned state, int unsigned bits);
    bit feedback;
    bit zero_low;
    zero_low = (state & ((1 << (bits - 1)) - 1)) == 0;
    feedback = ($countones(state & lfsr_mask(bits)) % 2 == 1) ^ zero_low;
    return ((state << 1) & ((1 << bits) - 1)) | int'(feedback);
  endfunction

  // Plain register without the z term, for the primitive check
  static function int unsigned lfsr_next_plain(int unsigned state, int unsigned bits);
    int unsigned feedback;
    feedback = $countones(state & lfsr_mask(bits)) % 2;
    return ((state << 1) | feedback) & ((1 << bits) - 1);
  endfunction

  // LFSR PREFETCH
  // The generator steps four states per cycle from the start of the sequence and one address
  // leaves the queue per cycle. The shortfall of a window of cycles is its length minus the
  // in-range states it produces; worst is the largest over every window, opening over the
  // windows that begin with the element.
  static function void lfsr_shortfall(int unsigned count, bit down, output int worst,
                                      output int opening);
    int unsigned width = clog2u(count);
    int unsigned states[$];
    int unsigned state = 0;
    int run;
    int prefix;
    for (longint k = 0; k < (longint'(1) << width); k++) begin
      states.push_back(state);
      state = lfsr_next(state, width);
    end
    if (down) states.reverse();
    worst = 0;
    opening = 0;
    run = 0;
    prefix = 0;
    for (int unsigned b = 0; b < states.size(); b += 4) begin
      int deficit = 1;
      for (int unsigned k = b; k < b + 4 && k < states.size(); k++)
        if (states[k] < count) deficit--;
      run = run + deficit > deficit ? run + deficit : deficit;
      if (run > worst) worst = run;
      prefix += deficit;
      if (prefix > opening) opening = prefix;
    end
  endfunction

  // DATA BACKGROUND
  // Bit i of mux select m sits in physical column i x mux + m. The 55/AA pattern follows the
  // index of the address in the element's up sequence.
  function amb_word_t background(amb_bg_e bg, int unsigned addr, int unsigned position);
    amb_word_t value;
    int unsigned row;
    int unsigned select;
    row = phys_row(addr);
    select = addr % mux();
    value = '0;
    for (int unsigned i = 0; i < io_w(); i++) begin
      int unsigned column = i * mux() + select;
      case (bg)
        BG_SOLID: value[i] = 1'b0;
        BG_CHECKER: value[i] = row[0] ^ column[0];
        BG_ROW_STRIPE: value[i] = row[0];
        BG_COL_STRIPE: value[i] = column[0];
        BG_PAIR_55AA: value[i] = !i[0] ^ position[0];
        default: value[i] = 1'b0;
      endcase
    end
    return value;
  endfunction

  // ACCESSES
  function void log_access(bit write, int unsigned addr, amb_word_t data, bit cam,
                           bit in_spare, int unsigned word, amb_word_t io_data,
                           amb_word_t io_mask);
    amb_access_t entry;
    if (!log_on) return;
    entry.cycle = cycle;
    entry.write = write;
    entry.addr = addr;
    entry.data = data;
    entry.cam = cam;
    entry.in_spare = in_spare;
    entry.word = word;
    entry.io_data = io_data;
    entry.io_mask = io_mask;
    access_log.push_back(entry);
  endfunction

  // Read data in data-bit order
  function amb_word_t do_read(int unsigned addr, amb_word_t expected);
    bit in_spare;
    int cam;
    int unsigned word;
    amb_word_t value;
    word = target(addr, run_mode, in_spare, cam);
    log_access(1'b0, addr, expected, cam >= 0, in_spare, word, '0, '0);
    if (cam >= 0) begin
      value = cam_data[cam];
    end else begin
      value = in_spare ? spare_array.read(cycle, word) : main_array.read(cycle, word);
      if (steering(run_mode)) value = from_ios(value);
    end
    cycle++;
    accesses++;
    return value;
  endfunction

  function void do_write(int unsigned addr, amb_word_t data, amb_mode_e mode);
    bit in_spare;
    int cam;
    int unsigned word;
    amb_word_t mask;
    amb_word_t io_data;
    word = target(addr, mode, in_spare, cam);
    if (cam >= 0) begin
      cam_data[cam] = data & compare_mask(mode);
      log_access(1'b1, addr, data, 1'b1, 1'b0, 0, '0, '0);
      cycle++;
      accesses++;
      return;
    end
    if (steering(mode)) begin
      mask = data_io_mask;
      io_data = to_ios(data);
    end else begin
      mask = (mode == MODE_RAW || repaired_writes_spare_ios) ?
          (amb_word_t'(1) << io_w()) - 1 : compare_mask(mode);
      io_data = data;
    end
    log_access(1'b1, addr, data, 1'b0, in_spare, word, io_data & mask, mask);
    if (in_spare) spare_array.write(cycle, word, io_data, mask);
    else main_array.write(cycle, word, io_data, mask);
    cycle++;
    accesses++;
  endfunction

  // RUN
  function void prepare();
    main_array = main_start.clone();
    spare_array = spare_start != null ? spare_start.clone() : null;
    records.delete();
    access_log.delete();
    cycle = 0;
    accesses = 0;
    foreach (cam_data[k]) cam_data[k] = '0;
    if (repair_on) build_io_map();
  endfunction

  function void run(amb_march_prog prog, amb_mode_e mode);
    amb_word_t mask;
    int unsigned repeats;
    run_mode = mode;
    prepare();
    mask = compare_mask(mode);
    repeats = param.hammer_count == 0 ? 1 : int'(param.hammer_count);
    for (int unsigned e = 0; e < prog.num_elems(); e++) begin
      amb_elem_t elem;
      int unsigned seq[$];
      amb_word_t read_expected[int unsigned];  // latest read's expected data per address
      elem = prog.elems[e];
      if (e != 0) cycle += e < boundary_gaps.size() ? boundary_gaps[e] : boundary_gap;
      if (prog.is_pause(e)) begin
        cycle += param.pause_cycles == 0 ? 1 : longint'(param.pause_cycles);
        continue;
      end
      up_sequence(elem, mode, seq);
      for (int unsigned step = 0; step < seq.size(); step++) begin
        int unsigned position;
        int unsigned addr;
        amb_word_t base;
        position = elem.order == ORDER_DOWN ? seq.size() - 1 - step : step;
        addr = seq[position];
        base = background(elem.bg, addr, position) & mask;
        for (int unsigned k = 0; k < prog.num_ops(e); k++) begin
          amb_op_t op;
          amb_word_t expected;
          op = elem.ops[k];
          expected = (op.pol ? ~base : base) & mask;
          case (op.kind)
            OP_READ, OP_HAMMER_READ: begin
              amb_word_t fails;
              int unsigned first;
              int unsigned count;
              count = op.kind == OP_READ ? 1 : repeats;
              fails = '0;
              first = 0;
              for (int unsigned r = 0; r < count; r++) begin
                amb_word_t diff;
                diff = (do_read(addr, expected) ^ expected) & mask;
                if (diff != 0 && fails == 0) first = r;
                fails |= diff;
              end
              if (fails != 0) add_record(e, k, addr, op.kind == OP_READ ? 0 : first, fails);
              read_expected[addr] = expected;
            end
            OP_WRITE: do_write(addr, expected, mode);
            OP_HAMMER_WRITE: for (int unsigned r = 0; r < repeats; r++) do_write(addr, expected, mode);
            // Walking revisits its base, so the latest read may be from an earlier visit
            OP_INV_WRITE:
            do_write(addr, ~(read_expected.exists(addr) ? read_expected[addr] : base) & mask, mode);
            default: ;
          endcase
        end
      end
    end
  endfunction

  function void add_record(int unsigned e, int unsigned k, int unsigned addr, int unsigned first,
                           amb_word_t fails);
    amb_fail_t record;
    record = '0;
    record.collar = COLLAR_ID_W'(collar);
    record.elem = ELEM_IDX_W'(e);
    record.op = OP_IDX_W'(k);
    record.addr = MAX_RAW_ADDR_W'(addr);
    record.first_repeat = HAMMER_W'(first);
    record.fail_bits = fails;
    records.push_back(record);
  endfunction

  // DETECTION
  // Each fault is run alone from the same start state; a fault is detected when its own run
  // fails at least one read.
  function void all_faults(output amb_fault list[$]);
    list = main_start.faults;
    if (spare_start != null) foreach (spare_start.faults[k]) list.push_back(spare_start.faults[k]);
  endfunction

  function amb_march_interp single(amb_fault fault);
    amb_march_interp alone;
    amb_fault_array main_alone;
    amb_fault_array spare_alone;
    amb_fault none[$];
    amb_fault keep[$];
    keep.push_back(fault);
    if (has_fault(main_start, fault)) main_alone = main_start.clone_with(keep);
    else main_alone = main_start.clone_with(none);
    spare_alone = null;
    if (spare_start != null) begin
      if (has_fault(spare_start, fault)) spare_alone = spare_start.clone_with(keep);
      else spare_alone = spare_start.clone_with(none);
    end
    alone = new(shape, collar, main_alone, spare_alone);
    alone.param = param;
    alone.boundary_gap = boundary_gap;
    alone.boundary_gaps = boundary_gaps;
    alone.repaired_writes_spare_ios = repaired_writes_spare_ios;
    alone.swap_row_column = swap_row_column;
    alone.repair = repair;
    alone.repair_on = repair_on;
    return alone;
  endfunction

  static function bit has_fault(amb_fault_array array, amb_fault fault);
    foreach (array.faults[k]) if (array.faults[k] == fault) return 1'b1;
    return 1'b0;
  endfunction

  function void predict_detected(amb_march_prog prog, amb_mode_e mode,
                                 output amb_fault detected[$], output amb_fault missed[$]);
    amb_fault list[$];
    all_faults(list);
    detected.delete();
    missed.delete();
    foreach (list[k]) begin
      amb_march_interp alone;
      alone = single(list[k]);
      alone.run(prog, mode);
      if (alone.records.size() != 0) detected.push_back(list[k]);
      else missed.push_back(list[k]);
    end
  endfunction

  // Faults whose lone run shares a record position and a failing bit with the observed records
  function void attribute(amb_march_prog prog, amb_mode_e mode, amb_fail_t observed[$],
                          output amb_fault seen[$]);
    amb_fault list[$];
    all_faults(list);
    seen.delete();
    foreach (list[k]) begin
      amb_march_interp alone;
      bit hit;
      alone = single(list[k]);
      alone.run(prog, mode);
      hit = 1'b0;
      foreach (alone.records[a])
        foreach (observed[b])
          if (same_place(alone.records[a], observed[b]) &&
              (alone.records[a].fail_bits & observed[b].fail_bits) != 0)
            hit = 1'b1;
      if (hit) seen.push_back(list[k]);
    end
  endfunction

  static function bit same_place(amb_fail_t a, amb_fail_t b);
    return a.collar == b.collar && a.elem == b.elem && a.op == b.op && a.addr == b.addr;
  endfunction
endclass

// RECORD COMPARISON
// Compares two ordered record lists of one collar and prints each difference. Records listed as
// uncertain may be present or absent in the observed list.
function automatic int amb_compare_records(string label, amb_fail_t expected[$],
                                           amb_fail_t observed[$], amb_fail_t uncertain[$] = {},
                                           bit quiet = 1'b0);
  int errors;
  int unsigned e;
  int unsigned o;
  errors = 0;
  e = 0;
  o = 0;
  while (e < expected.size() || o < observed.size()) begin
    if (e < expected.size() && o < observed.size() && expected[e] == observed[o]) begin
      e++;
      o++;
    end else if (o < observed.size() && amb_record_in(observed[o], uncertain)) begin
      o++;
    end else if (e < expected.size() && amb_record_in(expected[e], uncertain)) begin
      e++;
    end else begin
      errors++;
      if (errors <= 10 && !quiet) begin
        if (e < expected.size())
          $display("%s: record %0d expected %s", label, e, amb_record_text(expected[e]));
        if (o < observed.size())
          $display("%s: record %0d seen     %s", label, o, amb_record_text(observed[o]));
      end
      // Resynchronise on a record missing from one side
      if (e + 1 < expected.size() && o < observed.size() && expected[e+1] == observed[o]) e++;
      else if (o + 1 < observed.size() && e < expected.size() && expected[e] == observed[o+1])
        o++;
      else begin
        if (e < expected.size()) e++;
        if (o < observed.size()) o++;
      end
    end
  end
  if (errors > 10 && !quiet) $display("%s: %0d record differences in all", label, errors);
  return errors;
endfunction

function automatic bit amb_record_in(amb_fail_t record, amb_fail_t list[$]);
  foreach (list[k]) if (list[k] == record) return 1'b1;
  return 1'b0;
endfunction

function automatic string amb_record_text(amb_fail_t record);
  return $sformatf("collar %0d elem %0d op %0d addr %0d repeat %0d bits %0h", record.collar,
                   record.elem, record.op, record.addr, record.first_repeat, record.fail_bits);
endfunction

// Records of one list that another does not hold, both ways
function automatic void amb_record_diff(amb_fail_t a[$], amb_fail_t b[$],
                                        inout amb_fail_t result[$]);
  foreach (a[k]) if (!amb_record_in(a[k], b) && !amb_record_in(a[k], result)) result.push_back(a[k]);
  foreach (b[k]) if (!amb_record_in(b[k], a) && !amb_record_in(b[k], result)) result.push_back(b[k]);
endfunction
