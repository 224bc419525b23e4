// LINE FAULTS
// Faults of a whole line of one macro, for repair tests. A bad IO is a sense amplifier stuck at
// one value, so every read of that IO returns it whatever the cells hold. A bad row is a word line
// whose cells are all stuck, each at its own value from a fixed pattern.
class amb_fault_io_stuck extends amb_fault;
  int unsigned bit_index;
  bit value;

  function new(int unsigned bit_index, bit value);
    super.new("io-stuck");
    this.bit_index = bit_index;
    this.value = value != 0;
  endfunction

  virtual function string describe();
    return $sformatf("IO %0d stuck at %0d", bit_index, value);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
  endfunction

  virtual function amb_word_t filter_read(amb_fault_array array, longint cycle,
                                          amb_word_t value);
    amb_word_t result = value;
    result[bit_index] = this.value;
    return result;
  endfunction
endclass

class amb_fault_row_stuck extends amb_fault;
  int unsigned row;
  int unsigned mux;
  amb_word_t pattern[];  // stuck value of each word of the row

  function new(int unsigned row, int unsigned mux, int unsigned io_w);
    super.new("row-stuck");
    this.row = row;
    this.mux = mux;
    pattern = new[mux];
    foreach (pattern[m]) begin
      for (int k = 0; k < (MAX_IO_W + 31) / 32; k++) pattern[m][32*k+:32] = $urandom;
      pattern[m] &= (amb_word_t'(1) << io_w) - 1;
    end
  endfunction

  virtual function string describe();
    return $sformatf("row %0d stuck", row);
  endfunction

  virtual function void cover_words(inout int unsigned words[$]);
    for (int unsigned m = 0; m < mux; m++) words.push_back(row * mux + m);
  endfunction

  virtual function void enforce(amb_fault_array array);
    for (int unsigned m = 0; m < mux; m++) array.cells[row*mux+m] = pattern[m];
  endfunction

  virtual function amb_word_t filter_write(int unsigned word, amb_word_t old_value,
                                           amb_word_t new_value);
    if (word / mux == row) return pattern[word%mux];
    return new_value;
  endfunction
endclass
