// Redundancy analysis harness for one shape: fault maps, fail streams and an independent repair check.
module tb_amb_bira_harness
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(256, 16, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0),
    parameter string NAME = "shape",
    parameter int unsigned SEED = 1,
    parameter int unsigned MAPS = 200,
    parameter bit DIRECTED = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   errors
);

  // SHAPE
  localparam int W = int'(SHAPE.data_bits);
  localparam int R = int'(SHAPE.spare_rows);
  localparam int C = int'(SHAPE.spare_cols);
  localparam int S = int'(SHAPE.spare_words);
  localparam int IoW = W + C;
  localparam int Depth = int'(SHAPE.words);
  localparam int Mux = int'(SHAPE.mux);
  localparam int Rows = Depth / Mux;
  localparam int Entries = 2 * R + R * C + 1;
  localparam int AllocBound = (R + C + 1) * (Entries + 8) + R * (Entries + R + 4) + 3 * Entries +
      C + 20;
  localparam bit RowCol = (SHAPE.bira == BIRA_ESP) || (SHAPE.bira == BIRA_RM);

  typedef logic [MAX_IO_W-1:0] bits_t;

  // DUT
  logic clear;
  logic fail_valid;
  logic [MAX_RAW_ADDR_W-1:0] fail_addr;
  bits_t fail_bits;
  logic analyse;
  logic busy;
  logic result_valid;
  logic repairable;
  logic overflow;
  amb_repair_t result;

  amb_bira #(
      .SHAPE(SHAPE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .fail_valid  (fail_valid),
      .fail_addr   (fail_addr),
      .fail_bits   (fail_bits),
      .analyse     (analyse),
      .busy        (busy),
      .result_valid(result_valid),
      .repairable  (repairable),
      .overflow    (overflow),
      .result      (result)
  );

  // White-box view of the table for the forwarding case
  int   peek_fill;
  logic peek_first_reserved;
  logic peek_io7_reserved;

  if (RowCol) begin : g_peek
    assign peek_fill = int'(dut.g_rowcol.u_rowcol.fill_q);
    assign peek_first_reserved = dut.g_rowcol.u_rowcol.entry_reserved_q[0];
    assign peek_io7_reserved = dut.g_rowcol.u_rowcol.col_reserved_q[7];
  end else begin : g_no_peek
    assign peek_fill = 0;
    assign peek_first_reserved = 1'b0;
    assign peek_io7_reserved = 1'b0;
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  // ROW SCRAMBLE
  // Written from the specification: physical row bit i is logical row bit perm[i], inverted
  // where invert[i] is set, for the low scramble_bits bits.
  function automatic int logical_row(input int phys);
    int logical;
    logical = phys;
    for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
      logical[SHAPE.row_perm[i]] = phys[i] ^ SHAPE.row_invert[i];
    end
    return logical;
  endfunction

  function automatic int main_addr(input int phys_row, input int mux_sel);
    return logical_row(phys_row) * Mux + mux_sel;
  endfunction

  // FAULT MAP
  bits_t main_map[int];  // physical row to failing IOs
  bits_t spare_map[4];
  bits_t word_map[int];  // raw logical word to failing IOs
  int stream_addr[$];
  bits_t stream_bits[$];
  int stream_gap[$];
  int word_order[$];  // distinct failing words in stream order
  int allocation_max;
  int misses;
  int repaired;
  int refused;
  int exhaustive_repairable;
  int unknown;

  function automatic void map_clear();
    main_map.delete();
    word_map.delete();
    for (int k = 0; k < 4; k++) spare_map[k] = '0;
    stream_addr.delete();
    stream_bits.delete();
    stream_gap.delete();
    word_order.delete();
  endfunction

  function automatic int phys_row_of(input int addr);
    // Direct form of the scramble, to find the physical row of a logical main address
    int logical;
    int phys;
    logical = addr / Mux;
    phys = logical;
    for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
      phys[i] = logical[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
    end
    return phys;
  endfunction

  function automatic void add_cell_word(input int addr, input bits_t bits);
    if (word_map.exists(addr)) word_map[addr] |= bits;
    else word_map[addr] = bits;
    if (addr >= Depth) begin
      spare_map[(addr-Depth)/Mux] |= bits;
    end else if (main_map.exists(phys_row_of(addr))) begin
      main_map[phys_row_of(addr)] |= bits;
    end else begin
      main_map[phys_row_of(addr)] = bits;
    end
  endfunction

  function automatic bits_t one_bit(input int io);
    bits_t b;
    b = '0;
    b[io] = 1'b1;
    return b;
  endfunction

  function automatic bits_t all_ios();
    bits_t b;
    b = '0;
    for (int i = 0; i < IoW; i++) b[i] = 1'b1;
    return b;
  endfunction

  function automatic void main_cell(input int phys_row, input int io);
    add_cell_word(main_addr(phys_row, int'(rnd(Mux))), one_bit(io));
  endfunction

  function automatic void spare_cell(input int spare_row, input int io);
    add_cell_word(Depth + spare_row * Mux + int'(rnd(Mux)), one_bit(io));
  endfunction

  function automatic void word_line(input int phys_row);
    for (int m = 0; m < Mux; m++) add_cell_word(main_addr(phys_row, m), all_ios());
  endfunction

  // Reads of every failing word: the whole vector once, then up to two partial repeats
  function automatic void build_stream(input bit grouped, input int max_gap);
    int addrs[$];
    bits_t subset;
    foreach (word_map[a]) addrs.push_back(a);
    if (!grouped) begin
      for (int i = addrs.size() - 1; i > 0; i--) begin
        int j;
        int t;
        j = int'(rnd(i + 1));
        t = addrs[i];
        addrs[i] = addrs[j];
        addrs[j] = t;
      end
    end
    foreach (addrs[n]) begin
      int repeats;
      repeats = int'(rnd(3));
      stream_addr.push_back(addrs[n]);
      stream_bits.push_back(word_map[addrs[n]]);
      stream_gap.push_back(int'(rnd(max_gap + 1)));
      for (int k = 0; k < repeats; k++) begin
        subset = word_map[addrs[n]] & bits_t'({5{rnd(32'hFFFF_FFFF)}});
        if (subset == '0) subset = word_map[addrs[n]];
        stream_addr.push_back(addrs[n]);
        stream_bits.push_back(subset);
        stream_gap.push_back(int'(rnd(max_gap + 1)));
      end
    end
    foreach (stream_addr[n]) begin
      bit seen;
      seen = 1'b0;
      foreach (word_order[k]) if (word_order[k] == stream_addr[n]) seen = 1'b1;
      if (!seen) word_order.push_back(stream_addr[n]);
    end
  endfunction

  function automatic void stream_push(input int addr, input bits_t bits, input int gap);
    add_cell_word(addr, bits);
    stream_addr.push_back(addr);
    stream_bits.push_back(bits);
    stream_gap.push_back(gap);
    foreach (word_order[k]) if (word_order[k] == addr) return;
    word_order.push_back(addr);
  endfunction

  // INDEPENDENT CHECKS
  function automatic int popcount(input bits_t b);
    int n;
    n = 0;
    for (int i = 0; i < MAX_IO_W; i++) n += int'(b[i]);
    return n;
  endfunction

  // Every main row reads good cells on the IOs that carry data, through its spare row if replaced
  function automatic string check_cover(input amb_repair_t res);
    bits_t listed;
    bits_t data;
    int last;
    int used;
    bit seen_invalid;
    int spare_of[int];
    listed = '0;
    last = -1;
    seen_invalid = 1'b0;
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (res.col_valid[k]) begin
        if (seen_invalid) return "column entry after an empty one";
        if (k >= C) return "column entry beyond C";
        if (int'(res.col[k]) <= last) return "column entries not ascending";
        if (int'(res.col[k]) >= IoW) return "column entry beyond the IOs";
        last = int'(res.col[k]);
        listed[res.col[k]] = 1'b1;
      end else begin
        seen_invalid = 1'b1;
      end
    end
    data = '0;
    used = 0;
    for (int i = 0; i < IoW && used < W; i++) begin
      if (!listed[i]) begin
        data[i] = 1'b1;
        used++;
      end
    end
    if (used < W) return "too few IOs left for the data";
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (res.row_valid[k]) begin
        if (k >= R) return "row entry beyond R";
        if (int'(res.row[k]) >= Rows) return "row entry beyond the rows";
        if (spare_of.exists(int'(res.row[k]))) return "row replaced twice";
        spare_of[int'(res.row[k])] = k;
        if ((spare_map[k] & data) != '0) return $sformatf("spare row %0d faulty on a data IO", k);
      end
    end
    foreach (main_map[r]) begin
      if (!spare_of.exists(r) && ((main_map[r] & data) != '0)) begin
        return $sformatf("row %0d faulty on a data IO", r);
      end
    end
    if (res.word_valid != '0) return "word entries in a row and column result";
    return "";
  endfunction

  // Repairable iff some choice of C IOs to take out leaves no more rows to replace than good
  // spare rows. Rows with more than C faulty IOs are always replaced, and spare rows with more
  // than C faulty IOs are never usable, so only the other rows' IOs are enumerated.
  function automatic int exhaustive();
    bits_t faulty;
    int ios[$];
    int must;
    int pick[4];
    int n;
    must   = 0;
    faulty = '0;
    foreach (main_map[r]) begin
      if (popcount(main_map[r]) > C) must++;
      else faulty |= main_map[r];
    end
    for (int k = 0; k < R; k++) if (popcount(spare_map[k]) <= C) faulty |= spare_map[k];
    for (int i = 0; i < IoW; i++) if (faulty[i]) ios.push_back(i);
    n = ios.size();
    if (n > 24) return -1;
    for (int size = 0; size <= C && size <= n; size++) begin
      if (C - size > IoW - n) continue;
      for (int k = 0; k < size; k++) pick[k] = k;
      forever begin
        bits_t out;
        int need;
        int good;
        out = '0;
        for (int k = 0; k < size; k++) out[ios[pick[k]]] = 1'b1;
        need = must;
        foreach (main_map[r]) begin
          if (popcount(main_map[r]) <= C && ((main_map[r] & ~out) != '0)) need++;
        end
        good = 0;
        for (int k = 0; k < R; k++) if ((spare_map[k] & ~out) == '0) good++;
        if (need <= good) return 1;
        // next combination
        begin
          int k;
          k = size - 1;
          while (k >= 0 && pick[k] == n - size + k) k--;
          if (k < 0) break;
          pick[k]++;
          for (int j = k + 1; j < size; j++) pick[j] = pick[j-1] + 1;
        end
      end
    end
    return 0;
  endfunction

  // RUNS
  // A broken design can make every map wait for its allocation watchdog, so the bench stops once
  // one shape has collected ten errors.
  localparam int unsigned ErrorLimit = 10;

  function automatic void error(input string what);
    errors++;
    $display("ERROR %s: %s", NAME, what);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_amb_bira: %0d errors in %s, stopped", errors, NAME);
      $finish;
    end
  endfunction

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Sends the stream with its gaps (0 is back to back), analyses in the cycle after the last
  // fail and waits for the result, checking busy on the way
  task automatic run_stream();
    int waited;
    bit with_last;
    with_last = rnd(4) == 0;
    @(negedge clk);
    foreach (stream_addr[n]) begin
      fail_valid = 1'b1;
      fail_addr  = MAX_RAW_ADDR_W'(stream_addr[n]);
      fail_bits  = stream_bits[n];
      // Sometimes analyse comes with the last fail, as the collar may raise it
      if (with_last && n + 1 == stream_addr.size()) break;
      @(negedge clk);
      if (stream_gap[n] > 0) begin
        fail_valid = 1'b0;
        fail_bits  = '0;
        repeat (stream_gap[n]) @(negedge clk);
      end
    end
    if (!with_last) begin
      fail_valid = 1'b0;
      fail_bits  = '0;
    end
    analyse = 1'b1;
    @(negedge clk);
    analyse = 1'b0;
    fail_valid = 1'b0;
    fail_bits = '0;
    waited = 1;
    while (!result_valid && waited <= 100000) begin
      if (!busy) error("busy low before the result");
      @(negedge clk);
      waited++;
    end
    if (!result_valid) error("no result");
    if (busy) error("busy with the result");
    if (waited > allocation_max) allocation_max = waited;
    if (RowCol && waited > AllocBound) error($sformatf("allocation took %0d cycles", waited));
  endtask

  // Checks one result against the map and returns the exhaustive verdict (-1 unknown)
  function automatic int check_result(input string tag);
    string why;
    int verdict;
    if (SHAPE.bira == BIRA_NONE) begin
      verdict = (word_map.size() == 0);
      if (repairable != (word_map.size() == 0)) error({tag, ": NONE verdict"});
      if (result != '0 || overflow) error({tag, ": NONE result not empty"});
      return verdict;
    end
    if (SHAPE.bira == BIRA_WORD) begin
      verdict = (word_order.size() <= S);
      if (repairable != (word_order.size() <= S)) error({tag, ": WORD verdict"});
      if (overflow != (word_order.size() > S)) error({tag, ": WORD overflow"});
      if (repairable) begin
        for (int k = 0; k < MAX_SPARE_WORDS; k++) begin
          if (k < word_order.size()) begin
            if (!result.word_valid[k] || int'(result.word[k]) != word_order[k]) begin
              error($sformatf(
                    "%s: word entry %0d holds %0d, expected %0d",
                    tag,
                    k,
                    result.word[k],
                    word_order[k]
                    ));
            end
          end else if (result.word_valid[k]) begin
            error($sformatf("%s: extra word entry %0d", tag, k));
          end
        end
        if (result.row_valid != '0 || result.col_valid != '0)
          error({tag, ": WORD rows or columns"});
      end else if (result != '0) begin
        error({tag, ": result not empty"});
      end
      return verdict;
    end
    verdict = exhaustive();
    if (repairable) begin
      why = check_cover(result);
      if (why != "") error({tag, ": claimed repair fails the cell check: ", why});
      if (verdict == 0) error({tag, ": repair claimed on a map the exhaustive check rejects"});
      if (overflow) error({tag, ": overflow with a repair"});
    end else if (result != '0) begin
      error({tag, ": result not empty"});
    end
    return verdict;
  endfunction

  // DIRECTED CASES
  localparam int Directed = 18;

  string case_tag;
  int case_want;  // expected verdict, -1 where only the exhaustive check decides
  int rows_a;
  int rows_b;

  function automatic bit has_row(input int row);
    for (int k = 0; k < R; k++) if (result.row_valid[k] && int'(result.row[k]) == row) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit has_col(input int io);
    for (int k = 0; k < C; k++) if (result.col_valid[k] && int'(result.col[k]) == io) return 1'b1;
    return 1'b0;
  endfunction

  // Builds directed case id, or returns 0 when it does not fit the shape
  function automatic bit build_directed(input int id);
    bit word_scheme;
    bit none_scheme;
    word_scheme = SHAPE.bira == BIRA_WORD;
    none_scheme = SHAPE.bira == BIRA_NONE;
    map_clear();
    case_want = -1;
    case (id)
      0: begin
        if (!none_scheme) return 1'b0;
        case_tag  = "NONE without fails";
        case_want = 1;
      end
      1: begin
        if (!none_scheme) return 1'b0;
        case_tag = "NONE with a fail";
        stream_push(5, one_bit(3), 0);
        case_want = 0;
      end
      2, 3: begin
        if (!word_scheme) return 1'b0;
        case_tag = (id == 2) ? "WORD 8 distinct words" : "WORD 9 distinct words";
        for (int k = 0; k < 8; k++) begin
          stream_push((k * 37 + 11) % Depth, one_bit(k % W), 0);
          stream_push((k * 37 + 11) % Depth, one_bit((k + 1) % W), k % 2);
        end
        if (id == 3) stream_push(Depth - 1, one_bit(0), 0);
        case_want = (id == 2);
      end
      4: begin
        if (!word_scheme) return 1'b0;
        case_tag  = "WORD clear between runs";
        case_want = 1;
      end
      5: begin
        if (word_scheme || none_scheme || R < 1) return 1'b0;
        case_tag = (R >= 2) ? "DR-05 good spare row used" : "DR-05 no good spare row left";
        for (int i = 0; i <= C; i++) main_cell(rows_a, i * 2);
        for (int i = 0; i <= C; i++) spare_cell(0, i + 1);
        build_stream(1'b1, 1);
        case_want = (R >= 2);
      end
      6, 7: begin
        if (word_scheme || none_scheme || R != 1 || C != 1) return 1'b0;
        case_tag = (id == 6) ? "DR-12 map P" : "DR-12 map Q";
        main_cell(10, (id == 6) ? 3 : 5);
        main_cell(20, (id == 6) ? 5 : 3);
        build_stream(1'b0, 0);
        case_want = 1;
      end
      8: begin
        if (word_scheme || none_scheme || R < 1 || C < 1) return 1'b0;
        case_tag = "DR-14 word line and a bad data IO";
        word_line(rows_a);
        for (int r = 0; r < R + 3; r++) main_cell(rows_b + 5 * r, 6);
        build_stream(1'b1, 0);
        case_want = 1;
      end
      9: begin
        if (word_scheme || none_scheme || R < 1) return 1'b0;
        case_tag = "must-repair row";
        for (int i = 0; i <= C; i++) main_cell(rows_b, 3 * i + 1);
        build_stream(1'b0, 1);
        case_want = 1;
      end
      10: begin
        if (word_scheme || none_scheme || C < 1) return 1'b0;
        case_tag = "must-repair column past the table size";
        for (int r = 0; r < Rows && r < 4 * Entries + 8; r++) main_cell(r, 2);
        build_stream(1'b1, 0);
        case_want = 1;
      end
      11: begin
        if (word_scheme || none_scheme || R < 1) return 1'b0;
        case_tag = "table overflow";
        for (int r = 0; r <= Entries; r++) main_cell(2 * r + 1, r % W);
        build_stream(1'b0, 1);
        case_want = 0;
      end
      12: begin
        if (word_scheme || none_scheme || R < 1 || C < 2) return 1'b0;
        case_tag = "spare IO faulty in an unreplaced row";
        main_cell(rows_a, W);
        for (int r = 0; r <= R; r++) main_cell(rows_b + r, 4);
        build_stream(1'b0, 1);
        case_want = 1;
      end
      13: begin
        if (word_scheme || none_scheme || R < 1 || C < 2) return 1'b0;
        case_tag = "back-to-back fails of one row";
        for (int i = 0; i <= C; i++) stream_push(main_addr(rows_a, 0), one_bit(i + 1), 0);
        stream_push(main_addr(rows_a, 0), one_bit(W - 1), 0);
        for (int k = 0; k < 3; k++) stream_push(main_addr(rows_b, Mux - 1), one_bit(7), 0);
        stream_push(main_addr(rows_b + 2, 0), one_bit(7), 0);
        case_want = 1;
      end
      14: begin
        if (word_scheme || none_scheme) return 1'b0;
        case_tag = "clear between runs, first";
        for (int r = 0; r <= Entries; r++) main_cell(2 * r + 1, r % W);
        build_stream(1'b0, 0);
      end
      15: begin
        if (word_scheme || none_scheme) return 1'b0;
        case_tag = "clear between runs, second";
        main_cell(3, 1);
        build_stream(1'b0, 0);
        case_want = (R + C) > 0;
      end
      16: begin
        if (word_scheme || none_scheme || R != 1 || C < 1) return 1'b0;
        case_tag = "spare row bound with its faulty IO taken out";
        for (int i = 0; i <= C; i++) main_cell(rows_b, 2 * i);
        spare_cell(0, 3);
        build_stream(1'b0, 1);
        case_want = 1;
      end
      17: begin
        if (word_scheme || none_scheme || R < 3 || C < 2 || IoW <= 9) return 1'b0;
        case_tag = "row of two faults and an IO of three rows";
        main_cell(rows_a, 1);
        main_cell(rows_a, 2);
        for (int r = 1; r <= 3; r++) main_cell(rows_a + 4 * r, 9);
        build_stream(1'b0, 1);
        case_want = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Checks a directed case beyond the verdict
  function automatic void check_directed(input int id);
    if (case_want >= 0 && int'(repairable) != case_want) begin
      error($sformatf("%s: repairable %0d, expected %0d", case_tag, repairable, case_want));
      return;
    end
    case (id)
      3: if (!overflow) error("WORD 9 words: no overflow");
      5:
      if (R >= 2 && (result.row_valid[0] || !result.row_valid[1] || int'(result.row[1]) != rows_a))
        error("DR-05: row not on spare row 1, the cleanest one");
      8: if (!has_row(rows_a) || !has_col(6)) error("DR-14: the row and IO 6 not both replaced");
      9: if (!has_row(rows_b)) error("must-repair row not replaced");
      10: if (!has_col(2) || overflow) error("must-repair column: IO 2 not replaced, or overflow");
      11: if (!overflow) error("table overflow not flagged");
      // The single fault on spare IO W goes to a spare row, because at least as many spare rows
      // as column entries are left under ESP, and RM takes the row on a tie.
      12: begin
        if (!(result.col_valid[0] && result.col[0] == 4 && !result.col_valid[1] && has_row(rows_a)))
          error("IO 4 alone in the column entries and the row with spare IO W replaced expected");
      end
      13: begin
        if (peek_fill != ((R >= 2) ? 3 : 2))
          error($sformatf("forwarding: %0d table rows", peek_fill));
        if (!peek_first_reserved) error("forwarding: row not reserved");
        if (R >= 2 && peek_io7_reserved) error("forwarding: IO 7 counted twice");
      end
      16: begin
        if (!(result.row_valid[0] && int'(result.row[0]) == rows_b && result.col_valid[0] &&
              result.col[0] == 3 && (C < 2 || !result.col_valid[1])))
          error("spare row 0 for the row and IO 3 alone in the column entries expected");
      end
      // ESP takes the row of two faults, then the IO of three rows; RM takes the IO first.
      17: begin
        if (!(result.row_valid[0] && int'(result.row[0]) == rows_a && result.row_valid[3:1] == '0
              && result.col_valid[0] && result.col[0] == 9 && !result.col_valid[1]))
          error("spare row 0 for the row of two faults and IO 9 alone expected");
      end
      default: ;
    endcase
    $display("pass %s: %s", NAME, case_tag);
  endfunction

  // RANDOM MAPS
  function automatic int pick_row(input int pool[8]);
    if (rnd(2) == 0) return pool[rnd(8)];
    return int'(rnd(Rows));
  endfunction

  function automatic int pick_io(input int pool[4]);
    if (rnd(3) == 0) return pool[rnd(4)];
    return int'(rnd(IoW));
  endfunction

  // Cells, bit lines, word lines, spare row and spare IO cells and 2x2 clusters
  function automatic void build_random();
    int pool_rows[8];
    int pool_ios [4];
    int events;
    map_clear();
    if (SHAPE.bira == BIRA_WORD || SHAPE.bira == BIRA_NONE) begin
      events = int'(rnd(11));
      for (int e = 0; e < events; e++) add_cell_word(int'(rnd(Depth)), one_bit(int'(rnd(IoW))));
    end else begin
      for (int k = 0; k < 8; k++) pool_rows[k] = int'(rnd(Rows));
      for (int k = 0; k < 4; k++) pool_ios[k] = int'(rnd(IoW));
      events = 1 + int'(rnd(R + C + 3));
      for (int e = 0; e < events; e++) begin
        int kind;
        int row;
        int io;
        int count;
        kind = int'(rnd(100));
        row  = pick_row(pool_rows);
        io   = pick_io(pool_ios);
        if (kind < 45) begin
          main_cell(row, io);
        end else if (kind < 60) begin
          count = 2 + int'(rnd(R + 2));
          for (int j = 0; j < count; j++) main_cell(pick_row(pool_rows), io);
        end else if (kind < 68) begin
          word_line(row);
        end else if (kind < 76 && R > 0) begin
          spare_cell(int'(rnd(R)), io);
        end else if (kind < 86 && C > 0) begin
          main_cell(row, W + int'(rnd(C)));
        end else if (kind < 94) begin
          main_cell(row, io);
          main_cell(row, (io + 1) % IoW);
          main_cell((row + 1) % Rows, io);
          main_cell((row + 1) % Rows, (io + 1) % IoW);
        end else if (Rows * Mux <= 2048) begin
          for (int r = 0; r < Rows; r++) main_cell(r, io);
        end else begin
          main_cell(row, io);
        end
      end
    end
    build_stream(rnd(2) == 0, int'(rnd(3)));
    if (rnd(4) == 0) foreach (stream_gap[n]) stream_gap[n] = 0;
  endfunction

  // Prints a map that the exhaustive check repairs and the analysis does not
  function automatic void dump_map();
    string line;
    line = $sformatf("miss %s overflow %0d:", NAME, overflow);
    foreach (main_map[r]) line = {line, $sformatf(" r%0d=%h", r, main_map[r][IoW-1:0])};
    for (int k = 0; k < R; k++)
    if (spare_map[k] != '0) line = {line, $sformatf(" s%0d=%h", k, spare_map[k][IoW-1:0])};
    $display("%s", line);
  endfunction

  function automatic void tally(input int verdict);
    if (verdict < 0) unknown++;
    if (verdict == 1) exhaustive_repairable++;
    if (repairable) repaired++;
    else refused++;
    if (verdict == 1 && !repairable) begin
      misses++;
      if ($test$plusargs("bira_dump_misses")) dump_map();
    end
  endfunction

  // SEQUENCE
  initial begin
    int verdict;
    finished = 1'b0;
    errors = 0;
    clear = 1'b0;
    fail_valid = 1'b0;
    fail_addr = '0;
    fail_bits = '0;
    analyse = 1'b0;
    allocation_max = 0;
    misses = 0;
    repaired = 0;
    refused = 0;
    exhaustive_repairable = 0;
    unknown = 0;
    rows_a = Rows / 3;
    rows_b = Rows / 3 + 7;
    rng_state = SEED * 32'h9E37_79B9 + 32'h1234_5677;
    wait (rst_n);
    repeat (3) @(negedge clk);
    for (int id = 0; id < Directed + int'(MAPS); id++) begin
      if (id < Directed) begin
        if (!DIRECTED || !build_directed(id)) continue;
      end else begin
        build_random();
        case_tag = $sformatf("map %0d", id - Directed);
      end
      pulse_clear();
      if (result_valid) error({case_tag, ": result still valid after clear"});
      run_stream();
      verdict = check_result(case_tag);
      if (id < Directed) check_directed(id);
      else tally(verdict);
    end
    $display(
        "%s: %0d maps, %0d repaired, %0d refused, %0d exhaustive-repairable, %0d missed, %0d unknown, allocation max %0d cycles (bound %0d)",
        NAME, MAPS, repaired, refused, exhaustive_repairable, misses, unknown, allocation_max,
        AllocBound);
    finished = 1'b1;
  end

endmodule
