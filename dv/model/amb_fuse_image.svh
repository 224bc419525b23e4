// REPAIR CHAIN MAP
// Chain entries in stream order: collar N-1 first, down to collar 0, and within a collar its rows,
// columns and words. The entry number is the entry index of a fuse record.
typedef enum int {
  ENTRY_ROW,
  ENTRY_COL,
  ENTRY_WORD
} amb_entry_kind_e;

typedef struct {
  int unsigned collar;
  amb_entry_kind_e kind;
  int unsigned index;  // k within its kind
  int unsigned width;  // value bits
} amb_chain_entry_t;

class amb_chain_map;
  amb_cfg_t cfg;
  amb_chain_entry_t entries[$];
  int unsigned first_entry[int unsigned];  // per collar
  int unsigned bits;  // chain length

  function new(amb_cfg_t cfg);
    this.cfg = cfg;
    bits = 0;
    for (int c = int'(cfg.num_collars) - 1; c >= 0; c--) begin
      amb_shape_t s = cfg.shape[c];
      first_entry[c] = entries.size();
      for (int unsigned k = 0; k < s.spare_rows; k++) add(c, ENTRY_ROW, k, shape_row_idx_w(s));
      for (int unsigned k = 0; k < s.spare_cols; k++) add(c, ENTRY_COL, k, shape_io_idx_w(s));
      for (int unsigned k = 0; k < s.spare_words; k++) add(c, ENTRY_WORD, k, shape_addr_w(s));
    end
  endfunction

  function void add(int unsigned collar, amb_entry_kind_e kind, int unsigned index,
                    int unsigned width);
    amb_chain_entry_t entry;
    entry.collar = collar;
    entry.kind = kind;
    entry.index = index;
    entry.width = width;
    entries.push_back(entry);
    bits += 1 + width;
  endfunction

  function int unsigned num_entries();
    return entries.size();
  endfunction

  // Valid bit and value of one entry of a repair state
  static function bit entry_get(amb_repair_t state, amb_chain_entry_t entry,
                                output int unsigned value);
    case (entry.kind)
      ENTRY_ROW: begin
        value = state.row[entry.index];
        return state.row_valid[entry.index];
      end
      ENTRY_COL: begin
        value = state.col[entry.index];
        return state.col_valid[entry.index];
      end
      default: begin
        value = state.word[entry.index];
        return state.word_valid[entry.index];
      end
    endcase
  endfunction

  static function amb_repair_t entry_set(amb_repair_t state, amb_chain_entry_t entry, bit valid,
                                         int unsigned value);
    case (entry.kind)
      ENTRY_ROW: begin
        state.row_valid[entry.index] = valid;
        state.row[entry.index] = MAX_ROW_W'(value);
      end
      ENTRY_COL: begin
        state.col_valid[entry.index] = valid;
        state.col[entry.index] = IO_IDX_W'(value);
      end
      default: begin
        state.word_valid[entry.index] = valid;
        state.word[entry.index] = MAX_WORD_ADDR_W'(value);
      end
    endcase
    return state;
  endfunction
endclass

// FUSE IMAGE
// Header {magic, record count}, one record {entry index, value} per valid entry in entry order,
// then the IEEE 802.3 CRC-32 over the header and the records, each word least significant byte
// first.
class amb_fuse_image;
  static function bit [31:0] crc32(bit [31:0] words[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= 32'(words[w][8*b+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  static function bit [31:0] record(int unsigned entry, int unsigned value);
    return (32'(entry) << FUSE_REC_ENTRY) | 32'(value & 16'hFFFF);
  endfunction

  // Image of the repair states of every collar
  static function void encode(amb_chain_map map, amb_repair_t states[], output bit [31:0] image[$]);
    bit [31:0] words[$];
    words.push_back('0);
    foreach (map.entries[e]) begin
      int unsigned value;
      if (amb_chain_map::entry_get(states[map.entries[e].collar], map.entries[e], value))
        words.push_back(record(e, value));
    end
    words[0] = {FUSE_MAGIC, 16'(words.size() - 1)};
    image = words;
    image.push_back(crc32(words));
  endfunction

  // Header and records of an image with the CRC appended, whatever they contain
  static function void seal(inout bit [31:0] words[$]);
    words.push_back(crc32(words));
  endfunction

  // Load of an array as the specification describes it. Returns the state the load ends in
  // (blank, applied or corrupt), the error code, the record count and, when applied, the states.
  static function amb_fuse_state_e decode(amb_chain_map map, bit [31:0] fuse[],
                                          output amb_repair_t states[],
                                          output amb_fuse_err_e err,
                                          output int unsigned records);
    bit [31:0] words[$];
    int previous;
    states = new[map.cfg.num_collars];
    foreach (states[c]) states[c] = '0;
    err = FUSE_ERR_NONE;
    records = 0;
    if (fuse[0] == 0) return FUSE_BLANK;
    if (fuse[0][31:16] != FUSE_MAGIC) begin
      err = FUSE_ERR_HEADER;
      return FUSE_CORRUPT;
    end
    records = fuse[0][15:0];
    if (records > map.num_entries() || records > FUSE_WORDS - 2) begin
      err = FUSE_ERR_COUNT;
      return FUSE_CORRUPT;
    end
    words.push_back(fuse[0]);
    previous = -1;
    for (int unsigned r = 1; r <= records; r++) begin
      int unsigned entry = fuse[r][25:16];
      int unsigned value = fuse[r][15:0];
      words.push_back(fuse[r]);
      if (int'(entry) <= previous) begin
        err = FUSE_ERR_ORDER;
        return FUSE_CORRUPT;
      end
      if (entry >= map.num_entries() || fuse[r][31:26] != 0 ||
          value >= (1 << map.entries[entry].width)) begin
        err = FUSE_ERR_RECORD;
        return FUSE_CORRUPT;
      end
      states[map.entries[entry].collar] = amb_chain_map::entry_set(
          states[map.entries[entry].collar], map.entries[entry], 1'b1, value);
      previous = entry;
    end
    if (crc32(words) != fuse[records+1]) begin
      err = FUSE_ERR_CRC;
      foreach (states[c]) states[c] = '0;
      return FUSE_CORRUPT;
    end
    return FUSE_APPLIED;
  endfunction

  // Random repair state of one collar: every spare in use when full, else each with a chance of
  // one half. Rows name distinct main rows, columns distinct IOs in ascending order, words distinct
  // addresses.
  static function amb_repair_t random_state(amb_shape_t s, bit full);
    amb_repair_t state = '0;
    bit used[int unsigned];
    int unsigned ios[$];
    int unsigned ncols;
    for (int unsigned k = 0; k < s.spare_rows; k++) begin
      int unsigned row;
      do row = $urandom_range(shape_rows(s) - 1); while (used.exists(row));
      used[row] = 1'b1;
      state.row_valid[k] = full || $urandom_range(1) != 0;
      state.row[k] = state.row_valid[k] ? MAX_ROW_W'(row) : '0;
    end
    used.delete();
    ncols = 0;
    for (int unsigned k = 0; k < s.spare_cols; k++) if (full || $urandom_range(1) != 0) ncols++;
    while (ios.size() < ncols) begin
      int unsigned io = $urandom_range(shape_io_w(s) - 1);
      if (!used.exists(io)) begin
        used[io] = 1'b1;
        ios.push_back(io);
      end
    end
    ios.sort();
    foreach (ios[k]) begin
      state.col_valid[k] = 1'b1;
      state.col[k] = IO_IDX_W'(ios[k]);
    end
    used.delete();
    for (int unsigned k = 0; k < s.spare_words; k++) begin
      int unsigned word;
      do word = $urandom_range(int'(s.words) - 1); while (used.exists(word));
      used[word] = 1'b1;
      state.word_valid[k] = full || $urandom_range(1) != 0;
      state.word[k] = state.word_valid[k] ? MAX_WORD_ADDR_W'(word) : '0;
    end
    return state;
  endfunction

  // Number of valid entries
  static function int unsigned used_entries(amb_repair_t state);
    return $countones(state.row_valid) + $countones(state.col_valid) +
        $countones(state.word_valid);
  endfunction

  // Known answers: the CRC check values of the standard and a small image
  static function int self_check();
    bit [31:0] text[$];
    int errors = 0;
    text = '{32'h3433_3231, 32'h3837_3635};
    if (crc32(text) != 32'h9AE0_DAAF) errors++;
    text = '{32'h4D42_0002, 32'h0005_0123, 32'h0046_0007};
    if (crc32(text) != 32'h98CB_44B5) errors++;
    return errors;
  endfunction
endclass

// COLLAR WINDOW WORDS OF A REPAIR STATE
// Row k at 24+k (result 8+k), column k at 28+k (12+k), word k at 32+k (16+k): [31] valid and the
// value below.
function automatic bit [31:0] amb_window_entry(bit valid, int unsigned value);
  return {valid, 31'(value)};
endfunction

function automatic void amb_state_words(amb_repair_t state, output bit [31:0] rows[4],
                                        output bit [31:0] cols[4], output bit [31:0] words[8]);
  for (int k = 0; k < 4; k++) rows[k] = amb_window_entry(state.row_valid[k], state.row[k]);
  for (int k = 0; k < 4; k++) cols[k] = amb_window_entry(state.col_valid[k], state.col[k]);
  for (int k = 0; k < 8; k++) words[k] = amb_window_entry(state.word_valid[k], state.word[k]);
endfunction

function automatic string amb_state_text(amb_repair_t state);
  string text = "";
  for (int k = 0; k < 4; k++)
    if (state.row_valid[k]) text = {text, $sformatf(" row%0d=%0d", k, state.row[k])};
  for (int k = 0; k < 4; k++)
    if (state.col_valid[k]) text = {text, $sformatf(" col%0d=%0d", k, state.col[k])};
  for (int k = 0; k < 8; k++)
    if (state.word_valid[k]) text = {text, $sformatf(" word%0d=%0d", k, state.word[k])};
  return text == "" ? " none" : text;
endfunction
