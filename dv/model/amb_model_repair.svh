// FAULT MAP FOR REPAIR
// Faulty cells of one collar by raw physical word: main word row x mux + select below depth,
// spare-row macro word w at depth + w (spare row k is raw row depth / mux + k). Built from the
// cells of the injected faults (add_macro_cell) or from fail records (add_fail).
class amb_repair_map;
  typedef bit [MAX_IO_W-1:0] mask_t;

  amb_shape_t shape;
  int unsigned depth;
  int unsigned width;
  int unsigned io_w;
  int unsigned mux;
  int unsigned rows;
  int unsigned spare_rows;
  int unsigned spare_cols;
  int unsigned spare_words;
  mask_t cells[int unsigned];
  int unsigned word_order[$];  // logical words in the order they first failed

  function new(amb_shape_t collar_shape);
    shape = collar_shape;
    depth = int'(collar_shape.words);
    width = int'(collar_shape.data_bits);
    io_w = width + int'(collar_shape.spare_cols);
    mux = int'(collar_shape.mux);
    rows = depth / mux;
    spare_rows = int'(collar_shape.spare_rows);
    spare_cols = int'(collar_shape.spare_cols);
    spare_words = int'(collar_shape.spare_words);
  endfunction

  // Row scramble: physical bit i is logical bit perm[i], inverted where invert[i] is set
  function int unsigned scramble_row(int unsigned logical);
    int unsigned physical = logical;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      physical[i] = logical[int'(shape.row_perm[i])] ^ shape.row_invert[i];
    return physical;
  endfunction

  function int unsigned unscramble_row(int unsigned physical);
    int unsigned logical = physical;
    for (int i = 0; i < int'(shape.scramble_bits); i++)
      logical[int'(shape.row_perm[i])] = physical[i] ^ shape.row_invert[i];
    return logical;
  endfunction

  // Raw physical word of a logical raw address, and back
  function int unsigned physical_word(int unsigned address);
    if (address >= depth) return address;
    return scramble_row(address / mux) * mux + address % mux;
  endfunction

  function int unsigned logical_word(int unsigned raw_word);
    if (raw_word >= depth) return raw_word;
    return unscramble_row(raw_word / mux) * mux + raw_word % mux;
  endfunction

  // ADDING FAULTS
  function void add_bits(int unsigned raw_word, mask_t bits);
    int unsigned logical;
    bits &= (mask_t'(1) << io_w) - 1;
    if (bits == '0) return;
    logical = logical_word(raw_word);
    if (logical < depth && !has_word(logical)) word_order.push_back(logical);
    if (cells.exists(raw_word)) cells[raw_word] |= bits;
    else cells[raw_word] = bits;
  endfunction

  // A cell of the main macro or the spare-row macro, by physical macro word and IO
  function void add_macro_cell(bit spare, int unsigned word, int unsigned io);
    add_bits(spare ? depth + word : word, mask_t'(1) << io);
  endfunction

  function void add_cell(int unsigned row, int unsigned select, int unsigned io);
    add_bits(row * mux + select, mask_t'(1) << io);
  endfunction

  // A failing read: logical raw address and failing IO vector
  function void add_fail(int unsigned address, mask_t bits);
    add_bits(physical_word(address), bits);
  endfunction

  function bit has_word(int unsigned logical);
    foreach (word_order[k]) if (word_order[k] == logical) return 1'b1;
    return 1'b0;
  endfunction

  // VIEWS
  function int unsigned cell_count();
    int unsigned count = 0;
    foreach (cells[w]) count += $countones(cells[w]);
    return count;
  endfunction

  // IO mask of a raw row (main rows, then spare rows)
  function mask_t row_mask(int unsigned row);
    mask_t mask = '0;
    for (int unsigned m = 0; m < mux; m++)
      if (cells.exists(row * mux + m)) mask |= cells[row * mux + m];
    return mask;
  endfunction

  function void faulty_main_rows(output int unsigned list[$]);
    int unsigned last;
    bit any;
    list.delete();
    any = 1'b0;
    last = 0;
    // The array iterates in ascending key order, so one row's words are adjacent
    foreach (cells[w]) begin
      if (w >= depth) continue;
      if (!any || w / mux != last) list.push_back(w / mux);
      any = 1'b1;
      last = w / mux;
    end
  endfunction

  function string describe();
    string text = "";
    int unsigned shown = 0;
    foreach (cells[w]) begin
      if (shown == 8) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" (row %0d sel %0d io %h)", w / mux, w % mux, cells[w])};
      shown++;
    end
    return $sformatf("%0d cells:%s", cell_count(), text);
  endfunction
endclass

// REPAIR CHECK
// A claimed amb_repair_t against the map: the encoding rules of the repair state, then every
// faulty cell. A repaired address never reaches a failed row, column or word.
class amb_repair_check;
  typedef bit [MAX_IO_W-1:0] mask_t;

  // IOs that carry data bits: the first W IOs not listed in the column entries
  static function mask_t data_ios(amb_repair_map map, amb_repair_t repair);
    mask_t listed = '0;
    mask_t used = '0;
    int unsigned count = 0;
    for (int k = 0; k < MAX_SPARE_COLS; k++)
      if (repair.col_valid[k]) listed[repair.col[k]] = 1'b1;
    for (int unsigned io = 0; io < map.io_w && count < map.width; io++) begin
      if (listed[io]) continue;
      used[io] = 1'b1;
      count++;
    end
    return used;
  endfunction

  // IO that carries data bit i
  static function int unsigned io_of_bit(amb_repair_map map, amb_repair_t repair,
                                         int unsigned data_bit);
    mask_t used = data_ios(map, repair);
    int unsigned count = 0;
    for (int unsigned io = 0; io < map.io_w; io++) begin
      if (!used[io]) continue;
      if (count == data_bit) return io;
      count++;
    end
    return map.io_w;
  endfunction

  static function bit in_cam(amb_repair_t repair, int unsigned logical);
    for (int k = 0; k < MAX_SPARE_WORDS; k++)
      if (repair.word_valid[k] && int'(repair.word[k]) == logical) return 1'b1;
    return 1'b0;
  endfunction

  // Raw physical word that a repaired access to a logical word reaches (CAM hits excluded)
  static function int unsigned steer(amb_repair_map map, amb_repair_t repair,
                                     int unsigned logical);
    int unsigned row = map.scramble_row(logical / map.mux);
    for (int k = 0; k < MAX_SPARE_ROWS; k++)
      if (repair.row_valid[k] && int'(repair.row[k]) == row)
        return map.depth + k * map.mux + logical % map.mux;
    return row * map.mux + logical % map.mux;
  endfunction

  // Failing data bits a repaired access to one logical word would see
  static function mask_t word_fault(amb_repair_map map, amb_repair_t repair,
                                    int unsigned logical);
    int unsigned raw_word;
    if (in_cam(repair, logical)) return '0;
    raw_word = steer(map, repair, logical);
    if (!map.cells.exists(raw_word)) return '0;
    return map.cells[raw_word] & data_ios(map, repair);
  endfunction

  static function bit encoding_ok(amb_repair_map map, amb_repair_t repair,
                                  inout string problems[$]);
    int unsigned earlier = problems.size();
    bit seen_invalid;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (!repair.row_valid[k]) continue;
      if (k >= int'(map.spare_rows)) problems.push_back($sformatf("row entry %0d past R", k));
      if (int'(repair.row[k]) >= map.rows)
        problems.push_back($sformatf("row entry %0d names row %0d", k, repair.row[k]));
      for (int j = 0; j < k; j++)
        if (repair.row_valid[j] && repair.row[j] == repair.row[k])
          problems.push_back($sformatf("row entries %0d and %0d name one row", j, k));
    end
    seen_invalid = 1'b0;
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (!repair.col_valid[k]) begin
        seen_invalid = 1'b1;
        continue;
      end
      if (seen_invalid) problems.push_back($sformatf("column entry %0d after an invalid one", k));
      if (k >= int'(map.spare_cols)) problems.push_back($sformatf("column entry %0d past C", k));
      if (int'(repair.col[k]) >= map.io_w)
        problems.push_back($sformatf("column entry %0d names IO %0d", k, repair.col[k]));
      if (k > 0 && repair.col_valid[k-1] && repair.col[k] <= repair.col[k-1])
        problems.push_back($sformatf("column entry %0d not above entry %0d", k, k - 1));
    end
    seen_invalid = 1'b0;
    for (int k = 0; k < MAX_SPARE_WORDS; k++) begin
      if (!repair.word_valid[k]) begin
        seen_invalid = 1'b1;
        continue;
      end
      if (seen_invalid) problems.push_back($sformatf("word entry %0d after an invalid one", k));
      if (k >= int'(map.spare_words)) problems.push_back($sformatf("word entry %0d past S", k));
      if (int'(repair.word[k]) >= map.depth)
        problems.push_back($sformatf("word entry %0d names word %0d", k, repair.word[k]));
      for (int j = 0; j < k; j++)
        if (repair.word_valid[j] && repair.word[j] == repair.word[k])
          problems.push_back($sformatf("word entries %0d and %0d name one word", j, k));
    end
    return problems.size() == earlier;
  endfunction

  // Every violation goes to problems; returns 1 when the repair covers the map
  static function bit covers(amb_repair_map map, amb_repair_t repair, inout string problems[$]);
    mask_t used;
    int unsigned earlier = problems.size();
    if (!encoding_ok(map, repair, problems)) return 1'b0;
    used = data_ios(map, repair);
    foreach (map.cells[w]) begin
      int unsigned logical;
      int unsigned spare;
      if ((map.cells[w] & used) == '0) continue;
      if (w < map.depth) begin
        logical = map.logical_word(w);
        if (in_cam(repair, logical)) continue;
        if (steer(map, repair, logical) != w) continue;  // row replaced
        problems.push_back($sformatf("main row %0d select %0d IOs %h reached", w / map.mux,
                                     w % map.mux, map.cells[w] & used));
      end else begin
        spare = (w - map.depth) / map.mux;
        if (spare >= MAX_SPARE_ROWS || !repair.row_valid[spare]) continue;
        logical = map.unscramble_row(int'(repair.row[spare])) * map.mux + (w - map.depth) % map.mux;
        if (in_cam(repair, logical)) continue;
        problems.push_back($sformatf("spare row %0d (for row %0d) IOs %h reached", spare,
                                     repair.row[spare], map.cells[w] & used));
      end
    end
    return problems.size() == earlier;
  endfunction
endclass

// EXHAUSTIVE ALLOCATION
// Decides whether any repair covers the map and returns one. For every set of spare rows in
// use it forces must-repair rows (more faulty IOs than C with what is already out) and IOs
// (faulty in more rows than spare rows left), then tries every set of the remaining rows to
// replace. After the forcing each IO covers at most k rows, so more than k x (1 + room) rows
// left means no repair, which keeps the last step small.
class amb_repair_alloc;
  typedef bit [MAX_IO_W-1:0] mask_t;

  static function mask_t io_range(int unsigned io_w);
    return (mask_t'(1) << io_w) - 1;
  endfunction

  static function bit try_spares(amb_repair_map map, int unsigned spare_set,
                                 output amb_repair_t repair);
    int unsigned faulty[$];
    int unsigned open_rows[$];
    int unsigned forced[$];
    int unsigned spares[$];
    int unsigned left;
    int unsigned room;
    int unsigned limit;
    mask_t taken;
    mask_t masks[$];
    bit changed;

    repair = '0;
    limit = map.spare_cols;
    taken = '0;
    for (int k = 0; k < int'(map.spare_rows); k++) begin
      if (!spare_set[k]) continue;
      spares.push_back(k);
      taken |= map.row_mask(map.rows + k);
    end
    if ($countones(taken) > limit) return 1'b0;
    left = spares.size();
    map.faulty_main_rows(faulty);
    foreach (faulty[i]) open_rows.push_back(faulty[i]);

    // Must-repair rows and IOs, to a fixed point
    do begin
      int unsigned kept[$];
      int unsigned counts[int unsigned];
      mask_t forced_ios;
      changed = 1'b0;
      foreach (open_rows[i]) begin
        mask_t mask = map.row_mask(open_rows[i]);
        if ((mask & ~taken) == '0) continue;
        if ($countones(mask | taken) > limit) begin
          if (left == 0) return 1'b0;
          forced.push_back(open_rows[i]);
          left--;
          changed = 1'b1;
        end else kept.push_back(open_rows[i]);
      end
      open_rows = kept;
      forced_ios = '0;
      foreach (open_rows[i]) begin
        mask_t mask = map.row_mask(open_rows[i]) & ~taken;
        for (int unsigned io = 0; io < map.io_w; io++)
          if (mask[io]) counts[io] = counts.exists(io) ? counts[io] + 1 : 1;
      end
      foreach (counts[io]) if (counts[io] > left) forced_ios[io] = 1'b1;
      if (forced_ios != '0) begin
        taken |= forced_ios;
        if ($countones(taken) > limit) return 1'b0;
        changed = 1'b1;
      end
    end while (changed);

    // Rows still uncovered
    foreach (open_rows[i]) masks.push_back(map.row_mask(open_rows[i]));
    room = limit - $countones(taken);
    if (open_rows.size() > left * (1 + room)) return 1'b0;

    // Every set of at most left rows to replace, smallest first
    for (int unsigned size = 0; size <= left && size <= open_rows.size(); size++) begin
      int unsigned pick[$];
      for (int unsigned i = 0; i < size; i++) pick.push_back(i);
      forever begin
        mask_t out = taken;
        int unsigned next;
        int unsigned slot;
        bit replaced;
        foreach (masks[i]) begin
          replaced = 1'b0;
          foreach (pick[j]) if (pick[j] == i) replaced = 1'b1;
          if (!replaced) out |= masks[i];
        end
        if ($countones(out) <= limit) begin
          slot = 0;
          foreach (forced[i]) begin
            repair.row_valid[spares[slot]] = 1'b1;
            repair.row[spares[slot]] = MAX_ROW_W'(forced[i]);
            slot++;
          end
          foreach (pick[j]) begin
            repair.row_valid[spares[slot]] = 1'b1;
            repair.row[spares[slot]] = MAX_ROW_W'(open_rows[pick[j]]);
            slot++;
          end
          next = 0;
          for (int unsigned io = 0; io < map.io_w; io++) begin
            if (!out[io]) continue;
            repair.col_valid[next] = 1'b1;
            repair.col[next] = IO_IDX_W'(io);
            next++;
          end
          return 1'b1;
        end

        // Next combination in lexicographic order
        if (size == 0) break;
        begin
          int position = int'(size) - 1;
          while (position >= 0 && pick[position] == open_rows.size() - size + position)
            position--;
          if (position < 0) break;
          pick[position]++;
          for (int i = position + 1; i < int'(size); i++) pick[i] = pick[i-1] + 1;
        end
      end
    end
    return 1'b0;
  endfunction

  // One repair that covers the map, or 0 when none exists. WORD takes the failing words in
  // the order they first failed.
  static function bit allocate(amb_repair_map map, output amb_repair_t repair);
    repair = '0;
    if (map.shape.bira == BIRA_WORD || map.spare_words != 0) begin
      if (map.word_order.size() > map.spare_words) return 1'b0;
      foreach (map.word_order[k]) begin
        repair.word_valid[k] = 1'b1;
        repair.word[k] = MAX_WORD_ADDR_W'(map.word_order[k]);
      end
      return 1'b1;
    end
    for (int unsigned count = 0; count <= map.spare_rows; count++)
      for (int unsigned spare_set = 0; spare_set < (1 << map.spare_rows); spare_set++)
        if ($countones(spare_set) == count && try_spares(map, spare_set, repair)) return 1'b1;
    repair = '0;
    return 1'b0;
  endfunction
endclass
