// Configuration, link, port and register definitions shared by every unit.
package amb_pkg;

  // LIMITS
  localparam int unsigned MAX_COLLARS = 64;
  localparam int unsigned MAX_SLOTS = 8;
  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned MAX_WORD_ADDR_W = 16;  // functional word address
  localparam int unsigned MAX_RAW_ADDR_W = 17;  // main rows plus spare rows
  localparam int unsigned MAX_DATA_W = 144;
  localparam int unsigned MAX_SPARE_ROWS = 4;
  localparam int unsigned MAX_SPARE_COLS = 4;
  localparam int unsigned MAX_SPARE_WORDS = 8;
  localparam int unsigned MAX_IO_W = MAX_DATA_W + MAX_SPARE_COLS;
  localparam int unsigned MAX_BE_W = (MAX_DATA_W + 7) / 8;
  localparam int unsigned MAX_MUX = 8;
  localparam int unsigned MAX_ROW_W = 16;
  localparam int unsigned SPARE_ADDR_W = 5;  // spare-row macro word address, R x mux <= 32
  localparam int unsigned COLLAR_ID_W = 6;
  localparam int unsigned GROUP_ID_W = 3;
  localparam int unsigned SLOT_ID_W = 3;

  // FAIL COUNTERS
  localparam int unsigned COLLAR_REG_W = 8;  // collar register index over the link
  localparam int unsigned COUNT_REG_BASE = 64;  // count word r is collar register 64 + r
  localparam int unsigned COUNT_ROWS = 8;  // failing rows tracked per collar
  localparam int unsigned COUNT_W = 8;  // saturating per-IO and per-row counts
  localparam int unsigned COUNT_UNTRACKED_W = 16;
  localparam int unsigned COUNT_ROW_WORD = 8;  // count words 8 to 15, one per tracked row
  localparam int unsigned COUNT_IO_WORD = 16;  // count words 16 to 52, four IOs each

  // PROGRAMS
  localparam int unsigned PROG_ELEMS = 32;
  localparam int unsigned ELEM_OPS = 8;
  localparam int unsigned ELEM_IDX_W = 5;
  localparam int unsigned OP_IDX_W = 3;
  localparam int unsigned STORE_ELEMS = 64;  // loadable store entries
  localparam int unsigned STORE_IDX_W = 6;
  localparam int unsigned USER_PROGS = 4;
  localparam int unsigned PROG_ID_W = 4;
  localparam int unsigned HAMMER_W = 16;
  localparam int unsigned PAUSE_W = 24;
  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned BUDGET_W = 16;

  // Program identifiers
  localparam logic [PROG_ID_W-1:0] PROG_MARCH_CM = 4'd0;
  localparam logic [PROG_ID_W-1:0] PROG_MARCH_CP = 4'd1;
  localparam logic [PROG_ID_W-1:0] PROG_CHECKER = 4'd2;
  localparam logic [PROG_ID_W-1:0] PROG_USER0 = 4'd8;  // user programs 8 to 11

  // SHAPES AND CONFIGURATION
  typedef enum logic {
    PORT_SP   = 1'b0,
    PORT_1R1W = 1'b1
  } amb_port_e;

  // SECDED over lanes of 16, 32, 64 or 128 data bits
  typedef enum logic [2:0] {
    ECC_NONE = 3'd0,
    ECC_D16  = 3'd1,
    ECC_D32  = 3'd2,
    ECC_D64  = 3'd3,
    ECC_D128 = 3'd4
  } amb_ecc_e;

  typedef enum logic [1:0] {
    BIRA_NONE = 2'd0,
    BIRA_ESP  = 2'd1,
    BIRA_RM   = 2'd2,
    BIRA_WORD = 2'd3
  } amb_bira_e;

  // Physical row bit i is logical row bit row_perm[i], inverted where row_invert[i] is set.
  // Only the low scramble_bits bits take part, and 2**scramble_bits must divide the row count.
  typedef struct packed {
    logic [16:0] words;                  // 64 to 65536
    logic [7:0] data_bits;               // 8 to 144
    amb_port_e port;
    logic [3:0] mux;                     // 1, 2, 4 or 8
    logic [1:0] read_lat;                // 1 or 2
    logic [2:0] spare_rows;              // 0 to 4
    logic [2:0] spare_cols;              // 0 to 4
    logic [3:0] spare_words;             // 0 or 8
    amb_bira_e bira;
    logic [4:0] scramble_bits;
    logic [MAX_ROW_W-1:0][3:0] row_perm;
    logic [MAX_ROW_W-1:0] row_invert;
    logic [GROUP_ID_W-1:0] group;        // default group
    logic whole_word;                    // macro without write mask, every write is a whole word
    amb_ecc_e ecc;                       // data_bits is then lanes x (d + k) stored bits
  } amb_shape_t;

  typedef struct packed {
    logic [6:0] num_collars;             // 1 to 64
    logic [3:0] num_slots;               // 1 to 8
    logic [3:0] num_groups;              // 1 to 8
    logic [2:0] link_stages;             // 1 to 4
    logic [7:0] fifo_depth;              // power of two, 4 to 128
    logic [BUDGET_W-1:0] toggle_budget;  // reset value of TOGGLE_BUDGET
    logic [31:0] idcode;
    amb_shape_t [MAX_COLLARS-1:0] shape;
  } amb_cfg_t;

  // SHAPE HELPERS
  // Elaboration-time helpers read only the fields they need.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned clog2u(input int unsigned value);
    int unsigned width = 0;
    while ((64'd1 << width) < 64'(value)) width++;
    return width;
  endfunction

  function automatic int unsigned shape_rows(input amb_shape_t s);
    return int'(s.words) / int'(s.mux);
  endfunction

  function automatic int unsigned shape_io_w(input amb_shape_t s);
    return int'(s.data_bits) + int'(s.spare_cols);
  endfunction

  function automatic int unsigned shape_raw_words(input amb_shape_t s);
    return int'(s.words) + int'(s.spare_rows) * int'(s.mux);
  endfunction

  function automatic int unsigned shape_addr_w(input amb_shape_t s);
    return clog2u(int'(s.words));
  endfunction

  function automatic int unsigned shape_raw_addr_w(input amb_shape_t s);
    return clog2u(shape_raw_words(s));
  endfunction

  function automatic int unsigned shape_be_w(input amb_shape_t s);
    return (int'(s.data_bits) + 7) / 8;
  endfunction

  // ECC lane geometry: d data bits and k check bits per lane, stored as {check, data}
  function automatic int unsigned ecc_data_w(input amb_ecc_e e);
    case (e)
      ECC_D16: return 16;
      ECC_D32: return 32;
      ECC_D64: return 64;
      ECC_D128: return 128;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned ecc_check_w(input amb_ecc_e e);
    case (e)
      ECC_D16: return 6;
      ECC_D32: return 7;
      ECC_D64: return 8;
      ECC_D128: return 9;
      default: return 0;
    endcase
  endfunction

  function automatic bit shape_has_ecc(input amb_shape_t s);
    return s.ecc != ECC_NONE;
  endfunction

  // Stored bits of one lane
  function automatic int unsigned shape_lane_w(input amb_shape_t s);
    return ecc_data_w(s.ecc) + ecc_check_w(s.ecc);
  endfunction

  function automatic int unsigned shape_lanes(input amb_shape_t s);
    return shape_has_ecc(s) ? int'(s.data_bits) / shape_lane_w(s) : 1;
  endfunction

  // Data bits seen at the functional port
  function automatic int unsigned shape_func_w(input amb_shape_t s);
    return shape_has_ecc(s) ? shape_lanes(s) * ecc_data_w(s.ecc) : int'(s.data_bits);
  endfunction

  function automatic int unsigned shape_func_be_w(input amb_shape_t s);
    return (shape_func_w(s) + 7) / 8;
  endfunction

  // Write granule in stored bits: a byte, or a whole lane on an ECC shape
  function automatic int unsigned shape_gran_w(input amb_shape_t s);
    return shape_has_ecc(s) ? shape_lane_w(s) : 8;
  endfunction

  function automatic int unsigned shape_grans(input amb_shape_t s);
    return shape_has_ecc(s) ? shape_lanes(s) : shape_be_w(s);
  endfunction

  // Cycles from a functional read's acceptance to its data
  function automatic int unsigned shape_func_lat(input amb_shape_t s);
    return int'(s.read_lat) + (shape_has_ecc(s) ? 1 : 0);
  endfunction

  function automatic logic shape_ecc_ok(input amb_shape_t s);
    if (s.ecc == ECC_NONE) return 1'b1;
    if (int'(s.ecc) > int'(ECC_D128)) return 1'b0;
    return (shape_lanes(s) >= 1) && (shape_lanes(s) * shape_lane_w(s) == int'(s.data_bits));
  endfunction

  function automatic amb_shape_t make_shape(
      input int unsigned words, input int unsigned data_bits, input amb_port_e port,
      input int unsigned mux, input int unsigned read_lat, input int unsigned spare_rows,
      input int unsigned spare_cols, input int unsigned spare_words, input amb_bira_e bira,
      input int unsigned group);
    amb_shape_t s;
    s = '0;
    s.words = 17'(words);
    s.data_bits = 8'(data_bits);
    s.port = port;
    s.mux = 4'(mux);
    s.read_lat = 2'(read_lat);
    s.spare_rows = 3'(spare_rows);
    s.spare_cols = 3'(spare_cols);
    s.spare_words = 4'(spare_words);
    s.bira = bira;
    s.scramble_bits = '0;
    for (int i = 0; i < MAX_ROW_W; i++) s.row_perm[i] = 4'(i);
    s.row_invert = '0;
    s.group = GROUP_ID_W'(group);
    s.whole_word = 1'b0;
    s.ecc = ECC_NONE;
    return s;
  endfunction

  function automatic amb_shape_t with_ecc(input amb_shape_t s, input amb_ecc_e ecc);
    amb_shape_t r;
    r = s;
    r.ecc = ecc;
    return r;
  endfunction

  function automatic amb_shape_t with_whole_word(input amb_shape_t s);
    amb_shape_t r;
    r = s;
    r.whole_word = 1'b1;
    return r;
  endfunction

  function automatic amb_shape_t with_scramble(input amb_shape_t s, input int unsigned bits,
                                               input logic [63:0] perm,
                                               input logic [15:0] invert);
    amb_shape_t r;
    r = s;
    r.scramble_bits = 5'(bits);
    for (int i = 0; i < MAX_ROW_W; i++) r.row_perm[i] = perm[4*i+:4];
    r.row_invert = invert;
    return r;
  endfunction

  function automatic logic shape_ok(input amb_shape_t s);
    int unsigned rows;
    logic ok;
    rows = shape_rows(s);
    ok = (s.words >= 64) && (s.words <= 65536) && (s.data_bits >= 8) && (s.data_bits <= 144);
    ok &= (s.mux == 1) || (s.mux == 2) || (s.mux == 4) || (s.mux == 8);
    ok &= (int'(s.words) % int'(s.mux)) == 0;
    ok &= (s.read_lat == 1) || (s.read_lat == 2);
    ok &= (s.spare_rows <= 4) && (s.spare_cols <= 4);
    ok &= (s.spare_words == 0) || (s.spare_words == 8);
    ok &= (int'(s.spare_rows) * int'(s.mux)) <= 32;
    ok &= (rows % (1 << s.scramble_bits)) == 0;
    for (int i = 0; i < int'(s.scramble_bits); i++) ok &= int'(s.row_perm[i]) < int'(s.scramble_bits);
    ok &= shape_ecc_ok(s);
    return ok;
  endfunction

  // BUILDS
  localparam int unsigned BUILD_DEFAULT = 0;
  localparam int unsigned BUILD_MIN = 1;
  localparam int unsigned BUILD_MAX = 2;
  localparam int unsigned BUILD_SPARE = 3;
  localparam int unsigned BUILD_WIDE = 4;  // 64 collars
  localparam int unsigned BUILD_LAYOUT = 5;  // collars on the ASAP7 platform macros
  localparam int unsigned BUILD_ECC = 6;  // ECC lane widths and lane counts

  // A whole configuration is over 8,192 bits, so its clear trips the replication check.
  /* verilator lint_off WIDTHCONCAT */
  function automatic amb_cfg_t cfg_base(input int unsigned collars);
    amb_cfg_t c;
    c = '0;
    c.num_collars = 7'(collars);
    c.num_slots = 4'd4;
    c.num_groups = 4'd8;
    c.link_stages = 3'd1;
    c.fifo_depth = 8'd64;
    c.idcode = 32'h1A3B_1001;
    return c;
  endfunction
  /* verilator lint_on WIDTHCONCAT */

  function automatic amb_cfg_t cfg_default();
    amb_cfg_t c;
    c = cfg_base(16);
    c.shape[0] = make_shape(4096, 72, PORT_SP, 8, 2, 4, 4, 0, BIRA_RM, 0);
    c.shape[1] = make_shape(4096, 72, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0);
    c.shape[2] = make_shape(3072, 64, PORT_SP, 8, 2, 2, 2, 0, BIRA_ESP, 1);
    c.shape[3] = make_shape(2048, 64, PORT_1R1W, 4, 1, 2, 2, 0, BIRA_ESP, 1);
    c.shape[4] = make_shape(2048, 39, PORT_SP, 4, 1, 2, 1, 0, BIRA_RM, 2);
    c.shape[5] = make_shape(1536, 32, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 2);
    c.shape[6] = make_shape(1024, 72, PORT_SP, 4, 2, 2, 2, 0, BIRA_RM, 3);
    c.shape[7] = make_shape(1024, 39, PORT_1R1W, 4, 1, 1, 1, 0, BIRA_ESP, 3);
    c.shape[8] = make_shape(512, 64, PORT_SP, 4, 1, 1, 1, 0, BIRA_ESP, 4);
    c.shape[9] = make_shape(640, 32, PORT_SP, 2, 1, 0, 0, 8, BIRA_WORD, 4);
    c.shape[10] = make_shape(256, 32, PORT_SP, 2, 1, 0, 2, 0, BIRA_ESP, 5);
    c.shape[11] = make_shape(256, 64, PORT_1R1W, 2, 1, 0, 0, 8, BIRA_WORD, 5);
    c.shape[12] = make_shape(128, 64, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 6);
    c.shape[13] = make_shape(128, 32, PORT_SP, 1, 1, 0, 0, 8, BIRA_WORD, 6);
    c.shape[14] = make_shape(64, 32, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 7);
    c.shape[15] = make_shape(64, 32, PORT_1R1W, 1, 2, 0, 0, 8, BIRA_WORD, 7);
    // Row scramble on two collars: swap row bits 0 and 1, invert row bit 2
    c.shape[6] = with_scramble(c.shape[6], 4, 64'h3201, 16'h0004);
    c.shape[10] = with_scramble(c.shape[10], 3, 64'h201, 16'h0001);
    // SECDED on the 72- and 39-bit macros
    c.shape[0] = with_ecc(c.shape[0], ECC_D64);
    c.shape[1] = with_ecc(c.shape[1], ECC_D64);
    c.shape[4] = with_ecc(c.shape[4], ECC_D32);
    c.shape[6] = with_ecc(c.shape[6], ECC_D64);
    c.shape[7] = with_ecc(c.shape[7], ECC_D32);
    c.toggle_budget = 16'd512;
    return c;
  endfunction

  function automatic amb_cfg_t cfg_min();
    amb_cfg_t c;
    c = cfg_base(1);
    c.num_slots = 4'd1;
    c.num_groups = 4'd1;
    c.shape[0] = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
    c.toggle_budget = 16'd8;
    return c;
  endfunction

  function automatic amb_cfg_t cfg_max();
    amb_cfg_t c;
    c = cfg_base(1);
    c.num_slots = 4'd1;
    c.num_groups = 4'd1;
    c.link_stages = 3'd2;
    c.shape[0] = make_shape(65536, 144, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0);
    c.toggle_budget = 16'd148;
    return c;
  endfunction

  // Spare sweep: every spare row and column count from 0 to 4, both BIRA schemes
  function automatic amb_cfg_t cfg_spare();
    amb_cfg_t c;
    c = cfg_base(8);
    c.num_groups = 4'd4;
    c.shape[0] = make_shape(256, 16, PORT_SP, 4, 1, 0, 1, 0, BIRA_ESP, 0);
    c.shape[1] = make_shape(256, 16, PORT_SP, 4, 1, 1, 0, 0, BIRA_RM, 0);
    c.shape[2] = make_shape(512, 24, PORT_1R1W, 2, 2, 2, 2, 0, BIRA_ESP, 1);
    c.shape[3] = make_shape(512, 24, PORT_SP, 2, 1, 3, 3, 0, BIRA_RM, 1);
    c.shape[4] = make_shape(1024, 8, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 2);
    c.shape[5] = make_shape(1024, 40, PORT_SP, 4, 1, 4, 0, 0, BIRA_RM, 2);
    c.shape[6] = make_shape(320, 20, PORT_SP, 2, 1, 0, 4, 0, BIRA_ESP, 3);
    c.shape[7] = make_shape(192, 16, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 3);
    c.toggle_budget = 16'd96;
    return c;
  endfunction

  // 64 collars of small shapes cycling through port kinds, latencies and mux factors
  function automatic amb_cfg_t cfg_wide();
    amb_cfg_t c;
    int unsigned words;
    int unsigned bits;
    int unsigned mux;
    c = cfg_base(64);
    for (int i = 0; i < 64; i++) begin
      words = 64 << (i % 3);
      bits = 8 + 8 * (i % 4);
      mux = 1 << (i % 3);
      c.shape[i] = make_shape(words, bits, (i % 5 == 4) ? PORT_1R1W : PORT_SP, mux, 1 + (i % 2),
                              (i % 3 == 2) ? 1 : 0, (i % 4 == 1) ? 1 : 0, 0,
                              ((i % 3 == 2) || (i % 4 == 1)) ? BIRA_ESP : BIRA_NONE, i % 8);
    end
    c.toggle_budget = 16'd256;
    return c;
  endfunction

  // ECC sweep: two 64-bit lanes, 16-bit lanes on 1R1W and whole-word SP, one 128-bit lane
  function automatic amb_cfg_t cfg_ecc();
    amb_cfg_t c;
    c = cfg_base(4);
    c.num_slots = 4'd2;
    c.num_groups = 4'd4;
    c.shape[0] = with_ecc(make_shape(256, 144, PORT_SP, 4, 2, 1, 1, 0, BIRA_ESP, 0), ECC_D64);
    c.shape[1] = with_ecc(make_shape(128, 22, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 1), ECC_D16);
    c.shape[2] = with_ecc(make_shape(512, 137, PORT_SP, 4, 1, 1, 2, 0, BIRA_RM, 2), ECC_D128);
    c.shape[3] = with_ecc(with_whole_word(make_shape(64, 44, PORT_SP, 1, 2, 0, 0, 0, BIRA_NONE, 3)),
                          ECC_D16);
    c.toggle_budget = 16'd512;
    return c;
  endfunction

  // Layout build: each shape matches platform macros (see amb_pnr_macros). Collar 0 is a
  // fakeram7_256x34 with spare rows in a fakeram_32x46, collar 1 a fakeregfile_64x64, collar 2
  // a fakeram_512x8 with a registered read and collar 3 a fakeram_64x22 holding one 16-bit ECC
  // lane. The fakeram macros have no write mask.
  function automatic amb_cfg_t cfg_layout();
    amb_cfg_t c;
    c = cfg_base(4);
    c.num_slots = 4'd1;
    c.num_groups = 4'd1;
    c.shape[0] = with_whole_word(make_shape(256, 32, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0));
    c.shape[1] = make_shape(64, 64, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0);
    c.shape[2] = with_whole_word(make_shape(512, 8, PORT_SP, 4, 2, 0, 0, 8, BIRA_WORD, 0));
    c.shape[3] = with_ecc(with_whole_word(make_shape(64, 22, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)),
                          ECC_D16);
    c.toggle_budget = 16'd128;
    return c;
  endfunction

  function automatic amb_cfg_t amb_build(input int unsigned build);
    amb_cfg_t c;
    case (build)
      BUILD_LAYOUT: c = cfg_layout();
      BUILD_MIN: c = cfg_min();
      BUILD_MAX: c = cfg_max();
      BUILD_SPARE: c = cfg_spare();
      BUILD_WIDE: c = cfg_wide();
      BUILD_ECC: c = cfg_ecc();
      default: c = cfg_default();
    endcase
    return c;
  endfunction

  function automatic logic cfg_ok(input amb_cfg_t c);
    logic ok;
    ok = (c.num_collars >= 1) && (c.num_collars <= 64);
    ok &= (c.num_slots >= 1) && (c.num_slots <= 8);
    ok &= (c.num_groups >= 1) && (c.num_groups <= 8);
    ok &= (c.link_stages >= 1) && (c.link_stages <= 4);
    for (int i = 0; i < int'(c.num_collars); i++) begin
      ok &= shape_ok(c.shape[i]);
      ok &= int'(c.shape[i].group) < int'(c.num_groups);
    end
    return ok;
  endfunction

  // Widest macro of a build, for port sizing
  function automatic int unsigned cfg_max_io_w(input amb_cfg_t c);
    int unsigned w = 0;
    for (int i = 0; i < int'(c.num_collars); i++)
      if (shape_io_w(c.shape[i]) > w) w = shape_io_w(c.shape[i]);
    return w;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FUNCTIONAL AND MACRO PORTS
  // An SP port never raises rd_valid and wr_valid together.
  typedef struct packed {
    logic rd_valid;
    logic [MAX_WORD_ADDR_W-1:0] rd_addr;
    logic wr_valid;
    logic [MAX_WORD_ADDR_W-1:0] wr_addr;
    logic [MAX_DATA_W-1:0] wr_data;
    logic [MAX_BE_W-1:0] wr_be;
  } amb_func_req_t;

  // rd_valid marks rd_data, read_lat cycles after the read was accepted (read_lat + 1 on an ECC
  // shape). The two flags come with rd_valid and are 0 on a shape without ECC.
  typedef struct packed {
    logic rd_ready;
    logic wr_ready;
    logic rd_valid;
    logic rd_corrected;  // some lane had a single-bit error, corrected
    logic rd_uncorrectable;  // some lane had an uncorrectable error, its data as stored
    logic [MAX_DATA_W-1:0] rd_data;
  } amb_func_rsp_t;

  // Physical word address {row, mux select}. An SP macro takes rd_addr when rd_en, wr_addr when wr_en.
  typedef struct packed {
    logic rd_en;
    logic [MAX_WORD_ADDR_W-1:0] rd_addr;
    logic wr_en;
    logic [MAX_WORD_ADDR_W-1:0] wr_addr;
    logic [MAX_IO_W-1:0] wr_data;
    logic [MAX_IO_W-1:0] wr_mask;
  } amb_mem_req_t;

  typedef struct packed {logic [MAX_IO_W-1:0] rd_data;} amb_mem_rsp_t;

  // ELEMENT DESCRIPTOR
  typedef enum logic [1:0] {
    ORDER_UP     = 2'd0,
    ORDER_DOWN   = 2'd1,
    ORDER_EITHER = 2'd2   // runs up
  } amb_order_e;

  typedef enum logic [2:0] {
    AMODE_BINARY     = 3'd0,
    AMODE_GRAY       = 3'd1,
    AMODE_COMPLEMENT = 3'd2,
    AMODE_LFSR       = 3'd3,
    AMODE_WALKING    = 3'd4
  } amb_amode_e;

  typedef enum logic [2:0] {
    BG_SOLID      = 3'd0,
    BG_CHECKER    = 3'd1,
    BG_ROW_STRIPE = 3'd2,
    BG_COL_STRIPE = 3'd3,
    BG_PAIR_55AA  = 3'd4
  } amb_bg_e;

  typedef enum logic [2:0] {
    OP_READ         = 3'd0,
    OP_WRITE        = 3'd1,
    OP_INV_WRITE    = 3'd2,  // complement of what the element's previous read expected
    OP_HAMMER_READ  = 3'd3,
    OP_HAMMER_WRITE = 3'd4,
    OP_PAUSE        = 3'd5
  } amb_opkind_e;

  typedef struct packed {
    amb_opkind_e kind;
    logic pol;  // 1 inverts the background
  } amb_op_t;

  typedef struct packed {
    amb_order_e order;
    amb_amode_e amode;
    logic col_fast;
    amb_bg_e bg;
    logic [OP_IDX_W-1:0] last_op;  // operation count minus one
    amb_op_t [ELEM_OPS-1:0] ops;
  } amb_elem_t;

  // Register image: DESC_LO holds ops[7:0] (op k in bits 4k+3:4k), DESC_HI the rest
  localparam int unsigned DESC_HI_LAST_OP = 0;  // [2:0]
  localparam int unsigned DESC_HI_AMODE = 4;  // [6:4]
  localparam int unsigned DESC_HI_COL_FAST = 7;
  localparam int unsigned DESC_HI_BG = 8;  // [10:8]
  localparam int unsigned DESC_HI_ORDER = 12;  // [13:12]

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic amb_elem_t elem_from_regs(input logic [31:0] lo, input logic [31:0] hi);
    amb_elem_t e;
    e.ops = lo;
    e.last_op = hi[DESC_HI_LAST_OP+:3];
    e.amode = amb_amode_e'(hi[DESC_HI_AMODE+:3]);
    e.col_fast = hi[DESC_HI_COL_FAST];
    e.bg = amb_bg_e'(hi[DESC_HI_BG+:3]);
    e.order = amb_order_e'(hi[DESC_HI_ORDER+:2]);
    return e;
  endfunction

  function automatic logic [31:0] elem_hi_word(input amb_elem_t e);
    logic [31:0] hi;
    hi = '0;
    hi[DESC_HI_LAST_OP+:3] = e.last_op;
    hi[DESC_HI_AMODE+:3] = e.amode;
    hi[DESC_HI_COL_FAST] = e.col_fast;
    hi[DESC_HI_BG+:3] = e.bg;
    hi[DESC_HI_ORDER+:2] = e.order;
    return hi;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // HUB TO COLLAR LINKS
  typedef enum logic [1:0] {
    MODE_FUNC     = 2'd0,
    MODE_RAW      = 2'd1,
    MODE_REPAIRED = 2'd2,
    MODE_ONLINE   = 2'd3
  } amb_mode_e;

  // Run parameters stay stable from start to program done.
  typedef struct packed {
    logic [HAMMER_W-1:0] hammer_count;  // repeats of a hammer operation, 0 counts as 1
    logic [PAUSE_W-1:0] pause_cycles;
    logic [MAX_RAW_ADDR_W-1:0] walk_base;
  } amb_run_param_t;

  // Online controls, stable while online_en is set
  typedef struct packed {
    logic enable;
    logic scrub;  // scrub mode, else transparent test
    logic [15:0] rate;  // idle cycles between word tests or word scrubs
    logic [7:0] steal_threshold;  // cycles waited for an idle slot before stealing
  } amb_online_ctl_t;

  // ECC
  localparam int unsigned MAX_ECC_LANES = 6;  // 144 / 22
  localparam int unsigned ECC_LANE_W = 3;
  localparam int unsigned ECC_SYN_W = 9;
  localparam int unsigned ECC_POS_W = 8;  // stored-bit position in a lane, below 137
  localparam int unsigned ECC_COUNT_W = 16;  // saturating error counts

  // One-shot injection: the next functional write of the lane inverts the valid positions
  typedef struct packed {
    logic [ECC_LANE_W-1:0] lane;
    logic [1:0] pos_valid;
    logic [1:0][ECC_POS_W-1:0] pos;
  } amb_ecc_inject_t;

  // A decoded read with an error, from the decoder to the collar's records
  typedef struct packed {
    logic valid;
    logic online;  // online first read, else functional read
    logic ue;  // uncorrectable, else corrected
    logic [MAX_WORD_ADDR_W-1:0] addr;  // logical word address
    logic [ECC_LANE_W-1:0] lane;  // lowest lane of the class
    logic [ECC_SYN_W-1:0] syndrome;  // that lane's syndrome
  } amb_ecc_event_t;

  // Hub to collar. start, abort and the chain strobes are one-cycle pulses.
  // The hub sends an element only with a credit; it holds one credit after start,
  // and every elem_taken returns one.
  typedef struct packed {
    amb_mode_e mode;
    logic func_en;  // functional traffic allowed: fuse load over and no key-on pending
    logic diag;
    logic start;
    logic abort_run;
    logic elem_valid;
    logic elem_last;  // this element ends the program
    amb_elem_t elem;
    amb_run_param_t param;
    amb_online_ctl_t online;
    logic chain_shift;  // one chain bit arrives on chain_in
    logic chain_in;
    logic chain_capture;  // segment from the repairable analysis result, else the active state
    logic chain_apply;  // segment into the active repair state
    logic reg_rd_valid;
    logic [COLLAR_REG_W-1:0] reg_rd_addr;  // window words 0 to 63, count words at 64 + r
    logic ecc_capture;  // pulse: live records and counts to the snapshot, live cleared
    logic ecc_inject_arm;  // pulse: arm ecc_inject
    amb_ecc_inject_t ecc_inject;
    logic [ECC_COUNT_W-1:0] ecc_ce_threshold;  // 0 never raises ecc_ce
  } amb_cmd_t;

  // One fail record per failing read operation
  typedef struct packed {
    logic [COLLAR_ID_W-1:0] collar;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    logic [MAX_RAW_ADDR_W-1:0] addr;  // logical address, raw space in raw mode
    logic [HAMMER_W-1:0] first_repeat;  // hammer reads only, else 0
    logic [MAX_IO_W-1:0] fail_bits;
  } amb_fail_t;

  // Collar to hub, without the fail stream, which has its own valid and ready through skid stages.
  typedef struct packed {
    logic elem_taken;  // pulse: the next-descriptor register freed
    logic done;  // level: program finished, until the next start
    logic fail;  // level: a read failed since start
    logic busy;
    logic stalled;  // diagnostic stall on a full queue, excluded from the timeout
    logic ready_for_start;  // idle, online hold released
    logic reg_rd_valid;
    logic [31:0] reg_rd_data;
    logic online_busy;
    logic online_err;  // sticky until the online enable falls
    logic online_pass;  // pulse: one full online pass ended with a matching signature
    logic fail_drop;  // pulse: production mode dropped a record at the full local queue
    logic rerun;  // pulse: diagnostic resume, resend the program from element 0
    logic chain_out_valid;  // one chain bit leaves the collar's segment
    logic chain_out;
    logic repair_needed;  // level: the last raw run's analysis allocated at least one spare
    logic not_repairable;  // level: the last raw run's analysis found the faults not repairable
    logic ecc_ue;  // pulse: an uncorrectable functional read
    logic ecc_ce;  // pulse: the live corrected count reached the threshold
    logic ecc_valid;  // level: the live functional record is valid
  } amb_rsp_t;

  // REPAIR STATE
  // Spare row k stands in for main physical row row[k]. The valid column entries, packed from
  // entry 0 in ascending IO order, list the IOs taken out of the data path (replaced main IOs and
  // skipped spare IOs); data bit i uses the i-th IO that is not listed. CAM entry k holds logical
  // word address word[k].
  localparam int unsigned IO_IDX_W = 8;

  typedef struct packed {
    logic [MAX_SPARE_ROWS-1:0] row_valid;
    logic [MAX_SPARE_ROWS-1:0][MAX_ROW_W-1:0] row;
    logic [MAX_SPARE_COLS-1:0] col_valid;
    logic [MAX_SPARE_COLS-1:0][IO_IDX_W-1:0] col;
    logic [MAX_SPARE_WORDS-1:0] word_valid;
    logic [MAX_SPARE_WORDS-1:0][MAX_WORD_ADDR_W-1:0] word;
  } amb_repair_t;

  // Chain segment of one collar: entries rows 0..R-1, columns 0..C-1, words 0..S-1, each sent as
  // its valid bit and then its value from bit 0 up.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned shape_row_idx_w(input amb_shape_t s);
    return clog2u(shape_rows(s));
  endfunction

  function automatic int unsigned shape_io_idx_w(input amb_shape_t s);
    return clog2u(shape_io_w(s));
  endfunction

  function automatic int unsigned shape_seg_w(input amb_shape_t s);
    return int'(s.spare_rows) * (1 + shape_row_idx_w(s)) +
        int'(s.spare_cols) * (1 + shape_io_idx_w(s)) +
        int'(s.spare_words) * (1 + shape_addr_w(s));
  endfunction

  function automatic int unsigned shape_entries(input amb_shape_t s);
    return int'(s.spare_rows) + int'(s.spare_cols) + int'(s.spare_words);
  endfunction

  function automatic int unsigned cfg_chain_w(input amb_cfg_t c);
    int unsigned w = 0;
    for (int i = 0; i < int'(c.num_collars); i++) w += shape_seg_w(c.shape[i]);
    return w;
  endfunction

  function automatic int unsigned cfg_entries(input amb_cfg_t c);
    int unsigned e = 0;
    for (int i = 0; i < int'(c.num_collars); i++) e += shape_entries(c.shape[i]);
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FUSE IMAGE
  // Word 0 header {magic, record count}, then the records, then a CRC-32 over words 0 to n.
  localparam int unsigned FUSE_WORDS = 1024;
  localparam int unsigned FUSE_ADDR_W = 10;
  localparam logic [15:0] FUSE_MAGIC = 16'h4D42;
  localparam int unsigned FUSE_REC_ENTRY = 16;  // [25:16] chain entry index
  localparam int unsigned FUSE_ENTRY_W = 10;
  localparam int unsigned FUSE_REC_VALUE_W = 16;  // [15:0] entry value

  typedef enum logic [3:0] {
    FUSE_ERR_NONE      = 4'd0,
    FUSE_ERR_CRC       = 4'd1,
    FUSE_ERR_HEADER    = 4'd2,   // nonzero header without the magic
    FUSE_ERR_COUNT     = 4'd3,   // more records than the build has entries or the array holds
    FUSE_ERR_ORDER     = 4'd4,   // entry index not above the previous record's
    FUSE_ERR_RECORD    = 4'd5,   // entry index past the chain, value too wide or reserved bits set
    FUSE_ERR_NOT_BLANK = 4'd6,   // programming found a word of the image area already set
    FUSE_ERR_VERIFY    = 4'd7    // programming read back a word that differs
  } amb_fuse_err_e;

  // COLLAR TEST PATH
  // The engine issues at most one test access per cycle. Addresses are logical: the collar port
  // scrambles them and, in raw mode, maps words at or above the depth onto the spare-row macro.
  typedef struct packed {
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    logic [MAX_RAW_ADDR_W-1:0] addr;
    logic [HAMMER_W-1:0] repeat_idx;
    logic op_last;  // last access of its operation (the last repeat of a hammer)
  } amb_test_tag_t;

  typedef struct packed {
    logic rd;
    logic wr;
    logic cmp;  // compare this read
    logic [MAX_IO_W-1:0] wr_data;
    logic [MAX_IO_W-1:0] exp_data;
    amb_test_tag_t tag;
  } amb_test_op_t;

  // Read data returned to the comparator, aligned with what the read expected
  typedef struct packed {
    logic cmp;
    logic [MAX_IO_W-1:0] rd_data;
    logic [MAX_IO_W-1:0] exp_data;
    amb_test_tag_t tag;
  } amb_test_rd_t;

  // HUB-INTERNAL INTERFACES
  typedef struct packed {
    logic enable;
    logic [PROG_ID_W-1:0] prog;
    amb_mode_e mode;  // MODE_RAW or MODE_REPAIRED
    logic diag;
    logic [TIMEOUT_W-1:0] timeout;  // cycles, 0 disables
  } amb_group_cfg_t;

  // Active copy of the shadowed run configuration, latched by RUN
  typedef struct packed {
    amb_group_cfg_t [MAX_GROUPS-1:0] group;
    logic [MAX_COLLARS-1:0][GROUP_ID_W-1:0] collar_group;
    logic [BUDGET_W-1:0] toggle_budget;
    amb_run_param_t param;
  } amb_run_cfg_t;

  typedef enum logic [2:0] {
    GSTATE_IDLE    = 3'd0,
    GSTATE_PENDING = 3'd1,
    GSTATE_RUNNING = 3'd2,
    GSTATE_PASS    = 3'd3,
    GSTATE_FAIL    = 3'd4,
    GSTATE_TIMEOUT = 3'd5,
    GSTATE_SKIPPED = 3'd6,  // wider than the whole budget
    GSTATE_ABORTED = 3'd7
  } amb_gstate_e;

  typedef enum logic [3:0] {
    CMD_NONE         = 4'd0,
    CMD_RUN          = 4'd1,
    CMD_ABORT        = 4'd2,
    CMD_KEYON        = 4'd3,
    CMD_FIFO_CLEAR   = 4'd4,
    CMD_REPAIR_APPLY = 4'd5,
    CMD_FUSE_PROGRAM = 4'd6,
    CMD_FUSE_LOAD    = 4'd7,
    CMD_ONLINE_START = 4'd8,
    CMD_ONLINE_STOP  = 4'd9
  } amb_cmd_e;

  typedef enum logic [1:0] {
    FUSE_LOADING = 2'd0,
    FUSE_APPLIED = 2'd1,
    FUSE_BLANK   = 2'd2,
    FUSE_CORRUPT = 2'd3
  } amb_fuse_state_e;

  // TAP
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0010;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'b1111;
  localparam logic [IR_W-1:0] IR_NETWORK = 4'b1010;

  // ACCESS NETWORK
  // REG_ACCESS behind the access SIB: {wdata[31:0], addr[15:0], write, key[7:0], start} shifted
  // in, {rdata[31:0], zero[21:0], lost, rejected, error, ready} captured. The key has no period
  // shorter than its width, so a scan up to seven bits short or long never presents it.
  localparam int unsigned NET_KEY_W = 8;
  localparam logic [NET_KEY_W-1:0] NET_ACCESS_KEY = 8'h4B;
  localparam int unsigned NET_ACCESS_W = 58;
  localparam int unsigned NET_IN_START = 0;
  localparam int unsigned NET_IN_KEY_LSB = 1;
  localparam int unsigned NET_IN_WRITE = 9;
  localparam int unsigned NET_IN_ADDR_LSB = 10;
  localparam int unsigned NET_IN_WDATA_LSB = 26;
  localparam int unsigned NET_OUT_READY = 0;
  localparam int unsigned NET_OUT_ERROR = 1;
  localparam int unsigned NET_OUT_REJECTED = 2;
  localparam int unsigned NET_OUT_LOST = 3;
  localparam int unsigned NET_OUT_RDATA_LSB = 26;
  localparam int unsigned NET_STATUS_W = 32;
  localparam int unsigned NET_RESULT_W = 4;  // {not repairable, repair needed, fail, done}
  localparam int unsigned NET_BANK_SIZE = 8;
  localparam int unsigned NET_ROOT_SIBS = 3;  // collar, status, access from the TDO side
  localparam int unsigned NET_MAX_BANKS = MAX_COLLARS / NET_BANK_SIZE;

  function automatic int unsigned net_banks(input int unsigned collars);
    return (collars + NET_BANK_SIZE - 1) / NET_BANK_SIZE;
  endfunction

  // REGISTER MAP (byte offsets, 32-bit registers)
  localparam int unsigned APB_ADDR_W = 16;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD_INFO = 16'h0004;
  localparam logic [15:0] REG_CMD = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_INT_STATUS = 16'h0010;
  localparam logic [15:0] REG_INT_ENABLE = 16'h0014;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0018;
  localparam logic [15:0] REG_TOGGLE_BUDGET = 16'h0020;
  localparam logic [15:0] REG_HAMMER_COUNT = 16'h0024;
  localparam logic [15:0] REG_PAUSE_CYCLES = 16'h0028;
  localparam logic [15:0] REG_WALK_BASE = 16'h002C;
  localparam logic [15:0] REG_KEYON_CYCLES = 16'h0030;
  localparam logic [15:0] REG_RUN_CYCLES = 16'h0034;
  localparam logic [15:0] REG_GROUP_CFG = 16'h0100;  // + 8 g
  localparam logic [15:0] REG_GROUP_TIMEOUT = 16'h0104;  // + 8 g
  localparam logic [15:0] REG_GROUP_STATUS = 16'h0140;  // + 4 g
  localparam logic [15:0] REG_GROUP_CYCLES = 16'h0160;  // + 4 g
  localparam logic [15:0] REG_COLLAR_GROUP = 16'h0200;  // + 4 c
  localparam logic [15:0] REG_COLLAR_STATUS = 16'h0300;  // + 4 c
  localparam logic [15:0] REG_SHAPE0 = 16'h0400;  // + 8 c
  localparam logic [15:0] REG_SHAPE1 = 16'h0404;  // + 8 c
  localparam logic [15:0] REG_FIFO_STATUS = 16'h0800;
  localparam logic [15:0] REG_FIFO_OVERFLOW = 16'h0804;
  localparam logic [15:0] REG_FIFO_HEAD_INFO = 16'h0808;
  localparam logic [15:0] REG_FIFO_HEAD_ADDR = 16'h080C;
  localparam logic [15:0] REG_FIFO_HEAD_BITS = 16'h0810;  // + 4 k, k = 0 to 4
  localparam logic [15:0] REG_FIFO_HEAD_REPEAT = 16'h0824;  // [15:0] first failing repeat
  localparam logic [15:0] REG_FIFO_POP = 16'h0830;
  localparam logic [15:0] REG_PROG_DESC_LO = 16'h0A00;  // + 8 e, e = 0 to 63
  localparam logic [15:0] REG_PROG_DESC_HI = 16'h0A04;  // + 8 e
  localparam logic [15:0] REG_PROG_TABLE = 16'h0C00;  // + 4 k, k = 0 to 3
  localparam logic [15:0] REG_ONLINE_CTRL = 16'h0D00;
  localparam logic [15:0] REG_ONLINE_MASK_LO = 16'h0D04;
  localparam logic [15:0] REG_ONLINE_MASK_HI = 16'h0D08;
  localparam logic [15:0] REG_ONLINE_STATUS = 16'h0D0C;
  localparam logic [15:0] REG_FUSE_STATUS = 16'h0E00;
  localparam logic [15:0] REG_FUSE_CYCLES = 16'h0E04;
  localparam logic [15:0] REG_FUSE_VERIFY = 16'h0E08;
  localparam logic [15:0] REG_ECC_CE_THRESHOLD = 16'h0F00;
  localparam logic [15:0] REG_ECC_CAPTURE = 16'h0F04;
  localparam logic [15:0] REG_ECC_INJECT = 16'h0F08;
  localparam logic [15:0] REG_ECC_VALID_LO = 16'h0F0C;
  localparam logic [15:0] REG_ECC_VALID_HI = 16'h0F10;
  localparam logic [15:0] REG_COLLAR_WINDOW = 16'h4000;  // + 0x100 c + 4 r, wait states
  localparam logic [15:0] REG_COLLAR_COUNT = 16'h8000;  // + 0x200 c + 4 r, wait states

  // Bits of STATUS
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_KEYON_ACTIVE = 3;
  localparam int unsigned ST_KEYON_DONE = 4;
  localparam int unsigned ST_KEYON_PASS = 5;
  localparam int unsigned ST_ONLINE_ACTIVE = 6;
  localparam int unsigned ST_FUSE_STATE = 8;  // [9:8]
  localparam int unsigned ST_FUSE_BUSY = 10;

  // Bits of INT_STATUS and INT_ENABLE
  localparam int unsigned INT_DONE = 0;
  localparam int unsigned INT_FAIL = 1;
  localparam int unsigned INT_TIMEOUT = 2;
  localparam int unsigned INT_ONLINE_ERR = 3;
  localparam int unsigned INT_FUSE_ERR = 4;
  localparam int unsigned INT_OVERFLOW = 5;
  localparam int unsigned INT_ECC_UE = 6;
  localparam int unsigned INT_ECC_CE = 7;
  localparam int unsigned INT_W = 8;

  // Fields of ECC_INJECT
  localparam int unsigned ECC_INJ_COLLAR = 0;  // [5:0]
  localparam int unsigned ECC_INJ_LANE = 6;  // [8:6]
  localparam int unsigned ECC_INJ_VALID = 9;  // [10:9]
  localparam int unsigned ECC_INJ_POS0 = 16;  // [23:16]
  localparam int unsigned ECC_INJ_POS1 = 24;  // [31:24]

  // ECC words of the collar window
  localparam int unsigned WIN_ECC_STATE = 48;
  localparam int unsigned WIN_ECC_FUNC_REC = 49;
  localparam int unsigned WIN_ECC_FUNC_ADDR = 50;
  localparam int unsigned WIN_ECC_FUNC_COUNT = 51;
  localparam int unsigned WIN_ECC_ONLINE_REC = 52;
  localparam int unsigned WIN_ECC_ONLINE_ADDR = 53;
  localparam int unsigned WIN_ECC_ONLINE_COUNT = 54;
  localparam int unsigned WIN_SCRUB_WRITEBACKS = 55;
  localparam int unsigned WIN_SCRUB_DEMANDS = 56;
  localparam int unsigned WIN_SCRUB_DROPS = 57;

  // Fields of ONLINE_CTRL
  localparam int unsigned ONLINE_CTRL_SCRUB = 24;  // mode: 0 transparent test, 1 scrub

  // Bits of ERR_STATUS
  localparam int unsigned ERR_APB_CMD_REJECTED = 0;
  localparam int unsigned ERR_TAP_CMD_REJECTED = 1;
  localparam int unsigned ERR_OVER_BUDGET = 2;
  localparam int unsigned ERR_ILLEGAL_WRITE = 3;
  localparam int unsigned ERR_W = 4;

endpackage
