// Access, register, command, reset and functional-port tests at the top level.

// SHARED HELPERS
class amb_access_test extends amb_test_base;
  localparam logic [31:0] ID_VALUE = 32'h414D_4201;
  localparam logic [31:0] HAMMER_RESET = 32'd16;

  function logic [15:0] collar_reg(input int unsigned collar, input int unsigned index);
    return REG_COLLAR_WINDOW + 16'(16'h100 * collar) + 16'(4 * index);
  endfunction

  function logic [31:0] group_cfg_word(input bit enable, input logic [3:0] prog,
                                       input amb_mode_e mode, input bit diag);
    return 32'(enable) | (32'(prog) << 4) | (32'(mode) << 8) | (32'(diag) << 10);
  endfunction

  task automatic expect_err_status(input logic [31:0] expected, input string what);
    reg_expect(REG_ERR_STATUS, expected, 32'hF, VIA_APB, what);
  endtask

  task automatic clear_err_status();
    reg_write_ok(REG_ERR_STATUS, 32'hF);
  endtask

  // Write random nonzero data to every word of a collar through its functional port
  task automatic fill_words(input int unsigned collar, ref logic [MAX_DATA_W-1:0] data[$]);
    amb_func_driver port;
    port = env.func[collar];
    data.delete();
    for (int unsigned a = 0; a < port.words; a++) begin
      logic [MAX_DATA_W-1:0] value;
      do begin
        for (int k = 0; k < 5; k++) value[32*k+:32] = $urandom;
        value &= port.data_mask();
      end while (value == '0);
      data.push_back(value);
      port.push_write(a, value);
    end
    port.wait_idle();
  endtask

  // User program 8: one element of reads that fail on every word written with nonzero data
  task automatic load_read_program(input int unsigned reads, input amb_via_e via = VIA_APB);
    string elems[$];
    string text;
    text = "up";
    repeat (reads) text = {text, " r0"};
    elems.push_back(text);
    load_program(0, 0, elems, BG_SOLID, via);
  endtask

  // User program 8 that keeps the block busy: write, a long pause, read
  task automatic load_long_program(input int unsigned pause_cycles);
    string elems[$];
    elems.push_back("up w0");
    elems.push_back("pause");
    elems.push_back("up r0");
    load_program(0, 0, elems);
    reg_write_ok(REG_PAUSE_CYCLES, pause_cycles);
  endtask

  task automatic status(output logic [31:0] value);
    reg_read(REG_STATUS, value);
  endtask

  // Expected records of a read-only program over one collar, in issue order. The test reads the
  // stored word, so an ECC collar fails on the check bits too.
  function void expect_read_records(input int unsigned collar, input int unsigned reads,
                                    input logic [MAX_DATA_W-1:0] data[$],
                                    ref amb_fail_t expected[$]);
    expected.delete();
    foreach (data[a]) begin
      for (int unsigned op = 0; op < reads; op++) begin
        amb_fail_t rec;
        rec = '0;
        rec.collar = COLLAR_ID_W'(collar);
        rec.elem = '0;
        rec.op = OP_IDX_W'(op);
        rec.addr = MAX_RAW_ADDR_W'(a);
        rec.fail_bits = MAX_IO_W'(amb_ecc_code::encode(cfg.shape[collar], data[a]));
        expected.push_back(rec);
      end
    end
  endfunction

  // FAULTS
  function amb_fault_array array_of(input int unsigned c);
    amb_fault_array array = sram_get(c, 1'b0);
    if (array == null) error($sformatf("no SRAM model registered for collar %0d", c));
    return array;
  endfunction

  function void inject(input int unsigned c, input amb_fault fault);
    array_of(c).inject(fault);
    info($sformatf("collar %0d: %s", c, fault.describe()));
  endfunction

  // A stuck cell at a random bit of the given word or of a random word. The word, the bit and
  // the stuck value are drawn in that order.
  function void stuck_cell(input int unsigned c, input int unsigned word = 0,
                           input bit random_word = 1'b1);
    amb_fault_stuck fault;
    int unsigned where = random_word ? $urandom_range(array_of(c).words - 1) : word;
    int unsigned data_bit = $urandom_range(int'(cfg.shape[c].data_bits) - 1);
    bit value = $urandom_range(1, 0) != 0;
    fault = new(where, data_bit, value);
    inject(c, fault);
  endfunction

  function void bad_io(input int unsigned c, input int unsigned io);
    amb_fault_io_stuck fault;
    fault = new(io, $urandom_range(1, 0) != 0);
    inject(c, fault);
  endfunction

  function void bad_row(input int unsigned c, input int unsigned row);
    amb_fault_row_stuck fault;
    amb_fault_array array = array_of(c);
    fault = new(row, array.mux, array.io_w);
    inject(c, fault);
  endfunction

  // PREDICTIONS
  // The model's March C- in the given mode on collar c's arrays as they stand
  function amb_march_interp march_model(input int unsigned c, input amb_mode_e mode);
    amb_fault_array spare = sram_get(c, 1'b1);
    amb_march_interp model;
    model = new(cfg.shape[c], c, array_of(c).clone(), spare != null ? spare.clone() : null);
    model.run(amb_march_prog::march_cm(), mode);
    return model;
  endfunction

  function bit predict_fail(input int unsigned c, input amb_mode_e mode);
    amb_march_interp model = march_model(c, mode);
    return model.records.size() != 0;
  endfunction

  // Collar c's result after raw March C- on its arrays as they stand: done, the model's fail, and
  // for a collar with spares the exhaustive allocator's verdict on the run's fault map
  function bit [NET_RESULT_W-1:0] predict_raw(input int unsigned c, output string text);
    amb_march_interp model = march_model(c, MODE_RAW);
    amb_repair_map map;
    amb_repair_t repair;
    bit repairable;
    bit [NET_RESULT_W-1:0] value;
    map = new(cfg.shape[c]);
    foreach (model.records[k]) map.add_fail(model.records[k].addr, model.records[k].fail_bits);
    value = {2'b00, model.records.size() != 0, 1'b1};
    text  = $sformatf("%0d failing reads", model.records.size());
    if (cfg.shape[c].bira == BIRA_NONE) return value;
    repairable = amb_repair_alloc::allocate(map, repair);
    value[3]   = !repairable;
    value[2]   = repairable && amb_fuse_image::used_entries(repair) != 0;
    if (repairable)
      text = $sformatf(
          "%s, repairable with %0d spares", text, amb_fuse_image::used_entries(repair)
      );
    else text = {text, ", not repairable"};
    return value;
  endfunction

endclass

// IDCODE AND BYPASS
class amb_test_idcode_bypass extends amb_access_test;
  virtual task run();
    amb_net_bits_t bits;
    logic [63:0] dout;
    logic [63:0] pattern;
    logic [31:0] value;
    // The codes of the removed REG_ACCESS and STATUS instructions select BYPASS like any other
    logic [IR_W-1:0] unused_codes[5] = '{4'b0000, 4'b0101, 4'b1100, 4'b1000, 4'b1001};

    // IDCODE is the instruction after reset
    env.tap.step(1'b0);
    env.tap.state = TAP_RTI;
    env.tap.dr_scan(32, env.tap.bits_of('0, 32), bits);
    dout = env.tap.word_of(bits);
    check(dout[31:0] == cfg.idcode, $sformatf(
          "IDCODE after TRST 0x%08h, expected 0x%08h", dout[31:0], cfg.idcode));
    check(dout[0] == 1'b1, "IDCODE bit 0 is not 1");

    // BYPASS: one-bit register that captures 0
    pattern = {$urandom, $urandom};
    env.tap.ir_scan(IR_BYPASS);
    env.tap.dr_scan(48, env.tap.bits_of(pattern, 48), bits);
    dout = env.tap.word_of(bits);
    check(dout[0] == 1'b0, "BYPASS did not capture 0");
    check(dout[47:1] == pattern[46:0], $sformatf(
          "BYPASS shifted 0x%012h for 0x%012h", dout[47:1], pattern[46:0]));
    foreach (unused_codes[i]) begin
      pattern = {$urandom, $urandom};
      env.tap.ir_scan(unused_codes[i]);
      env.tap.dr_scan(40, env.tap.bits_of(pattern, 40), bits);
      dout = env.tap.word_of(bits);
      check(dout[0] == 1'b0 && dout[39:1] == pattern[38:0], $sformatf(
            "unused instruction 0x%0h does not act as BYPASS", unused_codes[i]));
    end

    // Test-Logic-Reset by TMS restores IDCODE
    env.tap.ir_scan(IR_BYPASS);
    repeat (5) env.tap.step(1'b1);
    env.tap.step(1'b0);
    env.tap.state = TAP_RTI;
    env.tap.dr_scan(32, env.tap.bits_of('0, 32), bits);
    dout = env.tap.word_of(bits);
    check(dout[31:0] == cfg.idcode, "IDCODE not selected after Test-Logic-Reset by TMS");

    // So does TRST
    env.tap.ir_scan(IR_NETWORK);
    env.tap.trst_pulse();
    env.tap.step(1'b0);
    env.tap.state = TAP_RTI;
    env.tap.dr_scan(32, env.tap.bits_of('0, 32), bits);
    dout = env.tap.word_of(bits);
    check(dout[31:0] == cfg.idcode, "IDCODE not selected after TRST");

    // STATUS through the status SIB: core out of reset, fuse state matches the APB view
    env.tap.read_status(value);
    check(value[31] == 1'b1, "TAP STATUS bit 31 (core out of reset) is 0");
    begin
      logic [31:0] apb_status;
      reg_read(REG_STATUS, apb_status);
      check(value[15:0] == apb_status[15:0], $sformatf(
            "TAP STATUS[15:0] 0x%04h differs from APB STATUS 0x%04h", value[15:0], apb_status[15:0]
            ));
    end
    check(value[ST_FUSE_STATE+:2] == FUSE_BLANK, "TAP STATUS fuse state is not BLANK");

    // The core in reset shows in STATUS bit 31
    env.vif.rst_n = 1'b0;
    wait_clk(10);
    env.tap.read_status(value);
    check(value[31] == 1'b0, "TAP STATUS bit 31 set while the core is in reset");
    env.release_core();
    // The fuse load changes STATUS just after the release, and a steady word shows within five
    // TCK periods (about 45 cycles)
    wait_clk(60);
    env.tap.read_status(value);
    check(value[31] == 1'b1, "TAP STATUS bit 31 clear after the core left reset");
    check(env.vif.tdo_idle_high == 0, $sformatf(
          "TDO high outside a shift state at %0d rising TCK edges", env.vif.tdo_idle_high));
  endtask
endclass

// REGISTER RESET VALUES AND ACCESS TYPES
typedef struct {
  logic [15:0] addr;
  logic [31:0] value;
  logic [31:0] mask;
  string name;
} amb_reg_expect_t;

class amb_test_reg_reset extends amb_access_test;
  amb_reg_expect_t table_rows[$];

  function void add(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask,
                    input string name);
    amb_reg_expect_t row;
    row.addr  = addr;
    row.value = value;
    row.mask  = mask;
    row.name  = name;
    table_rows.push_back(row);
  endfunction

  function void build_table();
    logic [31:0] info;
    info = 32'(cfg.num_collars) | (32'(cfg.num_slots) << 8) | (32'(cfg.num_groups) << 12) |
        (32'(cfg.fifo_depth) << 16) | (32'(cfg.link_stages) << 24);
    add(REG_ID, ID_VALUE, '1, "ID");
    add(REG_BUILD_INFO, info, '1, "BUILD_INFO");
    add(REG_CMD, 0, '1, "CMD");
    add(REG_STATUS, 32'(FUSE_BLANK) << ST_FUSE_STATE, '1, "STATUS");
    add(REG_INT_STATUS, 0, '1, "INT_STATUS");
    add(REG_INT_ENABLE, 0, '1, "INT_ENABLE");
    add(REG_ERR_STATUS, 0, '1, "ERR_STATUS");
    add(REG_TOGGLE_BUDGET, 32'(cfg.toggle_budget), '1, "TOGGLE_BUDGET");
    add(REG_HAMMER_COUNT, HAMMER_RESET, '1, "HAMMER_COUNT");
    add(REG_PAUSE_CYCLES, 1024, '1, "PAUSE_CYCLES");
    add(REG_WALK_BASE, 0, '1, "WALK_BASE");
    add(REG_KEYON_CYCLES, 0, '1, "KEYON_CYCLES");
    add(REG_RUN_CYCLES, 0, '1, "RUN_CYCLES");
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      bit present;
      int unsigned width;
      present = g < cfg.num_groups;
      width   = 0;
      for (int unsigned c = 0; c < cfg.num_collars; c++) begin
        if (cfg.shape[c].group == g) width += shape_io_w(cfg.shape[c]);
      end
      add(REG_GROUP_CFG + 16'(8 * g), present ? group_cfg_word(
          1'b1, PROG_MARCH_CM, MODE_REPAIRED, 1'b0) : 0, '1, $sformatf("GROUP_CFG[%0d]", g));
      add(REG_GROUP_TIMEOUT + 16'(8 * g), 0, '1, $sformatf("GROUP_TIMEOUT[%0d]", g));
      add(REG_GROUP_STATUS + 16'(4 * g), present ? (32'(width) << 16) | 32'(GSTATE_IDLE) : 0, '1,
          $sformatf("GROUP_STATUS[%0d]", g));
      add(REG_GROUP_CYCLES + 16'(4 * g), 0, '1, $sformatf("GROUP_CYCLES[%0d]", g));
    end
    for (int unsigned c = 0; c < MAX_COLLARS; c++) begin
      amb_shape_t s;
      logic [31:0] shape0;
      logic [31:0] shape1;
      s = cfg.shape[c];
      shape0 = 0;
      shape1 = 0;
      if (c < cfg.num_collars) begin
        shape0 = 32'(s.words) | (32'(s.data_bits) << 24);
        shape1 = 32'(s.port) | (32'(s.mux) << 1) | (32'(s.read_lat) << 5) |
            (32'(s.spare_rows) << 7) | (32'(s.spare_cols) << 10) | (32'(s.spare_words) << 13) |
            (32'(s.bira) << 17) | (32'(s.group) << 19) | (32'(s.ecc) << 22);
      end
      add(REG_COLLAR_GROUP + 16'(4 * c), c < cfg.num_collars ? 32'(s.group) : 0, '1, $sformatf(
          "COLLAR_GROUP[%0d]", c));
      add(REG_COLLAR_STATUS + 16'(4 * c), 0, '1, $sformatf("COLLAR_STATUS[%0d]", c));
      add(REG_SHAPE0 + 16'(8 * c), shape0, '1, $sformatf("SHAPE0[%0d]", c));
      add(REG_SHAPE1 + 16'(8 * c), shape1, '1, $sformatf("SHAPE1[%0d]", c));
    end

    // Collar windows: idle functional state, zero counters, unused words 0
    for (int unsigned c = 0; c < cfg.num_collars; c += (cfg.num_collars > 8 ? 5 : 1)) begin
      for (int unsigned r = 0; r < 5; r++) begin
        add(collar_reg(c, r), 0, '1, $sformatf("collar %0d window word %0d", c, r));
      end
      add(collar_reg(c, 5), 0, '1, $sformatf("collar %0d window word 5", c));
      add(collar_reg(c, 63), 0, '1, $sformatf("collar %0d window word 63", c));
    end
    if (cfg.num_collars < MAX_COLLARS)
      add(collar_reg(cfg.num_collars, 0), 0, '1, "window of a missing collar");
    for (int unsigned e = 0; e < STORE_ELEMS; e++) begin
      add(REG_PROG_DESC_LO + 16'(8 * e), 0, '1, $sformatf("PROG_DESC_LO[%0d]", e));
      add(REG_PROG_DESC_HI + 16'(8 * e), 0, '1, $sformatf("PROG_DESC_HI[%0d]", e));
    end
    add(REG_FIFO_STATUS, 32'h100, '1, "FIFO_STATUS");
    add(REG_FIFO_OVERFLOW, 0, '1, "FIFO_OVERFLOW");
    add(REG_FIFO_HEAD_INFO, 0, '1, "FIFO_HEAD_INFO");
    add(REG_FIFO_HEAD_ADDR, 0, '1, "FIFO_HEAD_ADDR");
    add(TB_REG_FIFO_HEAD_REPEAT, 0, '1, "FIFO_HEAD_REPEAT");
    for (int unsigned k = 0; k < 5; k++) begin
      add(REG_FIFO_HEAD_BITS + 16'(4 * k), 0, '1, $sformatf("FIFO_HEAD_BITS[%0d]", k));
    end
    add(REG_FIFO_POP, 0, '1, "FIFO_POP");
    for (int unsigned k = 0; k < USER_PROGS; k++) begin
      add(REG_PROG_TABLE + 16'(4 * k), 0, '1, $sformatf("PROG_TABLE[%0d]", k));
    end
    add(REG_ONLINE_CTRL, 32'h0004_0010, '1, "ONLINE_CTRL");
    add(REG_ONLINE_MASK_LO, 0, '1, "ONLINE_MASK_LO");
    add(REG_ONLINE_MASK_HI, 0, '1, "ONLINE_MASK_HI");
    add(REG_ONLINE_STATUS, 0, '1, "ONLINE_STATUS");
    // Blank fuse array: state blank, not busy, not programmed, no error, no records
    add(REG_FUSE_STATUS, 32'(FUSE_BLANK), '1, "FUSE_STATUS");
  endfunction

  virtual task run();
    logic [31:0] value;
    logic [15:0] unmapped[$];
    build_table();
    foreach (table_rows[i])
      reg_expect(table_rows[i].addr, table_rows[i].value, table_rows[i].mask, VIA_APB,
                 table_rows[i].name);

    // A sample through the TAP
    reg_expect(REG_ID, ID_VALUE, '1, VIA_TAP, "ID");
    reg_expect(REG_BUILD_INFO, table_rows[1].value, table_rows[1].mask, VIA_TAP, "BUILD_INFO");
    reg_expect(REG_TOGGLE_BUDGET, 32'(cfg.toggle_budget), '1, VIA_TAP, "TOGGLE_BUDGET");
    reg_expect(REG_STATUS, table_rows[3].value, table_rows[3].mask, VIA_TAP, "STATUS");

    // Unmapped addresses answer PSLVERR and read 0
    unmapped = '{
        16'h001C,
        16'h0038,
        16'h00FC,
        16'h0180,
        16'h0900,
        16'h0C10,
        16'h0E0C,
        16'h2000,
        16'h3FFC
    };
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value);
      check(last_err, $sformatf("read of unmapped 0x%04h answered without PSLVERR", unmapped[i]));
      check(value == 0, $sformatf("read of unmapped 0x%04h returned 0x%08h", unmapped[i], value));
    end
    reg_read(16'h0900, value, VIA_TAP);
    check(last_err, "TAP read of an unmapped address reported no error");
    check(value == 0, "TAP read of an unmapped address returned data");

    // No illegal-write error from reads
    expect_err_status(0, "after reads");
  endtask
endclass

typedef struct {
  logic [15:0] addr;
  logic [31:0] mask;
  string name;
} amb_rw_reg_t;

class amb_test_reg_access extends amb_access_test;
  // Descriptor fields limited to defined codes, table entries to programs inside the store
  function logic [31:0] legal_value(input logic [15:0] addr, input logic [31:0] value);
    if (addr >= REG_PROG_DESC_LO && addr < REG_PROG_TABLE && !addr[2]) begin
      for (int k = 0; k < 8; k++) value[4*k+1+:3] = value[4*k+1+:3] % 6;
      return value;
    end
    if (addr >= REG_PROG_DESC_LO && addr < REG_PROG_TABLE && addr[2]) begin
      amb_elem_t elem;
      elem = '0;
      elem.last_op = value[2:0];
      elem.amode = amb_amode_e'(value[6:4] % 5);
      elem.col_fast = value[7];
      elem.bg = amb_bg_e'(value[10:8] % 5);
      elem.order = amb_order_e'(value[13:12] % 3);
      return elem_hi_word(elem) | (value & 32'hFFFF_C000);
    end
    if (addr >= REG_PROG_TABLE && addr < REG_PROG_TABLE + 16) begin
      logic [5:0] base;
      logic [4:0] count;
      base  = value[5:0] % 32;
      count = value[12:8] % 32;
      return 32'(base) | (32'(count) << 8) | (value & 32'hFFFF_E0C0);
    end
    return value;
  endfunction

  virtual task run();
    amb_rw_reg_t rw[$];
    logic [15:0] ro[$];
    logic [31:0] value;
    logic [31:0] prior;
    logic [31:0] written;

    // Read-write registers and their implemented bits
    rw.push_back('{REG_TOGGLE_BUDGET, 32'h0000_FFFF, "TOGGLE_BUDGET"});
    rw.push_back('{REG_HAMMER_COUNT, 32'h0000_FFFF, "HAMMER_COUNT"});
    rw.push_back('{REG_PAUSE_CYCLES, 32'h00FF_FFFF, "PAUSE_CYCLES"});
    rw.push_back('{REG_WALK_BASE, 32'h0001_FFFF, "WALK_BASE"});
    rw.push_back('{REG_INT_ENABLE, 32'h0000_00FF, "INT_ENABLE"});
    rw.push_back('{REG_GROUP_TIMEOUT + 16'(8 * (cfg.num_groups - 1)), 32'hFFFF_FFFF, "GROUP_TIMEOUT"
                 });
    rw.push_back('{REG_PROG_DESC_LO + 16'(8 * 17), 32'hFFFF_FFFF, "PROG_DESC_LO[17]"});
    rw.push_back('{REG_PROG_DESC_HI + 16'(8 * 17), 32'h0000_37F7, "PROG_DESC_HI[17]"});
    rw.push_back('{REG_PROG_TABLE + 16'(4 * 2), 32'h0000_1F3F, "PROG_TABLE[2]"});
    foreach (rw[i]) begin
      for (int via = 0; via < 2; via++) begin
        written = legal_value(rw[i].addr, $urandom);
        reg_write_ok(rw[i].addr, written, amb_via_e'(via));
        reg_expect(rw[i].addr, written & rw[i].mask, '1, amb_via_e'(1 - via), rw[i].name);
      end

      // Partial strobes write only the strobed bytes
      reg_read(rw[i].addr, prior);
      written = legal_value(rw[i].addr, $urandom);
      reg_write(rw[i].addr, written, VIA_APB, 4'b0101);
      check(!last_err, $sformatf("strobed write to %s answered PSLVERR", rw[i].name));
      reg_expect(rw[i].addr, ((written & 32'h00FF_00FF) | (prior & 32'hFF00_FF00)) & rw[i].mask, '1,
                 VIA_APB, {rw[i].name, " after strobes 0101"});
    end

    // GROUP_CFG with legal fields, COLLAR_GROUP with a legal group
    written = group_cfg_word(1'b1, PROG_CHECKER, MODE_RAW, 1'b1);
    reg_write_ok(REG_GROUP_CFG, written, VIA_TAP);
    reg_expect(REG_GROUP_CFG, written, 32'h7FF, VIA_APB, "GROUP_CFG[0]");
    reg_write_ok(REG_COLLAR_GROUP + 16'(4 * (cfg.num_collars - 1)), 32'(cfg.num_groups - 1));
    reg_expect(REG_COLLAR_GROUP + 16'(4 * (cfg.num_collars - 1)), 32'(cfg.num_groups - 1), '1,
               VIA_TAP, "COLLAR_GROUP");
    expect_err_status(0, "after legal writes");

    // Read-only registers: PSLVERR, unchanged, sticky illegal-write error
    ro = '{
        REG_ID,
        REG_BUILD_INFO,
        REG_STATUS,
        REG_KEYON_CYCLES,
        REG_RUN_CYCLES,
        REG_GROUP_STATUS,
        REG_GROUP_CYCLES,
        REG_COLLAR_STATUS,
        REG_SHAPE0,
        REG_SHAPE1,
        REG_FIFO_STATUS,
        REG_FIFO_OVERFLOW,
        REG_FIFO_HEAD_INFO,
        REG_FIFO_HEAD_ADDR,
        REG_FIFO_HEAD_BITS,
        collar_reg(0, 3)
    };
    foreach (ro[i]) begin
      reg_read(ro[i], prior);
      reg_write(ro[i], ~prior);
      check(last_err, $sformatf("write to read-only 0x%04h answered without PSLVERR", ro[i]));
      reg_expect(ro[i], prior, '1, VIA_APB, "read-only after a write");
    end
    expect_err_status(32'(1) << ERR_ILLEGAL_WRITE, "after read-only writes");

    // W1C: writing 0 keeps the bit, strobes are honoured, writing 1 clears
    reg_write_ok(REG_ERR_STATUS, 32'h0);
    expect_err_status(32'(1) << ERR_ILLEGAL_WRITE, "after writing 0");
    reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF, VIA_APB, 4'b1110);
    expect_err_status(32'(1) << ERR_ILLEGAL_WRITE, "after a write without byte 0 strobed");
    reg_write_ok(REG_ERR_STATUS, 32'(1) << ERR_ILLEGAL_WRITE, VIA_TAP);
    expect_err_status(0, "after W1C through the TAP");

    // Read-only through the TAP reports an error
    reg_write(REG_ID, 32'h0, VIA_TAP);
    check(last_err, "TAP write to ID reported no error");
    expect_err_status(32'(1) << ERR_ILLEGAL_WRITE, "after a TAP write to ID");
    clear_err_status();

    // Unmapped writes
    reg_write(16'h0038, 32'h1234);
    check(last_err, "write to unmapped 0x0038 answered without PSLVERR");
    if (cfg.num_collars < MAX_COLLARS) begin
      reg_write(REG_COLLAR_GROUP + 16'(4 * cfg.num_collars), 32'h0);
      check(last_err, "write to COLLAR_GROUP of a missing collar answered without PSLVERR");
    end
    clear_err_status();

    // Values a register does not accept
    begin
      logic [15:0] lo;
      logic [15:0] hi;
      lo = REG_PROG_DESC_LO + 16'(8 * 17);
      hi = REG_PROG_DESC_HI + 16'(8 * 17);
      reg_read(lo, prior);
      reg_write(lo, (prior & ~32'h0000_0F00) | 32'h0000_0E00);
      check(last_err, "PROG_DESC_LO with kind 7 answered without PSLVERR");
      reg_write(lo, (prior & ~32'hF000_0000) | 32'hC000_0000);
      check(last_err, "PROG_DESC_LO with kind 6 answered without PSLVERR");
      reg_expect(lo, prior, '1, VIA_APB, "PROG_DESC_LO after rejected writes");
      reg_read(hi, prior);
      reg_write(hi, (prior & ~32'h70) | 32'h50);
      check(last_err, "PROG_DESC_HI with amode 5 answered without PSLVERR");
      reg_write(hi, (prior & ~32'h700) | 32'h700);
      check(last_err, "PROG_DESC_HI with background 7 answered without PSLVERR");
      reg_write(hi, prior | 32'h3000, VIA_TAP);
      check(last_err, "PROG_DESC_HI with order 3 through the TAP reported no error");
      reg_expect(hi, prior, '1, VIA_APB, "PROG_DESC_HI after rejected writes");
      reg_write(REG_PROG_TABLE, 32'h0000_0130);  // base 48, 2 elements: fits
      check(!last_err, "PROG_TABLE with base 48 and 2 elements answered PSLVERR");
      reg_write(REG_PROG_TABLE, 32'h0000_1F30);  // base 48, 32 elements: past the store
      check(last_err, "PROG_TABLE past the end of the store answered without PSLVERR");
      reg_expect(REG_PROG_TABLE, 32'h0000_0130, '1, VIA_APB, "PROG_TABLE after a rejected write");
      reg_write(REG_PROG_TABLE, 32'h0000_1F21);  // base 33, 32 elements: 65
      check(last_err, "PROG_TABLE with base + count 65 answered without PSLVERR");
      reg_write(REG_PROG_TABLE, 32'h0000_1F20);  // base 32, 32 elements: 64
      check(!last_err, "PROG_TABLE with base + count 64 answered PSLVERR");
      if (cfg.num_groups < MAX_GROUPS) begin
        reg_write(REG_GROUP_CFG + 16'(8 * cfg.num_groups), 32'h201);
        check(last_err, "GROUP_CFG of a missing group answered without PSLVERR");
        reg_expect(REG_GROUP_CFG + 16'(8 * cfg.num_groups), 0, '1, VIA_APB, "missing group");
      end
      reg_write(REG_COLLAR_GROUP, 32'(cfg.num_groups));
      check(last_err, "COLLAR_GROUP with a missing group answered without PSLVERR");
      reg_write(collar_reg(0, 1), 32'h1);
      check(last_err, "write to a collar window answered without PSLVERR");
      reg_read(REG_ERR_STATUS, prior);
      check(prior == (32'(1) << ERR_ILLEGAL_WRITE), $sformatf(
            "ERR_STATUS 0x%0h after rejected values, expected ILLEGAL_WRITE only", prior));
      clear_err_status();
    end

    // Command code 0, and a command without byte 0 strobed, do nothing and answer OKAY
    reg_write(REG_CMD, 32'h0);
    check(!last_err, "CMD code 0 answered PSLVERR");
    reg_write(REG_CMD, 32'(CMD_RUN), VIA_APB, 4'b1110);
    check(!last_err, "CMD without byte 0 strobed answered PSLVERR");
    wait_clk(5);
    reg_expect(REG_STATUS, 32'(FUSE_BLANK) << ST_FUSE_STATE, '1, VIA_APB,
               "after commands that do nothing");
    expect_err_status(0, "after commands that do nothing");

    // Write-only registers read 0
    reg_expect(REG_CMD, 0, '1, VIA_APB, "CMD");
    reg_expect(REG_FIFO_POP, 0, '1, VIA_TAP, "FIFO_POP");
  endtask
endclass

// SHADOW SEMANTICS
class amb_test_shadow_run extends amb_access_test;
  virtual task run();
    bit pass;
    logic [31:0] value;
    logic [31:0] new_cfg;
    int unsigned words;
    words = cfg.shape[0].words;

    set_groups('1, PROG_MARCH_CM, MODE_REPAIRED);
    load_read_program(1);
    start_run();

    // Writes during the run change the shadows only
    new_cfg = group_cfg_word(1'b1, PROG_USER0, MODE_RAW, 1'b1);
    reg_write_ok(REG_GROUP_CFG, new_cfg);
    reg_write_ok(REG_TOGGLE_BUDGET, 32'd1);
    reg_write_ok(REG_HAMMER_COUNT, 32'd3);
    reg_write_ok(REG_COLLAR_GROUP, 32'd0);
    reg_expect(REG_GROUP_CFG, new_cfg, 32'h7FF, VIA_APB, "shadow GROUP_CFG during the run");
    reg_expect(REG_TOGGLE_BUDGET, 1, '1, VIA_APB, "shadow TOGGLE_BUDGET during the run");
    wait_done(200000, pass);
    check(pass, "March C- with its shadows rewritten during the run did not pass");
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_PASS), 32'h7, VIA_APB, "group 0 after March C-");
    reg_expect(collar_reg(0, 3), 10 * words, '1, VIA_APB, "OP_COUNT of March C-");
    reg_expect(collar_reg(0, 4), 6, '1, VIA_APB, "ELEM_COUNT of March C-");
    reg_expect(REG_FIFO_STATUS, 32'h100, 32'h3FF, VIA_APB, "FIFO after a passing run");
    expect_err_status(0, "after the first run");

    // The next RUN takes the new shadows: budget 1 is narrower than every group
    start_run();
    wait_done(200000, pass);
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_SKIPPED), 32'h7, VIA_APB,
               "group 0 with a budget narrower than the group");
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_OVER_BUDGET], "over-budget error not raised by the second run");
    check(!pass, "a run whose only group was skipped reports pass");
    clear_err_status();
  endtask
endclass

// COMMANDS WHILE BUSY AND PSLVERR CASES
class amb_test_cmd_busy extends amb_access_test;
  virtual task run();
    logic [31:0] value;
    logic [31:0] prior;
    bit pass;

    load_long_program(60000);
    set_group(0, 1'b1, PROG_USER0);
    reg_read(REG_PROG_DESC_LO + 16'(8 * 20), prior);
    start_run();
    status(value);
    check(value[ST_BUSY], "STATUS.BUSY clear right after RUN");

    // Rejected while busy, sticky error per source
    command(CMD_RUN, VIA_APB);
    check(last_err, "APB RUN while busy answered without PSLVERR");
    expect_err_status(32'(1) << ERR_APB_CMD_REJECTED, "after an APB RUN while busy");
    command(CMD_RUN, VIA_TAP);
    check(last_err, "TAP RUN while busy reported no error");
    expect_err_status((32'(1) << ERR_APB_CMD_REJECTED) | (32'(1) << ERR_TAP_CMD_REJECTED),
                      "after a TAP RUN while busy");
    command(CMD_KEYON, VIA_APB);
    check(last_err, "KEYON while busy answered without PSLVERR");
    command(CMD_FIFO_CLEAR, VIA_APB);
    check(last_err, "FIFO_CLEAR while busy answered without PSLVERR");
    command(CMD_FIFO_CLEAR, VIA_TAP);
    check(last_err, "TAP FIFO_CLEAR while busy reported no error");

    // Store and table writes while busy are illegal
    reg_write(REG_PROG_DESC_LO + 16'(8 * 20), ~prior);
    check(last_err, "program store write while busy answered without PSLVERR");
    reg_expect(REG_PROG_DESC_LO + 16'(8 * 20), prior, '1, VIA_APB,
               "store entry after a busy write");
    reg_write(REG_PROG_TABLE + 16'(4 * 3), 32'h0000_0101);
    check(last_err, "program table write while busy answered without PSLVERR");
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_ILLEGAL_WRITE], "illegal-write error not raised by a busy store write");
    status(value);
    check(value[ST_BUSY], "the run ended early; the busy window is too short for this test");

    // ABORT is always taken
    command(CMD_ABORT, VIA_APB);
    check(!last_err, "ABORT while busy answered PSLVERR");
    wait_done(2000, pass);
    check(!pass, "an aborted run reports pass");
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_ABORTED), 32'h7, VIA_APB, "group 0 after ABORT");

    // The errors stay until cleared, one source at a time
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_APB_CMD_REJECTED] && value[ERR_TAP_CMD_REJECTED],
          "command-rejected errors did not stay set after the run");
    reg_write_ok(REG_ERR_STATUS, 32'(1) << ERR_APB_CMD_REJECTED);
    reg_read(REG_ERR_STATUS, value);
    check(!value[ERR_APB_CMD_REJECTED] && value[ERR_TAP_CMD_REJECTED],
          "W1C of the APB source did not clear exactly that bit");
    clear_err_status();

    // Through the TAP: RUN taken, APB rejected, TAP ABORT taken
    start_run(VIA_TAP);
    command(CMD_RUN, VIA_APB);
    check(last_err, "APB RUN during a TAP-started run answered without PSLVERR");
    reg_read(REG_ERR_STATUS, value);
    check(value[ERR_APB_CMD_REJECTED] && !value[ERR_TAP_CMD_REJECTED],
          "wrong source flagged for a rejected APB command");
    command(CMD_ABORT, VIA_TAP);
    check(!last_err, "TAP ABORT while busy reported an error");
    wait_done(2000, pass);
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_ABORTED), 32'h7, VIA_APB, "group 0 after TAP ABORT");
    clear_err_status();

    // PSLVERR cases with the block idle
    reg_write(REG_GROUP_CFG, group_cfg_word(1'b1, PROG_MARCH_CM, MODE_FUNC, 1'b0));
    check(last_err, "GROUP_CFG with mode 0 answered without PSLVERR");
    reg_write(REG_GROUP_CFG, group_cfg_word(1'b1, PROG_MARCH_CM, MODE_ONLINE, 1'b0));
    check(last_err, "GROUP_CFG with mode 3 answered without PSLVERR");
    for (int unsigned p = 3; p < 16; p++) begin
      if (p >= 8 && p < 12) continue;
      reg_write(REG_GROUP_CFG, group_cfg_word(1'b1, p, MODE_REPAIRED, 1'b0));
      check(last_err, $sformatf("GROUP_CFG with program %0d answered without PSLVERR", p));
    end
    reg_expect(REG_GROUP_CFG, group_cfg_word(1'b1, PROG_USER0, MODE_REPAIRED, 1'b0), 32'h7FF,
               VIA_APB, "GROUP_CFG after illegal writes");
    clear_err_status();
    for (int unsigned code = 10; code < 16; code++) begin
      reg_write(REG_CMD, code);
      check(last_err, $sformatf("undefined command %0d answered without PSLVERR", code));
    end
    expect_err_status(32'(1) << ERR_ILLEGAL_WRITE, "after undefined commands");
    clear_err_status();
    command(CMD_ONLINE_STOP);
    check(!last_err, "ONLINE_STOP while online test is off answered PSLVERR");
    expect_err_status(0, "after ONLINE_STOP while online test is off");
    command(CMD_ABORT);
    check(!last_err, "ABORT while idle answered PSLVERR");
    expect_err_status(0, "after ABORT while idle");
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR while idle answered PSLVERR");
    fifo_pop();
    check(last_err, "POP of an empty FIFO answered without PSLVERR");
    fifo_pop(VIA_TAP);
    check(last_err, "TAP POP of an empty FIFO reported no error");
    reg_write(REG_ONLINE_STATUS, 32'h1);
    check(last_err, "write to ONLINE_STATUS answered without PSLVERR");
    reg_write(REG_FUSE_STATUS, 32'h1, VIA_TAP);
    check(last_err, "TAP write to FUSE_STATUS reported no error");
    reg_write(REG_GROUP_CFG, group_cfg_word(1'b1, 4'd5, MODE_REPAIRED, 1'b0), VIA_TAP);
    check(last_err, "TAP GROUP_CFG with program 5 reported no error");
    clear_err_status();

    // The block still works
    set_group(0, 1'b1, PROG_MARCH_CM);
    run_and_wait(100000, pass);
    check(pass, "March C- after the error cases did not pass");
  endtask
endclass

// TAP AND APB COMMANDS IN ONE CYCLE
class amb_test_cmd_same_cycle extends amb_access_test;
  // One trial: the TAP writes tap_cmd, the APB writes apb_cmd offset cycles after the Update-DR of
  // the start scan, with the access SIB opened ahead of it
  task automatic trial(input amb_cmd_e tap_cmd, input amb_cmd_e apb_cmd, input int offset,
                       output bit tap_err, output bit apb_err);
    amb_tap_cap_t cap;
    amb_tap_cap_t prior;
    bit err;
    env.tap.select_access();
    fork
      begin
        env.tap.access_scan(1'b1, 1'b1, REG_CMD, 32'(tap_cmd), prior, 1'b1);
        env.tap.access_poll(cap);
      end
      begin
        @(env.tap.updated);
        repeat (offset) @(negedge env.vif.clk);
        env.apb.write(REG_CMD, 32'(apb_cmd), err, 4'hF, 0);
      end
    join
    tap_err = cap.error;
    apb_err = err;
  endtask

  virtual task run();
    bit tap_err;
    bit apb_err;
    bit pass;
    int unsigned apb_rejected = 0;
    logic [31:0] value;

    // FIFO_CLEAR from both: both taken unless they meet in one cycle, where the APB one is
    // rejected. The sweep covers the TAP command's arrival in the core.
    for (int pass_no = 0; pass_no < 2; pass_no++) begin
      for (int offset = 0; offset < 24; offset++) begin
        trial(CMD_FIFO_CLEAR, CMD_FIFO_CLEAR, offset, tap_err, apb_err);
        check(!tap_err, $sformatf("TAP FIFO_CLEAR rejected at offset %0d", offset));
        reg_read(REG_ERR_STATUS, value);
        check(!value[ERR_TAP_CMD_REJECTED], "TAP command flagged as rejected");
        check(value[ERR_APB_CMD_REJECTED] == apb_err, $sformatf(
              "APB PSLVERR %0d but ERR_APB_CMD_REJECTED %0d", apb_err, value[ERR_APB_CMD_REJECTED]
              ));
        if (apb_err) apb_rejected++;
        clear_err_status();
      end
    end
    info($sformatf("APB FIFO_CLEAR rejected in %0d of 48 trials", apb_rejected));
    check(apb_rejected >= 1, "no trial put the TAP and APB commands in one cycle");
    check(apb_rejected <= 4, "APB commands rejected in more trials than one cycle explains");

    // Register writes from both masters around one cycle: both performed, and on one register
    // either value may remain
    for (int offset = 0; offset < 24; offset += 3) begin
      for (int same = 0; same < 2; same++) begin
        amb_tap_cap_t cap;
        amb_tap_cap_t prior;
        bit err;
        logic [31:0] tap_value;
        logic [31:0] apb_value;
        logic [15:0] apb_addr;
        tap_value = 32'h1000 + 32'(offset);
        apb_value = 32'h2000 + 32'(offset);
        apb_addr  = same != 0 ? REG_WALK_BASE : REG_PAUSE_CYCLES;
        env.tap.select_access();
        fork
          begin
            env.tap.access_scan(1'b1, 1'b1, REG_WALK_BASE, tap_value, prior, 1'b1);
            env.tap.access_poll(cap);
          end
          begin
            @(env.tap.updated);
            repeat (offset) @(negedge env.vif.clk);
            env.apb.write(apb_addr, apb_value, err, 4'hF, 0);
          end
        join
        check(cap.ready && !cap.error && !err, $sformatf(
              "writes from both masters at offset %0d: TAP capture 0x%015h, APB error %0d",
              offset,
              cap.raw,
              err
              ));
        reg_read(REG_WALK_BASE, value);
        if (same != 0) begin
          check(value == tap_value || value == apb_value, $sformatf(
                "WALK_BASE 0x%0h after writes of 0x%0h and 0x%0h", value, tap_value, apb_value));
        end else begin
          check(value == tap_value, $sformatf("WALK_BASE 0x%0h, TAP wrote 0x%0h", value, tap_value
                ));
          reg_expect(REG_PAUSE_CYCLES, apb_value, '1, VIA_APB, "APB write next to a TAP write");
        end
      end
    end
    expect_err_status(0, "after writes from both masters");

    // RUN from both: exactly one is taken in every trial
    set_groups('1, PROG_MARCH_CM, MODE_REPAIRED);
    for (int offset = 0; offset < 24; offset += 2) begin
      trial(CMD_RUN, CMD_RUN, offset, tap_err, apb_err);
      check(tap_err != apb_err, $sformatf(
            "RUN from both at offset %0d: TAP error %0d, APB error %0d", offset, tap_err, apb_err));
      wait_done(100000, pass);
      check(pass, "the RUN that was taken did not pass");
      reg_read(REG_ERR_STATUS, value);
      check(value[ERR_TAP_CMD_REJECTED] == tap_err && value[ERR_APB_CMD_REJECTED] == apb_err,
            $sformatf("ERR_STATUS 0x%0h does not match the rejected source", value));
      clear_err_status();
    end
  endtask
endclass

// INTERRUPTS
class amb_test_irq extends amb_access_test;
  task automatic expect_irq(input bit level, input string what);
    wait_clk(3);
    check(env.vif.irq === level, $sformatf("irq %0b %s, expected %0b", env.vif.irq, what, level));
  endtask

  virtual task run();
    bit pass;
    logic [31:0] value;
    logic [31:0] overflow;
    logic [MAX_DATA_W-1:0] data[$];
    int unsigned count;
    int unsigned words;
    words = cfg.shape[0].words;

    expect_irq(1'b0, "after reset");

    // Done, masked
    set_groups('1, PROG_MARCH_CM, MODE_REPAIRED);
    run_and_wait(200000, pass);
    check(pass, "March C- did not pass");
    reg_expect(REG_INT_STATUS, 32'(1) << INT_DONE, 32'h3F, VIA_APB, "after a passing run");
    expect_irq(1'b0, "with INT_ENABLE 0");

    // Enable takes effect at once
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_DONE);
    expect_irq(1'b1, "with DONE pending and enabled");
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_FAIL);
    expect_irq(1'b0, "with DONE pending and only FAIL enabled");
    reg_write_ok(REG_INT_ENABLE, 32'h3F);
    expect_irq(1'b1, "with everything enabled");

    // W1C
    reg_write_ok(REG_INT_STATUS, 32'h0);
    reg_expect(REG_INT_STATUS, 32'(1) << INT_DONE, 32'h3F, VIA_APB, "after writing 0");
    reg_write_ok(REG_INT_STATUS, 32'(1) << INT_DONE, VIA_TAP);
    reg_expect(REG_INT_STATUS, 0, 32'h3F, VIA_APB, "after W1C of DONE");
    expect_irq(1'b0, "after W1C");

    // Fail: reads of nonzero data expecting zero
    fill_words(0, data);
    load_read_program(1);
    set_group(0, 1'b1, PROG_USER0);
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_FAIL);
    run_and_wait(200000, pass);
    check(!pass, "a run with failing reads reports pass");
    reg_read(REG_INT_STATUS, value);
    check(value[INT_FAIL] && value[INT_DONE], $sformatf(
          "INT_STATUS 0x%0h after a failing run, expected DONE and FAIL", value));
    expect_irq(1'b1, "with FAIL pending and enabled");
    reg_write(REG_INT_STATUS, 32'(1) << INT_FAIL, VIA_APB, 4'b0010);
    reg_read(REG_INT_STATUS, value);
    check(value[INT_FAIL], "W1C without the strobe of byte 0 cleared FAIL");
    reg_write_ok(REG_INT_STATUS, 32'(1) << INT_FAIL);
    expect_irq(1'b0, "after W1C of FAIL");
    reg_write_ok(REG_INT_STATUS, 32'h3F);
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR rejected");

    // Overflow: twice as many failing reads as FIFO entries in production mode
    fill_words(0, data);
    load_read_program(2);
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_OVERFLOW);
    run_and_wait(200000, pass);
    wait_clk(1100);  // records trailing the run
    fifo_count(count);
    reg_read(REG_FIFO_OVERFLOW, overflow);
    check(count == cfg.fifo_depth || 2 * words < cfg.fifo_depth, $sformatf(
          "FIFO holds %0d records after %0d failing reads", count, 2 * words));
    check(count + overflow == 2 * words, $sformatf(
          "FIFO count %0d plus overflow %0d differs from %0d failing reads",
          count,
          overflow,
          2 * words
          ));
    reg_read(REG_INT_STATUS, value);
    check(value[INT_OVERFLOW] == (overflow != 0), $sformatf(
          "INT_STATUS 0x%0h with FIFO_OVERFLOW %0d", value, overflow));
    expect_irq(overflow != 0, "with OVERFLOW pending and enabled");
    command(CMD_FIFO_CLEAR);
    reg_expect(REG_FIFO_OVERFLOW, 0, '1, VIA_APB, "after FIFO_CLEAR");
    reg_expect(REG_FIFO_STATUS, 32'h100, 32'h3FF, VIA_APB, "after FIFO_CLEAR");
    reg_write_ok(REG_INT_STATUS, 32'h3F);
    expect_irq(1'b0, "after clearing everything");

    // Timeout: a pause far longer than the group's timeout
    load_long_program(20000);
    set_group(0, 1'b1, PROG_USER0, MODE_REPAIRED, 1'b0, 32'd2000);
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_TIMEOUT);
    run_and_wait(100000, pass);
    check(!pass, "a run whose group timed out reports pass");
    reg_expect(REG_GROUP_STATUS, 32'(GSTATE_TIMEOUT), 32'h7, VIA_APB, "group 0 after its timeout");
    reg_read(REG_GROUP_CYCLES, value);
    check(value >= 2000 && value <= 2000 + 16 + 64 + 8, $sformatf(
          "GROUP_CYCLES %0d for a timeout of 2000 cycles", value));
    reg_read(REG_INT_STATUS, value);
    check(value[5:0] == ((1 << INT_TIMEOUT) | (1 << INT_FAIL) | (1 << INT_DONE)), $sformatf(
          "INT_STATUS 0x%0h after a timeout, expected DONE, FAIL and TIMEOUT", value));
    expect_irq(1'b1, "with TIMEOUT pending and enabled");
    reg_write_ok(REG_INT_STATUS, 32'(1) << INT_TIMEOUT);
    expect_irq(1'b0, "after W1C of TIMEOUT");
  endtask
endclass

// RESETS OF ONE DOMAIN (DR-03)
class amb_test_reset_domains extends amb_access_test;
  typedef enum {
    OUTCOME_NEVER,
    OUTCOME_ONCE,
    OUTCOME_EITHER
  } outcome_e;

  logic [MAX_DATA_W-1:0] data[$];
  amb_fail_t expected[$];
  int unsigned popped;
  longint unsigned clk_ps;
  int unsigned stated_count[outcome_e];  // TAP resets in mid-access by stated outcome

  // Second rising TCK edge after an Update-DR falling edge at start_time, the earliest take of the
  // request by the core
  function longint unsigned second_rise(input longint unsigned start_time);
    return start_time + 3 * longint'(env.vif.tck_half_ps);
  endfunction

  // What the specification states for a TAP reset at reset_time
  function outcome_e stated_outcome(input longint unsigned start_time,
                                    input longint unsigned reset_time);
    if (reset_time < second_rise(start_time)) return OUTCOME_NEVER;
    if (reset_time > second_rise(start_time) + 2 * clk_ps) return OUTCOME_ONCE;
    return OUTCOME_EITHER;
  endfunction

  task automatic measure_clk();
    longint unsigned edge_time;
    @(posedge env.vif.clk);
    edge_time = $time;
    @(posedge env.vif.clk);
    clk_ps = $time - edge_time;
  endtask

  // Fill the FIFO with one record per word of the smallest collar, which runs alone in group 0.
  // The other collars go to group 1, whose March C- passes on fault-free memories.
  task automatic load_fifo();
    bit pass;
    int unsigned count;
    int unsigned collar = 0;
    for (int unsigned c = 1; c < cfg.num_collars; c++)
      if (cfg.shape[c].words < cfg.shape[collar].words) collar = c;
    check(int'(cfg.shape[collar].words) <= int'(cfg.fifo_depth), $sformatf(
          "collar %0d has %0d words, more than the FIFO holds", collar, cfg.shape[collar].words));
    for (int unsigned c = 0; c < cfg.num_collars; c++)
      if (cfg.num_groups > 1) reg_write_ok(REG_COLLAR_GROUP + 16'(4 * c), c == collar ? 0 : 1);
    fill_words(collar, data);
    expect_read_records(collar, 1, data, expected);
    load_read_program(1);
    set_group(0, 1'b1, PROG_USER0);
    run_and_wait(200000, pass);
    wait_clk(1100);  // records trailing the run
    fifo_count(count);
    check(count == expected.size(), $sformatf(
          "FIFO holds %0d records, expected %0d", count, expected.size()));
    popped = 0;
  endtask

  task automatic check_fifo(input string what);
    int unsigned count;
    amb_head_t   head;
    fifo_count(count);
    check(count == expected.size() - popped, $sformatf(
          "%s: FIFO count %0d, expected %0d", what, count, expected.size() - popped));
    fifo_head(head);
    check(head.valid && head.rec == expected[popped], $sformatf(
          "%s: FIFO head %s, expected %s", what, rec_text(head.rec), rec_text(expected[popped])));
  endtask

  // First capture of REG_ACCESS after a TAP reset
  task automatic first_capture(output amb_tap_cap_t cap);
    env.tap.access_scan(1'b0, 1'b0, '0, '0, cap);
  endtask

  virtual task run();
    amb_tap_cap_t cap;
    amb_tap_cap_t prior;
    logic [31:0] value;
    int unsigned count;
    logic [31:0] hammer;
    longint unsigned start_time;
    longint unsigned reset_time;
    outcome_e stated;
    int unsigned entries;
    int unsigned early_core = 0;

    measure_clk();

    // TAP RESET ALONE
    load_fifo();
    for (int k = 3; k <= 4; k++) begin
      for (int by_tms = 0; by_tms < 2; by_tms++) begin
        for (int i = 0; i < k - 1; i++) begin
          fifo_pop(VIA_TAP);
          check(!last_err, "TAP POP answered an error");
          popped++;
        end
        hammer = 32'h100 + 32'(k * 2 + by_tms);
        reg_write_ok(REG_HAMMER_COUNT, hammer, VIA_TAP);
        reg_read(REG_ERR_STATUS, value);
        if (by_tms != 0) env.tap.tms_reset();
        else env.tap.trst_pulse();
        wait_clk(300);
        check_fifo($sformatf("TAP reset after %0d accesses", k));
        reg_expect(REG_HAMMER_COUNT, hammer, '1, VIA_APB, "after a TAP reset");
        expect_err_status(value, "after a TAP reset");
        first_capture(cap);
        check(cap.raw == 0, $sformatf(
              "first capture after an idle TAP reset shows 0x%015h, expected all zero", cap.raw));
      end
    end

    // TAP reset in mid-access: the POP happens once or not at all, and the loss is reported.
    // The access starts at the falling TCK edge in Update-DR of the scan with REG_ACCESS on its
    // path (the access SIB is opened ahead of it); the reset follows it. Where the reset falls
    // against the stated start bounds, the POP count is exact.
    for (int delay = 0; delay < 40; delay += 13) begin
      env.tap.select_access();
      fork
        env.tap.access_scan(1'b1, 1'b1, REG_FIFO_POP, 32'h1, prior);
        begin
          @(env.tap.updated);
          @(negedge env.vif.tck);
          start_time = $time;
          repeat (delay) @(negedge env.vif.clk);
          #100;
          env.vif.trst_n = 1'b0;
          reset_time = $time;
        end
      join
      wait_clk(10);
      env.vif.trst_n = 1'b1;
      env.tap.note_reset();
      wait_clk(300);
      stated = stated_outcome(start_time, reset_time);
      stated_count[stated]++;
      entries = expected.size() - popped;
      fifo_count(count);
      case (stated)
        OUTCOME_NEVER:
        check(count == entries, $sformatf(
              "TAP reset %0d ps into a POP, before the start: FIFO count %0d from %0d",
              reset_time - start_time,
              count,
              entries
              ));
        OUTCOME_ONCE:
        check(count + 1 == entries, $sformatf(
              "TAP reset %0d ps into a POP, after the start: FIFO count %0d from %0d",
              reset_time - start_time,
              count,
              entries
              ));
        default:
        check(count == entries || count + 1 == entries, $sformatf(
              "TAP reset %0d ps into a POP: FIFO count %0d from %0d",
              reset_time - start_time,
              count,
              entries
              ));
      endcase
      info($sformatf(
           "TAP reset %0d ps after the POP started, stated %s: %0d entries popped",
           reset_time - start_time,
           stated.name(),
           entries - count
           ));
      popped = expected.size() - count;
      check_fifo("TAP reset in mid-access");
      first_capture(cap);
      check(cap.raw == NET_ACCESS_W'(4'b1000), $sformatf(
            "first capture after a TAP reset in mid-access shows 0x%015h, expected lost alone",
            cap.raw));
      reg_read(REG_ID, value, VIA_TAP);
      check(value == ID_VALUE && !last_cap.lost, "TAP access after a reset in mid-access failed");
    end
    check(stated_count.exists(OUTCOME_NEVER) && stated_count.exists(OUTCOME_ONCE),
          "TAP resets in mid-access do not reach both stated outcomes");

    // CORE RESET ALONE
    // A replayed access would write the last value again after the reset.
    for (int k = 3; k <= 4; k++) begin
      for (int i = 0; i < k; i++) reg_write_ok(REG_HAMMER_COUNT, 32'h300 + 32'(i), VIA_TAP);
      env.core_reset(8);
      wait_clk(400);
      reg_expect(REG_HAMMER_COUNT, HAMMER_RESET, '1, VIA_APB, $sformatf(
                 "after a core reset that followed %0d TAP writes", k));
      reg_expect(REG_FIFO_STATUS, 32'h100, 32'h3FF, VIA_APB, "after a core reset");
      expect_err_status(0, "after a core reset");
      first_capture(cap);
      check(cap.raw == 0, $sformatf(
            "first capture after a core reset shows 0x%015h, expected all zero", cap.raw));
      reg_expect(REG_HAMMER_COUNT, HAMMER_RESET, '1, VIA_TAP, "through the TAP after a core reset");
    end

    // Core reset while a TAP write is outstanding: the access ends with ready, it is not
    // performed after the reset, and the port keeps working. A reset before the second rising TCK
    // edge after the Update-DR comes before the core can take the request, so no answer can be
    // held at the TAP side and the access is answered lost. A later reset may find the result
    // held, which is kept with lost 0.
    for (int delay = 0; delay < 30; delay += 7) begin
      env.tap.select_access();
      fork
        env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h5A5, prior);
        begin
          @(env.tap.updated);
          @(negedge env.vif.tck);
          start_time = $time;
          repeat (delay) @(negedge env.vif.clk);
          #100;
          env.vif.rst_n = 1'b0;
          reset_time = $time;
        end
      join
      wait_clk(20);
      env.release_core();
      env.tap.access_poll(cap);
      if (reset_time < second_rise(start_time)) begin
        early_core++;
        check(cap.raw == NET_ACCESS_W'(4'b1001), $sformatf(
              "core reset %0d ps into a TAP write, before its start: capture 0x%015h, expected 0x9",
              reset_time - start_time,
              cap.raw
              ));
      end else begin
        check(cap.ready && !cap.error && !cap.rejected && cap.data == 0 && cap.zero == 0,
              $sformatf(
              "core reset %0d ps into a TAP write: capture 0x%015h, expected ready, rdata 0",
              reset_time - start_time,
              cap.raw
              ));
      end
      info($sformatf(
           "core reset %0d ps after the Update-DR of a TAP write: capture 0x%015h",
           reset_time - start_time,
           cap.raw
           ));

      // The controller itself still follows TMS
      env.tap.tms_reset();
      env.tap.read_idcode(value);
      check(value == cfg.idcode, $sformatf(
            "IDCODE reads 0x%08h after a core reset during a TAP access", value));
      wait_clk(200);
      reg_expect(REG_HAMMER_COUNT, HAMMER_RESET, '1, VIA_APB, $sformatf(
                 "after a core reset %0d cycles into a TAP write", delay));
      reg_write_ok(REG_PAUSE_CYCLES, 32'h77 + 32'(delay), VIA_TAP);
      check(!last_cap.lost, "TAP write after the core reset reported lost");
      reg_expect(REG_PAUSE_CYCLES, 32'h77 + 32'(delay), '1, VIA_APB,
                 "TAP write after a core reset");
    end

    check(early_core > 0, "no core reset before the start of a TAP write");

    // The FIFO survives neither reset of the core but works after it
    load_fifo();
    check_fifo("after reloading");
  endtask
endclass

// ACCESS IN THE FIRST CYCLE AFTER EACH RESET
class amb_test_reset_first_cycle extends amb_access_test;
  virtual task run();
    logic [31:0] value;
    logic [63:0] dout;
    bit err;
    amb_tap_cap_t cap;
    amb_tap_cap_t prior;
    bit out_tdo;
    int unsigned lost_count = 0;
    int unsigned done_count = 0;

    // APB: setup phase in the first cycle after rst_n rises
    for (int trial = 0; trial < 2; trial++) begin
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      wait_clk(6);
      fork
        begin
          @(negedge env.vif.clk);
          env.vif.rst_n = 1'b1;
        end
        if (trial == 0) env.apb.write(REG_HAMMER_COUNT, 32'h0000_0ABC, err, 4'hF, 0);
        else env.apb.read(REG_ID, value, err, 0);
      join
      check(!err, "APB access in the first cycle after reset answered PSLVERR");
      if (trial == 0) reg_expect(REG_HAMMER_COUNT, 32'h0ABC, '1, VIA_APB, "first-cycle write");
      else check(value == ID_VALUE, $sformatf("first-cycle read of ID returned 0x%08h", value));
    end

    // APB write presented during reset waits and completes after it
    begin
      longint unsigned release_cycle;
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      fork
        env.apb.write(REG_HAMMER_COUNT, 32'h0000_0BCD, err, 4'hF, 0);
        begin
          wait_clk(12);
          env.release_core();
          release_cycle = env.vif.cycle;
        end
      join
      check(!err, "APB write presented in reset answered PSLVERR");
      check(env.apb.last_access_cycle >= release_cycle, "APB write completed in reset");
      reg_expect(REG_HAMMER_COUNT, 32'h0BCD, '1, VIA_APB, "write presented in reset");
    end

    // TAP: TMS 0, 1, 0, 0 from the first TCK edge after trst_n rises reaches Shift-DR, which
    // holds IDCODE
    env.tap.ir_scan(IR_BYPASS);
    @(negedge env.vif.tck);
    env.vif.tms = 1'b1;
    env.vif.trst_n = 1'b0;
    @(negedge env.vif.tck);
    env.vif.tms = 1'b0;
    #2000;
    env.vif.trst_n = 1'b1;
    @(posedge env.vif.tck);  // TMS 0: Run-Test/Idle
    env.tap.step(1'b1);  // Select-DR-Scan
    env.tap.step(1'b0);  // Capture-DR
    env.tap.step(1'b0);  // Shift-DR
    dout = '0;
    for (int i = 0; i < 32; i++) begin
      env.tap.tick(i == 31, 1'b0, out_tdo);
      dout[i] = out_tdo;
    end
    env.tap.step(1'b1);
    env.tap.step(1'b0);
    env.tap.state = TAP_RTI;
    env.tap.ir = IR_IDCODE;
    check(dout[31:0] == cfg.idcode, $sformatf(
          "TMS 0,1,0,0 after TRST release shifted 0x%08h, expected IDCODE", dout[31:0]));

    // TAP request rising around the end of a core reset: performed once or reported lost.
    // The release moves from ahead of the Update-DR of the start to after it. The start scan is
    // 61 bits (three root SIBs ahead of REG_ACCESS), and the offsets run from its last shift.
    for (int offset = 0; offset <= 44; offset += 4) begin
      logic [31:0] written;
      written = 32'h600 + 32'(offset);
      env.tap.select_access();
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      fork
        env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, written, prior);
        begin
          @(env.tap.shifted);
          repeat (offset) @(negedge env.vif.clk);
          env.release_core();
        end
      join
      env.tap.access_poll(cap);
      wait_clk(50);
      reg_read(REG_HAMMER_COUNT, value);
      if (cap.lost) lost_count++;
      else done_count++;
      if (cap.lost) begin
        check(value == HAMMER_RESET, $sformatf(
              "TAP write reported lost at offset %0d but HAMMER_COUNT is 0x%0h", offset, value));
      end else begin
        check(cap.ready && !cap.error, $sformatf(
              "TAP write at offset %0d: capture 0x%015h", offset, cap.raw));
        check(value == written, $sformatf(
              "TAP write reported done at offset %0d but HAMMER_COUNT is 0x%0h", offset, value));
      end
      reg_expect(REG_ID, ID_VALUE, '1, VIA_TAP, "TAP read after the reset");
    end
    info($sformatf(
         "TAP writes around the core reset release: %0d lost, %0d performed", lost_count, done_count
         ));
    check(lost_count > 0 && done_count > 0, "the sweep did not cover both outcomes");
  endtask
endclass

// TAP POLLING (DR-10)
class amb_test_tap_poll extends amb_access_test;
  virtual task run();
    amb_tap_cap_t cap;
    amb_tap_cap_t prior;
    int unsigned not_ready = 0;
    int unsigned rejected_seen = 0;
    logic [31:0] hammer;

    hammer = HAMMER_RESET;
    for (int trial = 0; trial < 16; trial++) begin
      logic [15:0] addr;
      logic [31:0] expected;
      logic [31:0] second;
      addr = (trial % 4 < 2) ? collar_reg(0, 0) : REG_ID;
      expected = (trial % 4 < 2) ? 32'h0 : ID_VALUE;
      second = 32'h900 + 32'(trial);

      env.tap.access_scan(1'b1, 1'b0, addr, '0, prior, 1'b1);
      if (trial % 2 == 0) begin
        // Captures as fast as the TAP allows, until the result shows once
        env.tap.access_scan(1'b0, 1'b0, '0, '0, cap, 1'b1);
        if (!cap.ready) begin
          not_ready++;
          check(!cap.rejected && !cap.lost && !cap.error && cap.data == 0, $sformatf(
                "not-ready capture shows 0x%015h", cap.raw));
          env.tap.access_poll(cap);
        end
        check(cap.ready && !cap.error && cap.data == expected, $sformatf(
              "read of 0x%04h: capture 0x%015h", addr, cap.raw));
      end else begin
        // A second start right away: rejected while the first is outstanding
        env.tap.access_scan(1'b1, 1'b1, REG_HAMMER_COUNT, second, prior, 1'b1);
        if (prior.ready) begin
          check(prior.data == expected, $sformatf("read of 0x%04h returned 0x%08h", addr, prior.data
                ));
          hammer = second;
          env.tap.access_poll(cap);
          check(cap.ready && !cap.error, "write after a collected read did not complete");
        end else begin
          rejected_seen++;
          env.tap.access_scan(1'b0, 1'b0, '0, '0, cap, 1'b1);
          check(cap.rejected && cap.error, $sformatf(
                "start while outstanding not flagged rejected and error (capture 0x%015h)", cap.raw
                ));
          if (!cap.ready) env.tap.access_poll(cap);
          check(cap.ready && cap.data == expected, $sformatf(
                "outstanding read of 0x%04h replaced or lost: capture 0x%015h", addr, cap.raw));
        end
      end

      // The result is not repeated
      env.tap.access_scan(1'b0, 1'b0, '0, '0, cap);
      check(!cap.ready && !cap.rejected && !cap.lost, $sformatf(
            "capture after the result was collected shows 0x%015h", cap.raw));
      reg_expect(REG_HAMMER_COUNT, hammer, '1, VIA_APB, "after the trial");
    end
    info($sformatf(
         "%0d of 8 polled accesses captured not ready first, %0d of 8 second starts rejected",
         not_ready,
         rejected_seen
         ));
    check(not_ready > 0, "no capture happened ahead of a ready result");
    check(rejected_seen > 0, "no start met an outstanding access");
  endtask
endclass

// SCANS THROUGH PAUSE AND EXIT2
class amb_test_tap_pause extends amb_access_test;
  // Pause positions of one scan: after the first bit, in the middle, before the last bit, and
  // after the last bit on the way to Update
  function void positions(input int unsigned bits, ref int unsigned at[$]);
    at.delete();
    at.push_back(1);
    at.push_back(bits / 2);
    at.push_back(bits - 1);
    at.push_back(bits);
  endfunction

  virtual task run();
    int unsigned at[$];
    amb_net_bits_t bits;
    logic [63:0] dout;
    logic [63:0] pattern;
    logic [31:0] value;
    logic [31:0] written;
    logic [IR_W-1:0] codes[2] = '{IR_BYPASS, IR_NETWORK};
    amb_tap_follower follower;
    amb_tap_state_e paused[4] = '{TS_PAUSE_IR, TS_EXIT2_IR, TS_PAUSE_DR, TS_EXIT2_DR};

    follower = new(env.vif);
    fork
      follower.run();
    join_none
    env.tap.tms_reset();

    // IR: every position of the four-bit scan, each checked by its capture of 0001
    for (int unsigned p = 1; p <= IR_W; p++) begin
      foreach (codes[i]) begin
        env.tap.pause_at = p;
        env.tap.pause_len = 1 + $urandom_range(3);
        env.tap.ir_scan(codes[i]);
        env.tap.pause_at = 0;
        pattern = {$urandom, $urandom};
        if (codes[i] == IR_BYPASS) begin
          env.tap.dr_scan(40, env.tap.bits_of(pattern, 40), bits);
          dout = env.tap.word_of(bits);
          check(dout[0] == 1'b0 && dout[39:1] == pattern[38:0], $sformatf(
                "BYPASS after an IR scan paused at bit %0d shifted 0x%010h for 0x%010h", p,
                dout[39:0], {pattern[38:0], 1'b0}));
        end else begin
          // NETWORK scans, each bit checked against the network model, then STATUS through
          // the status SIB
          env.tap.read_status(value);
          check(value[31] == 1'b1, $sformatf(
                "STATUS after an IR scan paused at bit %0d reads 0x%08h", p, value));
        end
      end
    end

    // IDCODE and BYPASS data: a pause moves no bit
    positions(32, at);
    foreach (at[i]) begin
      env.tap.select_ir(IR_IDCODE);
      env.tap.pause_at = at[i];
      env.tap.pause_len = 1 + $urandom_range(4);
      env.tap.dr_scan(32, env.tap.bits_of('0, 32), bits);
      dout = env.tap.word_of(bits);
      env.tap.pause_at = 0;
      check(dout[31:0] == cfg.idcode, $sformatf(
            "IDCODE scan paused at bit %0d for %0d cycles reads 0x%08h", at[i], env.tap.pause_len,
            dout[31:0]));
    end
    positions(48, at);
    foreach (at[i]) begin
      env.tap.select_ir(IR_BYPASS);
      pattern = {$urandom, $urandom};
      env.tap.pause_at = at[i];
      env.tap.pause_len = 1 + $urandom_range(4);
      env.tap.dr_scan(48, env.tap.bits_of(pattern, 48), bits);
      dout = env.tap.word_of(bits);
      env.tap.pause_at = 0;
      check(dout[0] == 1'b0 && dout[47:1] == pattern[46:0], $sformatf(
            "BYPASS scan paused at bit %0d shifted 0x%012h for 0x%012h", at[i], dout[47:0],
            {pattern[46:0], 1'b0}));
    end

    // Register access: a paused start runs once, at Update, and a paused poll collects it. The
    // positions are in the whole NETWORK scan, 93 bits with the status SIB left open above.
    env.tap.select_access();
    positions(env.tap.net.length(), at);
    foreach (at[i]) begin
      written = $urandom & 32'h00FF_FFFF;
      env.tap.pause_at = at[i];
      env.tap.pause_len = 1 + $urandom_range(6);
      reg_write_ok(REG_PAUSE_CYCLES, written, VIA_TAP);
      reg_read(REG_PAUSE_CYCLES, value, VIA_TAP);
      env.tap.pause_at = 0;
      check(!last_err && value == written, $sformatf(
            "TAP read of PAUSE_CYCLES with scans paused at bit %0d: 0x%08h, expected 0x%08h",
            at[i], value, written));
      reg_expect(REG_PAUSE_CYCLES, written, '1, VIA_APB, "after a paused TAP write");
      written = $urandom & 32'h00FF_FFFF;
      reg_write_ok(REG_PAUSE_CYCLES, written, VIA_APB);
      env.tap.pause_at = at[i];
      reg_expect(REG_PAUSE_CYCLES, written, '1, VIA_TAP, "paused TAP read of an APB write");
      env.tap.pause_at = 0;
    end

    // A start held in Pause-DR for 40 cycles runs once
    env.tap.pause_at = env.tap.net.length();
    env.tap.pause_len = 40;
    env.tap.access_scan(1'b1, 1'b0, REG_ID, '0, last_cap);
    env.tap.pause_at = 0;
    check(!last_cap.ready && !last_cap.rejected && !last_cap.lost, $sformatf(
          "capture ahead of the paused start shows 0x%015h", last_cap.raw));
    env.tap.access_poll(last_cap);
    check(last_cap.ready && !last_cap.error && last_cap.data == ID_VALUE, $sformatf(
          "read of ID after a start paused before Update: capture 0x%015h", last_cap.raw));
    env.tap.access_scan(1'b0, 1'b0, '0, '0, last_cap);
    check(!last_cap.ready && !last_cap.rejected && !last_cap.lost, $sformatf(
          "capture after the paused access was collected shows 0x%015h", last_cap.raw));

    // At least 8 IR, 8 data register and 24 access scans and the held start, seen at the pins
    info($sformatf("%0d pauses taken", env.tap.pauses));
    check(env.tap.pauses >= 41, $sformatf("only %0d pauses taken", env.tap.pauses));
    foreach (paused[i]) begin
      check(follower.count(paused[i]) >= 8, $sformatf(
            "%s seen in %0d cycles at the pins", paused[i].name(), follower.count(paused[i])));
    end
    check(env.vif.tdo_idle_high == 0, $sformatf(
          "TDO high outside a shift state at %0d rising TCK edges", env.vif.tdo_idle_high));
  endtask
endclass

// GROUP END STATES ON THE DEFAULT BUILD
class amb_test_group_end_states extends amb_access_test;
  int unsigned width[MAX_GROUPS];

  // Summed data and spare IO width of each group's collars, from the build's shapes
  function void compute_widths();
    foreach (width[g]) width[g] = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      width[cfg.shape[c].group] += shape_io_w(cfg.shape[c]);
  endfunction

  task automatic expect_group(input int unsigned g, input amb_gstate_e state, input string what);
    logic [31:0] value;
    reg_read(REG_GROUP_STATUS + 16'(4 * g), value);
    check(value[2:0] == 3'(state), $sformatf(
          "%s: group %0d state %0d, expected %s", what, g, value[2:0], state.name()));
  endtask

  task automatic expect_run(input bit pass_expected, input logic [INT_W-1:0] ints,
                            input string what);
    logic [31:0] value;
    status(value);
    check(value[ST_DONE] && !value[ST_BUSY] && value[ST_PASS] == pass_expected, $sformatf(
          "%s: STATUS 0x%08h", what, value));
    reg_read(REG_INT_STATUS, value);
    check(value[INT_W-1:0] == ints, $sformatf(
          "%s: INT_STATUS 0x%02h, expected 0x%02h", what, value[INT_W-1:0], ints));
    reg_write_ok(REG_INT_STATUS, '1);
  endtask

  // ABORT and then poll STATUS back to back: the run ends within HAMMER_COUNT + 64 cycles, and
  // 16 cycles cover the APB write and the last read
  task automatic abort_and_wait(input string what);
    logic [31:0] value;
    longint unsigned start;
    start = env.vif.cycle;
    command(CMD_ABORT);
    check(!last_err, $sformatf("%s: ABORT rejected", what));
    do status(value); while (value[ST_BUSY] && env.vif.cycle - start < 2000);
    check(!value[ST_BUSY] && env.vif.cycle - start <= HAMMER_RESET + 64 + 16, $sformatf(
          "%s: run ended %0d cycles after the ABORT", what, env.vif.cycle - start));
  endtask

  virtual task run();
    logic [31:0] value;
    bit pass;
    compute_widths();
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) begin
      reg_read(REG_GROUP_STATUS + 16'(4 * g), value);
      check(value[31:16] == 16'(width[g]), $sformatf(
            "group %0d width %0d, expected %0d", g, value[31:16], width[g]));
    end

    // Every group running: all end ABORTED, and every collar stops
    reg_write_ok(REG_TOGGLE_BUDGET, 32'hFFFF);
    set_groups('1, PROG_MARCH_CM, MODE_REPAIRED);
    start_run();
    wait_clk(200);
    abort_and_wait("abort with every group running");
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++)
      expect_group(g, GSTATE_ABORTED, "abort with every group running");
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      reg_read(collar_reg(c, 0), value);
      check(!value[0], $sformatf("collar %0d busy after the abort", c));
    end
    expect_run(1'b0, INT_W'((1 << INT_DONE) | (1 << INT_FAIL)), "abort with every group running");

    // Group 0 fills the budget, so group 1 waits: the ABORT finds one running and one pending
    reg_write_ok(REG_TOGGLE_BUDGET, width[0]);
    set_groups(8'b0000_0011, PROG_MARCH_CM, MODE_REPAIRED);
    start_run();
    wait_clk(200);
    expect_group(0, GSTATE_RUNNING, "group 0 within the budget");
    expect_group(1, GSTATE_PENDING, "group 1 past the budget left");
    abort_and_wait("abort with a pending group");
    expect_group(0, GSTATE_ABORTED, "abort with a pending group");
    expect_group(1, GSTATE_ABORTED, "abort with a pending group");
    expect_run(1'b0, INT_W'((1 << INT_DONE) | (1 << INT_FAIL)), "abort with a pending group");

    // A timeout shorter than March C- on group 7 ends it alone
    reg_write_ok(REG_TOGGLE_BUDGET, 32'hFFFF);
    set_groups(8'b1100_0000, PROG_MARCH_CM, MODE_REPAIRED);
    set_group(7, 1'b1, PROG_MARCH_CM, MODE_REPAIRED, 1'b0, 100);
    run_and_wait(100000, pass);
    expect_group(6, GSTATE_PASS, "timeout of group 7");
    expect_group(7, GSTATE_TIMEOUT, "timeout of group 7");
    expect_run(1'b0, INT_W'((1 << INT_DONE) | (1 << INT_FAIL) | (1 << INT_TIMEOUT)),
               "timeout of group 7");

    // A group wider than the whole budget is skipped and the others run
    reg_write_ok(REG_TOGGLE_BUDGET, width[7]);
    set_groups(8'b1000_0001, PROG_MARCH_CM, MODE_REPAIRED);
    clear_err_status();
    run_and_wait(100000, pass);
    expect_group(0, GSTATE_SKIPPED, "group 0 over the budget");
    expect_group(7, GSTATE_PASS, "group 7 within the budget");
    expect_err_status(32'(1 << ERR_OVER_BUDGET), "group 0 over the budget");
    clear_err_status();
    expect_run(1'b0, INT_W'((1 << INT_DONE) | (1 << INT_FAIL)), "group 0 over the budget");
  endtask
endclass

// FIFO FULL IN BOTH MODES AT ONCE ON THE DEFAULT BUILD
class amb_test_fifo_full_modes extends amb_access_test;
  localparam int unsigned FAIL_WORDS = 16;
  localparam int unsigned READS = 4;

  // Zero every word, then nonzero data in the first FAIL_WORDS words of every collar
  task automatic prepare(ref logic [MAX_DATA_W-1:0] data[][$]);
    string zero[$];
    bit pass;
    zero.push_back("up w0");
    load_program(1, 8, zero);
    set_groups('1, PROG_USER0 + 1, MODE_REPAIRED);
    run_and_wait(200000, pass);
    check(pass, "the zeroing run failed");
    data = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      for (int unsigned a = 0; a < FAIL_WORDS; a++) begin
        logic [MAX_DATA_W-1:0] value;
        do begin
          for (int k = 0; k < 5; k++) value[32*k+:32] = $urandom;
          value &= env.func[c].data_mask();
        end while (value == '0);
        data[c].push_back(value);
        env.func[c].push_write(a, value);
      end
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) env.func[c].wait_idle();
  endtask

  // Records of the read program in the order the model visits the addresses: row-fast binary
  // order steps the row first, so a collar with a column mux does not read words 0 to 15 in turn.
  // Fail bits are the stored word, with the check bits on an ECC collar.
  function void expect_visit_records(input int unsigned collar,
                                     input logic [MAX_DATA_W-1:0] data[$],
                                     ref amb_fail_t expected[$]);
    amb_model_pkg::amb_march_prog prog;
    amb_model_pkg::amb_march_interp model;
    int unsigned seq[$];
    string ops;
    ops = "r0";
    repeat (READS - 1) ops = {ops, ",r0"};
    prog = new("reads");
    prog.add(ORDER_UP, ops);
    model = new(cfg.shape[collar], collar, null);
    model.up_sequence(prog.elems[0], MODE_REPAIRED, seq);
    check(seq.size() == int'(cfg.shape[collar].words), $sformatf(
          "collar %0d: the model visits %0d words", collar, seq.size()));
    expected.delete();
    foreach (seq[i]) begin
      if (seq[i] >= data.size()) continue;
      for (int unsigned op = 0; op < READS; op++) begin
        amb_fail_t rec;
        rec = '0;
        rec.collar = COLLAR_ID_W'(collar);
        rec.op = OP_IDX_W'(op);
        rec.addr = MAX_RAW_ADDR_W'(seq[i]);
        rec.fail_bits = MAX_IO_W'(amb_ecc_code::encode(cfg.shape[collar], data[seq[i]]));
        expected.push_back(rec);
      end
    end
  endfunction

  // Half of the groups diagnostic, the other half production, all running at once
  task automatic run_mixed(input logic [MAX_GROUPS-1:0] diag, ref logic [MAX_DATA_W-1:0] data[][$]);
    amb_fail_t expected[][$];
    amb_fail_t got[][$];
    amb_fail_t drained[$];
    logic [31:0] value;
    logic [31:0] overflow;
    int unsigned kept;
    int unsigned produced;
    bit pass;

    expected = new[cfg.num_collars];
    got = new[cfg.num_collars];
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      expect_visit_records(c, data[c], expected[c]);
    command(CMD_FIFO_CLEAR);
    check(!last_err, "FIFO_CLEAR rejected");
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++)
      set_group(g, 1'b1, PROG_USER0, MODE_REPAIRED, diag[g], diag[g] ? 32'd50_000_000 : 0);
    start_run();

    // Drain while the diagnostic collars wait, then the records that trail the run
    forever begin
      status(value);
      fifo_drain(drained, VIA_APB, 64);
      if (!value[ST_BUSY]) break;
    end
    wait_clk(1100);
    fifo_drain(drained);
    wait_done(1000, pass);
    check(!pass, "a run with failing reads reports pass");

    foreach (drained[i]) got[drained[i].collar].push_back(drained[i]);
    reg_read(REG_FIFO_OVERFLOW, overflow);
    kept = 0;
    produced = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      int unsigned next;
      bit diag_collar;
      diag_collar = diag[cfg.shape[c].group];
      reg_expect(collar_reg(c, 1), FAIL_WORDS * READS, '1, VIA_APB, $sformatf(
                 "FAIL_COUNT of collar %0d", c));
      if (diag_collar) begin
        reg_expect(collar_reg(c, 2), 0, '1, VIA_APB, $sformatf(
                   "DROP_COUNT of diagnostic collar %0d", c));
        check(got[c].size() == expected[c].size(), $sformatf(
              "diagnostic collar %0d: %0d records, expected %0d", c, got[c].size(),
              expected[c].size()));
        foreach (got[c][i]) begin
          if (i < expected[c].size() && got[c][i] != expected[c][i]) begin
            error($sformatf("diagnostic collar %0d record %0d is %s, expected %s", c, i,
                            rec_text(got[c][i]), rec_text(expected[c][i])));
            break;
          end
        end
        continue;
      end
      // Production: the kept records are the expected ones in order with gaps
      next = 0;
      foreach (got[c][i]) begin
        while (next < expected[c].size() && expected[c][next] != got[c][i]) next++;
        if (next == expected[c].size()) begin
          error($sformatf("production collar %0d record %0d %s is out of order or unexpected", c,
                          i, rec_text(got[c][i])));
          break;
        end
        next++;
      end
      kept += got[c].size();
      produced += expected[c].size();
    end
    check(kept + overflow == produced, $sformatf(
          "production records: %0d kept and %0d counted as dropped, %0d produced", kept, overflow,
          produced));
    reg_read(REG_INT_STATUS, value);
    check(value[INT_OVERFLOW] == (overflow != 0), $sformatf(
          "INT_STATUS 0x%02h with FIFO_OVERFLOW %0d", value[INT_W-1:0], overflow));
    reg_write_ok(REG_INT_STATUS, '1);
  endtask

  virtual task run();
    logic [MAX_DATA_W-1:0] data[][$];
    reg_write_ok(REG_TOGGLE_BUDGET, 32'hFFFF);
    prepare(data);
    load_read_program(READS);
    run_mixed(8'b0000_1111, data);
    run_mixed(8'b1111_0000, data);
  endtask
endclass

// HAMMER COUNTS 0 AND 1, PAUSE 0, AND AN INVERSE WRITE WITHOUT A READ
class amb_test_run_params extends amb_access_test;
  virtual task run();
    string elems[$];
    bit pass;
    int unsigned group;
    elems.push_back("up w0");
    elems.push_back("up hr0 hw1");
    elems.push_back("pause");
    elems.push_back("up r1 i0");
    elems.push_back("up i0");
    elems.push_back("up r1");
    load_program(0, 0, elems);

    // The group of the last collar, smallest in the default build
    group = cfg.shape[cfg.num_collars-1].group;
    for (int unsigned hammer = 0; hammer < 2; hammer++) begin
      reg_write_ok(REG_HAMMER_COUNT, hammer);
      reg_write_ok(REG_PAUSE_CYCLES, 0);
      set_groups(MAX_GROUPS'(1) << group, PROG_USER0, MODE_REPAIRED);
      run_and_wait(100000, pass);
      check(pass, $sformatf("HAMMER_COUNT %0d, PAUSE_CYCLES 0: the run failed", hammer));
      // Per word: w0, two hammers of at least one access, r1 and i0, i0, r1
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
        if (cfg.shape[c].group != group) continue;
        reg_expect(collar_reg(c, 3), cfg.shape[c].words * 7, '1, VIA_APB, $sformatf(
                   "OP_COUNT of collar %0d with HAMMER_COUNT %0d", c, hammer));
      end
    end
  endtask
endclass

// FIFO DRAINED THROUGH BOTH MASTERS (DR-10)
class amb_test_fifo_drain_mixed extends amb_access_test;
  virtual task run();
    logic [MAX_DATA_W-1:0] data[$];
    amb_fail_t expected[$];
    amb_fail_t got[$];
    bit pass;
    int unsigned reads;
    int unsigned words;
    amb_head_t head;
    amb_head_t peek;
    logic [31:0] value;
    int unsigned waits;
    longint unsigned start;

    // More failing reads than FIFO entries in diagnostic mode: the run stalls until popped
    reads = 2;
    words = cfg.shape[0].words;
    fill_words(0, data);
    expect_read_records(0, reads, data, expected);
    load_read_program(reads);
    set_group(0, 1'b1, PROG_USER0, MODE_REPAIRED, 1'b1);
    start_run();
    wait_clk(5000);
    status(value);
    check(value[ST_BUSY], "the diagnostic run did not stall on the full FIFO");

    start = env.vif.cycle;
    waits = 0;
    while (got.size() < expected.size() && waits < 2000) begin
      amb_via_e via;
      amb_via_e other;
      via   = amb_via_e'($urandom_range(1, 0));
      other = (via == VIA_APB) ? VIA_TAP : VIA_APB;
      fork
        fifo_head(head, via);
        begin
          wait_clk($urandom_range(400, 0));
          fifo_head(peek, other);
        end
      join
      if (!head.valid) begin
        waits++;
        wait_clk(50);
        continue;
      end
      check(peek.valid && peek.rec == head.rec, $sformatf(
            "heads differ between masters without a pop: %s and %s",
            rec_text(
                head.rec
            ),
            rec_text(
                peek.rec
            )
            ));
      got.push_back(head.rec);
      fifo_pop(via);
      check(!last_err, $sformatf("POP through %s of a valid head answered an error", via.name()));
    end
    wait_done(200000, pass);
    check(!pass, "a run with failing reads reports pass");
    reg_expect(REG_FIFO_STATUS, 32'h100, 32'h3FF, VIA_APB, "after draining");
    reg_expect(REG_FIFO_OVERFLOW, 0, '1, VIA_APB, "diagnostic run");
    check(got.size() == expected.size(), $sformatf(
          "drained %0d records, expected %0d", got.size(), expected.size()));
    for (int i = 0; i < got.size() && i < expected.size(); i++) begin
      if (got[i] != expected[i]) begin
        error($sformatf("record %0d is %s, expected %s", i, rec_text(got[i]), rec_text(expected[i])
              ));
        break;
      end
    end
    info($sformatf("%0d records drained in %0d cycles", got.size(), env.vif.cycle - start));
  endtask
endclass

// KEY-ON WITH FUNCTIONAL REQUESTS FROM RESET (DR-02)
class amb_test_keyon_func extends amb_access_test;
  function new();
    manual_power = 1'b1;
  endfunction

  virtual task run();
    longint unsigned done_cycle;
    logic [31:0] value;
    int unsigned n;
    n = env.num_collars;

    // Requests are presented from the first cycle after reset
    foreach (env.func[c]) begin
      for (int unsigned a = 0; a < 8; a++) begin
        env.func[c].push_write(a * 5, {$urandom, $urandom, $urandom, $urandom, $urandom});
        env.func[c].push_read(a * 5);
      end
    end
    env.power_up(1'b1);
    check(env.vif.keyon_done !== 1'b1, "keyon_done high right after reset");
    done_cycle = 0;
    for (int unsigned i = 0; i < 2000000 && env.vif.keyon_done !== 1'b1; i++) wait_clk(1);
    done_cycle = env.vif.cycle;
    check(env.vif.keyon_done === 1'b1, "key-on did not finish");
    check(env.vif.keyon_pass === 1'b1, "key-on did not pass on fault-free memories");
    foreach (env.func[c]) begin
      check(!env.func[c].accepted_any || env.func[c].first_accept_cycle >= done_cycle, $sformatf(
            "collar %0d accepted a functional request in cycle %0d, key-on done in cycle %0d",
            c,
            env.func[c].first_accept_cycle,
            done_cycle
            ));
    end
    foreach (env.func[c]) env.func[c].wait_idle(20000);
    foreach (env.func[c]) begin
      check(env.func[c].checked == 8, $sformatf(
            "collar %0d: %0d of 8 reads checked", c, env.func[c].checked));
    end
    status(value);
    check(value[ST_KEYON_DONE] && value[ST_KEYON_PASS] && !value[ST_KEYON_ACTIVE], $sformatf(
          "STATUS 0x%08h after key-on", value));
    reg_read(REG_KEYON_CYCLES, value);
    check(value != 0, "KEYON_CYCLES is 0 after a key-on test");
    info($sformatf("key-on done in cycle %0d, KEYON_CYCLES %0d", done_cycle, value));
  endtask
endclass

// FUNCTIONAL TRAFFIC WITH NO TEST RUNNING
class amb_test_func_traffic extends amb_access_test;
  virtual task run();
    // Narrow windows first so reads often meet recent writes, then the whole array
    for (int phase = 0; phase < 2; phase++) begin
      foreach (env.func[c]) begin
        env.func[c].addr_lo   = 0;
        env.func[c].addr_hi   = (phase == 0) ? 15 : env.func[c].words - 1;
        env.func[c].util_pct  = 90;
        env.func[c].random_be = 1'b1;
      end
      wait_clk(3000);
      foreach (env.func[c]) env.func[c].util_pct = 0;
      foreach (env.func[c]) env.func[c].wait_idle(2000);
    end

    // Read back everything written
    foreach (env.func[c]) begin
      for (int unsigned a = 0; a < env.func[c].words; a++) begin
        if (env.func[c].mem_known.exists(a)) env.func[c].push_read(a);
      end
    end
    foreach (env.func[c]) env.func[c].wait_idle(200000);
    foreach (env.func[c]) begin
      check(env.func[c].writes > 100 && env.func[c].checked_known > 100, $sformatf(
            "collar %0d: only %0d writes and %0d reads of known data",
            c,
            env.func[c].writes,
            env.func[c].checked_known
            ));
    end
  endtask
endclass

// RESETS IN MID-TRAFFIC
class amb_test_func_reset extends amb_access_test;
  // Ready on every collar no later than 16 cycles after the core leaves reset, which is at the
  // third rising edge after rst_n rises at the latest
  task automatic check_ready_after_release();
    longint unsigned release_cycle;
    bit all_ready;
    release_cycle = env.vif.cycle;
    all_ready = 1'b0;
    for (int i = 0; i < 19 && !all_ready; i++) begin
      @(negedge env.vif.clk);
      #1;
      all_ready = 1'b1;
      foreach (env.func[c]) begin
        if (env.vif.func_rsp[c].rd_ready !== 1'b1 || env.vif.func_rsp[c].wr_ready !== 1'b1)
          all_ready = 1'b0;
      end
    end
    check(all_ready, $sformatf(
          "functional ready not back %0d cycles after rst_n rose", env.vif.cycle - release_cycle));
  endtask

  virtual task run();
    int unsigned checked_before;
    foreach (env.func[c]) begin
      env.func[c].addr_hi  = 31;
      env.func[c].util_pct = 90;
    end
    wait_clk(500);

    // Core reset in mid-traffic: held requests wait, reads in flight are dropped
    for (int k = 0; k < 2; k++) begin
      @(negedge env.vif.clk);
      #300;
      env.vif.rst_n = 1'b0;
      wait_clk(4 + k * 7);
      foreach (env.func[c]) env.func[c].util_pct = 0;
      env.release_core();
      check_ready_after_release();
      foreach (env.func[c]) env.func[c].wait_idle(2000);
      foreach (env.func[c]) env.func[c].util_pct = 90;
      wait_clk(400);
    end

    // TAP reset in mid-traffic changes nothing on the functional side
    checked_before = 0;
    foreach (env.func[c]) checked_before += env.func[c].checked;
    env.tap.trst_pulse();
    env.tap.tms_reset();
    wait_clk(400);

    // Everything the scoreboard still knows reads back
    foreach (env.func[c]) env.func[c].stop();
    foreach (env.func[c]) begin
      for (int unsigned a = 0; a <= 31; a++) begin
        if (env.func[c].mem_known.exists(a)) env.func[c].push_read(a);
      end
    end
    foreach (env.func[c]) env.func[c].wait_idle(20000);
    foreach (env.func[c]) begin
      check(env.func[c].checked_known > 50, $sformatf(
            "collar %0d: only %0d reads of known data checked", c, env.func[c].checked_known));
    end
  endtask
endclass

// TAP DRIVEN BY OPENOCD
// March C- in raw mode on every group of the default build, driven from OpenOCD's script with
// faults injected in several collars. The script reads every COLLAR_STATUS through REG_ACCESS and
// then every collar result in one network scan. A follower of the pins takes both reads and
// compares them with each collar's result from the reference model: the fail of its March run and
// the repair allocation over the fault map of that run.
class amb_test_openocd_march extends amb_access_test;
  amb_tap_model pins;
  bit [NET_RESULT_W-1:0] expected[];
  int unsigned status_reads[];  // COLLAR_STATUS reads through REG_ACCESS checked per collar
  int unsigned result_reads[];  // network scans that carried the collar's whole result
  bit pending = 1'b0;  // an access started by the script and not yet answered
  bit pending_write;
  logic [15:0] pending_addr;

  function new();
    manual_power = 1'b1;
  endfunction

  // PIN FOLLOWER
  task automatic follow_rising();
    forever begin
      @(posedge env.vif.tck);
      if (env.vif.trst_n !== 1'b1) begin
        if (pins.reset()) scan_checked();
      end else if (pins.rising(
              env.vif.tms === 1'b1, env.vif.tdi === 1'b1, env.vif.tdo === 1'b1
          )) begin
        scan_checked();
      end
    end
  endtask

  task automatic follow_falling();
    forever begin
      @(negedge env.vif.tck);
      if (env.vif.trst_n === 1'b1 && pins.falling() && pins.net.last_access_on) begin
        amb_net_tri_e starts = amb_network_model::starts(
            pins.net.last_payload, pins.net.last_payload_known
        );
        check(starts != NET_UNKNOWN,
              "the model cannot tell whether a script scan starts an access");
        if (starts == NET_YES) begin
          pending = 1'b1;
          pending_write = pins.net.last_payload[NET_IN_WRITE];
          pending_addr = pins.net.last_payload[NET_IN_ADDR_LSB+:16];
        end
      end
    end
  endtask

  task automatic follow_reset();
    forever begin
      @(negedge env.vif.trst_n);
      if (pins.reset()) scan_checked();
      pending = 1'b0;
    end
  endtask

  // A NETWORK scan of the script, its TDO bits checked against the model: collar results that it
  // carried, and the COLLAR_STATUS read that its REG_ACCESS capture answered
  function void scan_checked();
    amb_net_access_t seen;
    check(pins.scan_ok, pins.scan_message);
    foreach (expected[c]) begin
      bit [NET_RESULT_W-1:0] value;
      if (!pins.result_seen(c, value)) continue;
      result_reads[c]++;
      check(value == expected[c], $sformatf(
            "collar %0d result 0x%0h in a network scan, model 0x%0h", c, value, expected[c]));
    end
    if (pins.access_first < 0 || pins.access_first + NET_OUT_RDATA_LSB + 32 > pins.scan_out.size())
      return;
    seen = pins.access_seen();
    if (seen[NET_OUT_READY] !== 1'b1) return;
    check(pending, $sformatf("REG_ACCESS answer 0x%015h with no access started", seen));
    if (pending && !pending_write && pending_addr >= REG_COLLAR_STATUS &&
        pending_addr < REG_COLLAR_STATUS + 16'(4 * cfg.num_collars)) begin
      int unsigned c = int'(pending_addr - REG_COLLAR_STATUS) / 4;
      logic [31:0] rdata = seen[NET_OUT_RDATA_LSB+:32];
      status_reads[c]++;
      check(
          seen[NET_OUT_ERROR] === 1'b0 && rdata[31:NET_RESULT_W] == '0 &&
            rdata[NET_RESULT_W-1:0] == expected[c],
          $sformatf(
          "COLLAR_STATUS %0d reads 0x%08h through REG_ACCESS (error %0b), model 0x%0h",
          c,
          rdata,
          seen[NET_OUT_ERROR],
          expected[c]
          ));
    end
    pending = 1'b0;
  endfunction

  virtual task run();
    string port_file;
    int unsigned commands;
    logic [31:0] value;
    bit any_fail = 1'b0;
    amb_tap_follower follower;
    amb_tap_state_e paused[4] = '{TS_PAUSE_IR, TS_EXIT2_IR, TS_PAUSE_DR, TS_EXIT2_DR};
    if (!$value$plusargs("BITBANG_PORT_FILE=%s", port_file)) begin
      error("openocd_march needs +BITBANG and +BITBANG_PORT_FILE");
      return;
    end
    if (build != 0) begin
      error($sformatf("openocd_march has no fault plan for build %0d", build));
      return;
    end
    env.vif.tck = 1'b0;
    env.vif.tms = 1'b1;
    env.wait_clk(4);
    env.vif.trst_n = 1'b1;
    env.release_core();
    env.wait_clk(20);

    // Faults that need one spare, more spares than the collar has, or none, over ESP, RM and WORD
    stuck_cell(2);  // ESP
    bad_row(5, 9);  // ESP, one spare row
    stuck_cell(8);  // ESP with one spare row and one column entry, three cells
    stuck_cell(8);
    stuck_cell(8);
    for (int unsigned w = 0; w < 3; w++) stuck_cell(9, w * 97 + 5, 1'b0);  // WORD, three words
    bad_io(10, 3);  // ESP, two column entries and no spare row, three IOs
    bad_io(10, 7);
    bad_io(10, 20);
    for (int unsigned w = 0; w < 9; w++) stuck_cell(13, w * 11, 1'b0);  // WORD, nine words
    stuck_cell(15);  // WORD
    expected = new[int'(cfg.num_collars)];
    status_reads = new[int'(cfg.num_collars)];
    result_reads = new[int'(cfg.num_collars)];
    foreach (expected[c]) begin
      string text;
      expected[c] = predict_raw(c, text);
      any_fail |= expected[c][1];
      info($sformatf("collar %0d: model result 0x%0h (%s)", c, expected[c], text));
    end

    pins = new(cfg.num_collars);
    foreach (expected[c]) pins.net.set_result(c, expected[c]);
    follower = new(env.vif);
    fork
      follower.run();
      follow_rising();
      follow_falling();
      follow_reset();
    join_none
    env.bitbang_serve(port_file, commands);
    info($sformatf("OpenOCD sent %0d pin changes", commands));
    check(commands > 1000, "OpenOCD changed the pins fewer than 1000 times");

    // The script's scans end in Pause-IR and Pause-DR and leave them through Exit2
    foreach (paused[i]) begin
      info($sformatf("%s: %0d cycles", paused[i].name(), follower.count(paused[i])));
      check(follower.count(paused[i]) > 0, $sformatf("OpenOCD never took %s", paused[i].name()));
    end

    // Every NETWORK scan of the script was checked bit by bit against the network model, every
    // collar's COLLAR_STATUS came back through REG_ACCESS and its result in a network scan
    info($sformatf("%0d network scans, %0d TDO bits checked", env.tap.net_scans, env.tap.net_bits));
    check(env.tap.net_scans > 20, $sformatf("only %0d network scans seen", env.tap.net_scans));
    check(pins.scans == env.tap.net_scans && pins.mismatches == 0, $sformatf(
          "pin follower: %0d network scans, %0d of them differ from the model",
          pins.scans,
          pins.mismatches
          ));
    for (int unsigned c = 0; c < cfg.num_collars; c++) begin
      check(env.tap.net.result_on(c), $sformatf(
            "collar %0d result not on the path after the script (%s)", c, env.tap.net.config_text()
            ));
      check(status_reads[c] > 0 && result_reads[c] > 0, $sformatf(
            "collar %0d: %0d COLLAR_STATUS reads through REG_ACCESS and %0d network reads checked",
            c,
            status_reads[c],
            result_reads[c]
            ));
    end

    // What the script did must show in the registers
    status(value);
    check(value[ST_DONE] && value[ST_PASS] == !any_fail && !value[ST_BUSY], $sformatf(
          "STATUS 0x%08h after the OpenOCD run, model %s", value, any_fail ? "fail" : "pass"));
    for (int unsigned c = 0; c < cfg.num_collars; c++)
      reg_expect(REG_COLLAR_STATUS + 16'(4 * c), 32'(expected[c]), '1, VIA_APB, $sformatf(
                 "COLLAR_STATUS %0d over the APB", c));
    reg_expect(collar_reg(14, 3), 10 * cfg.shape[14].words, '1, VIA_APB,
               "OP_COUNT of March C- on collar 14");
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_access_test_create(string name);
  case (name)
    "idcode_bypass": begin
      amb_test_idcode_bypass t = new();
      return t;
    end
    "reg_reset": begin
      amb_test_reg_reset t = new();
      return t;
    end
    "reg_access": begin
      amb_test_reg_access t = new();
      return t;
    end
    "shadow_run": begin
      amb_test_shadow_run t = new();
      return t;
    end
    "cmd_busy": begin
      amb_test_cmd_busy t = new();
      return t;
    end
    "cmd_same_cycle": begin
      amb_test_cmd_same_cycle t = new();
      return t;
    end
    "irq": begin
      amb_test_irq t = new();
      return t;
    end
    "reset_domains": begin
      amb_test_reset_domains t = new();
      return t;
    end
    "reset_first_cycle": begin
      amb_test_reset_first_cycle t = new();
      return t;
    end
    "tap_poll": begin
      amb_test_tap_poll t = new();
      return t;
    end
    "tap_pause": begin
      amb_test_tap_pause t = new();
      return t;
    end
    "group_end_states": begin
      amb_test_group_end_states t = new();
      return t;
    end
    "fifo_full_modes": begin
      amb_test_fifo_full_modes t = new();
      return t;
    end
    "run_params": begin
      amb_test_run_params t = new();
      return t;
    end
    "fifo_drain_mixed": begin
      amb_test_fifo_drain_mixed t = new();
      return t;
    end
    "keyon_func": begin
      amb_test_keyon_func t = new();
      return t;
    end
    "func_traffic": begin
      amb_test_func_traffic t = new();
      return t;
    end
    "func_reset": begin
      amb_test_func_reset t = new();
      return t;
    end
    "openocd_march": begin
      amb_test_openocd_march t = new();
      return t;
    end
    default: return null;
  endcase
endfunction
