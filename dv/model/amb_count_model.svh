// FAIL COUNTERS
// Count words of one collar after a program, built from the failing read operations in the
// order the collar performs them. Each operation counts once in its row and in every IO of its
// failing vector. Rows are tracked in first-fail order up to eight; a fail in any other row once
// the table is full sets the overflow bit and counts as untracked.
class amb_count_model;
  amb_shape_t shape;
  amb_mode_e mode;
  int unsigned width;  // compared IOs
  int unsigned io_count[];
  int unsigned row[$];  // tracked rows in first-fail order
  int unsigned row_count[$];
  bit untracked_row[int unsigned];  // rows that failed with the table full
  bit overflow;
  int unsigned untracked;
  int unsigned fails;

  function new(amb_shape_t shape, amb_mode_e mode);
    this.shape = shape;
    this.mode = mode;
    width = mode == MODE_RAW ? shape_io_w(shape) : int'(shape.data_bits);
    clear();
  endfunction

  function void clear();
    io_count = new[MAX_IO_W];
    foreach (io_count[i]) io_count[i] = 0;
    row.delete();
    row_count.delete();
    untracked_row.delete();
    overflow = 1'b0;
    untracked = 0;
    fails = 0;
  endfunction

  static function int unsigned saturate(int unsigned value, int unsigned limit);
    return value >= limit ? limit : value;
  endfunction

  // One failing compared read operation in physical row r (raw space in raw mode)
  function void add(int unsigned r, amb_word_t bits);
    int found = -1;
    fails++;
    for (int unsigned i = 0; i < width; i++)
      if (bits[i]) io_count[i] = saturate(io_count[i] + 1, (1 << COUNT_W) - 1);
    foreach (row[k]) if (row[k] == r) found = k;
    if (found >= 0) begin
      row_count[found] = saturate(row_count[found] + 1, (1 << COUNT_W) - 1);
    end else if (row.size() < COUNT_ROWS && !untracked_row.exists(r)) begin
      row.push_back(r);
      row_count.push_back(1);
    end else begin
      untracked_row[r] = 1'b1;
      overflow = 1'b1;
      untracked = saturate(untracked + 1, (1 << COUNT_UNTRACKED_W) - 1);
    end
  endfunction

  // Records of one run of the interpreter, in issue order. The interpreter's row of an address
  // is the raw-space row for spare-row addresses and the scrambled main row otherwise.
  function void add_records(amb_march_interp run);
    foreach (run.records[k])
      add(run.phys_row(run.records[k].addr), run.records[k].fail_bits & compare_mask());
  endfunction

  function amb_word_t compare_mask();
    return (amb_word_t'(1) << width) - 1;
  endfunction

  // Count word r as the window shows it
  function bit [31:0] word(int unsigned r);
    bit [31:0] value = '0;
    if (r == 0) begin
      value[3:0] = 4'(row.size());
      value[4] = overflow;
      value[31:16] = 16'(untracked);
    end else if (r >= COUNT_ROW_WORD && r < COUNT_ROW_WORD + COUNT_ROWS) begin
      int unsigned k = r - COUNT_ROW_WORD;
      if (k < row.size()) begin
        value[16:0] = 17'(row[k]);
        value[31:24] = 8'(row_count[k]);
      end
    end else if (r >= COUNT_IO_WORD && r < COUNT_IO_WORD + (MAX_IO_W + 3) / 4) begin
      for (int unsigned b = 0; b < 4; b++) begin
        int unsigned io = 4 * (r - COUNT_IO_WORD) + b;
        if (io < width) value[8*b+:8] = 8'(io_count[io]);
      end
    end
    return value;
  endfunction

  function string describe();
    string text = $sformatf("%0d fails, %0d rows tracked", fails, row.size());
    foreach (row[k]) text = {text, $sformatf(" r%0d:%0d", row[k], row_count[k])};
    if (overflow) text = {text, $sformatf(", overflow, %0d untracked", untracked)};
    for (int unsigned i = 0; i < width; i++)
      if (io_count[i] != 0) text = {text, $sformatf(" io%0d:%0d", i, io_count[i])};
    return text;
  endfunction

  // HAND-WORKED CASES
  // 64x8, mux 1, no spares, IO 3 stuck at 1, March C- in repaired mode: the three r0 elements
  // fail every word, so IO 3 counts 192. Element 1 runs up and fills the table with rows 0 to 7,
  // each failing once per r0 element (3), and the other 56 rows give 192 - 24 = 168 untracked.
  // The second case checks each saturation and that an untracked row stays untracked.
  static function int self_check();
    amb_shape_t tiny = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
    amb_shape_t raw = make_shape(256, 16, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0);
    int errors = 0;
    amb_fault_array array;
    amb_fault_io_stuck fault;
    amb_march_interp run;
    amb_count_model counts;
    array = new(64, 8, 1, 1'b0);
    fault = new(3, 1'b1);
    array.inject(fault);
    run = new(tiny, 0, array);
    run.run(amb_march_prog::march_cm(), MODE_REPAIRED);
    counts = new(tiny, MODE_REPAIRED);
    counts.add_records(run);
    if (counts.word(0) != 32'h00A8_0018) errors++;
    for (int k = 0; k < 8; k++) if (counts.word(8 + k) != (32'h0300_0000 | k)) errors++;
    if (counts.word(16) != 32'hC000_0000) errors++;
    if (counts.word(17) != 0 || counts.word(1) != 0 || counts.word(53) != 0) errors++;

    // Raw 256x16 with 2 spare IOs: row 70 fails 300 times on IOs 0 and 17, rows 64 to 72 once
    // on IO 5, so row 72 finds the table full, then row 72 once more. 70,000 fails in row 100
    // saturate the untracked count.
    counts = new(raw, MODE_RAW);
    for (int k = 0; k < 300; k++) counts.add(70, amb_word_t'(32'h0002_0001));
    for (int unsigned r = 64; r < 73; r++) if (r != 70) counts.add(r, amb_word_t'(32'h20));
    counts.add(72, amb_word_t'(32'h20));
    if (counts.word(0) != 32'h0002_0018) errors++;
    if (counts.word(8) != 32'hFF00_0046) errors++;
    if (counts.word(9) != 32'h0100_0040 || counts.word(15) != 32'h0100_0047) errors++;
    if (counts.word(16) != 32'h0000_00FF || counts.word(17) != 32'h0000_0900) errors++;
    if (counts.word(20) != 32'h0000_FF00 || counts.word(21) != 0) errors++;
    for (int k = 0; k < 70000; k++) counts.add(100, amb_word_t'(32'h1));
    if (counts.word(0) != 32'hFFFF_0018 || counts.word(16) != 32'h0000_00FF) errors++;
    // Repaired mode of the same shape compares 16 IOs: IO 17 is not counted
    counts = new(raw, MODE_REPAIRED);
    counts.add(3, amb_word_t'(32'h0002_0001));
    if (counts.word(20) != 0 || counts.word(16) != 32'h0000_0001 || counts.word(8) != 32'h0100_0003)
      errors++;
    return errors;
  endfunction
endclass
