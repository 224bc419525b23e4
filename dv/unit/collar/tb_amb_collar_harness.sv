// Whole collar of one shape running March programs from testbench descriptors, checked against the algorithm.
module tb_amb_collar_harness
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned COLLAR_ID = 3,
    parameter int unsigned SEED = 1,
    parameter string NAME = "shape"
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned Words = int'(SHAPE.words);
  localparam int unsigned Mux = int'(SHAPE.mux);
  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned SpareRows = int'(SHAPE.spare_rows);
  localparam int unsigned SpareCols = int'(SHAPE.spare_cols);
  localparam int unsigned RawWords = shape_raw_words(SHAPE);
  localparam int unsigned SpareMacroWords = (SpareRows > 0) ? SpareRows * Mux : 1;
  localparam int unsigned Lat = int'(SHAPE.read_lat);
  localparam int unsigned QueueDepth = 7 + Lat + ELEM_OPS;
  localparam logic [5:0] UnusedWords[3] = '{6'd7, 6'd44, 6'd63};

  // DUT SIGNALS
  logic rst_n;
  amb_cmd_t cmd;
  amb_rsp_t rsp;
  logic fail_valid;
  amb_fail_t fail;
  logic fail_ready;
  amb_func_req_t func_req;
  amb_func_rsp_t func_rsp;
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  amb_mem_req_t spare_req;
  amb_mem_rsp_t spare_rsp;

  amb_collar #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(COLLAR_ID)
  ) u_collar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd),
      .rsp       (rsp),
      .fail_valid(fail_valid),
      .fail      (fail),
      .fail_ready(fail_ready),
      .func_req  (func_req),
      .func_rsp  (func_rsp),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .spare_req (spare_req),
      .spare_rsp (spare_rsp)
  );

  amb_collar_tb_sram #(
      .WORDS(Words),
      .IO_W (IoW),
      .LAT  (Lat),
      .PORT (SHAPE.port)
  ) u_main (
      .clk(clk),
      .req(mem_req),
      .rsp(mem_rsp)
  );

  amb_collar_tb_sram #(
      .WORDS(SpareMacroWords),
      .IO_W (IoW),
      .LAT  (Lat),
      .PORT (SHAPE.port)
  ) u_spare (
      .clk(clk),
      .req(spare_req),
      .rsp(spare_rsp)
  );

  // MARCH C-
  // {w0} up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) {r0}
  amb_elem_t march[$];

  function automatic amb_elem_t element(amb_order_e order, int unsigned ops, amb_opkind_e kind0,
                                        logic pol0, amb_opkind_e kind1, logic pol1);
    amb_elem_t e;
    e = '0;
    e.order = order;
    e.amode = AMODE_BINARY;
    e.bg = BG_SOLID;
    e.last_op = OP_IDX_W'(ops - 1);
    e.ops[0].kind = kind0;
    e.ops[0].pol = pol0;
    e.ops[1].kind = kind1;
    e.ops[1].pol = pol1;
    return e;
  endfunction

  task automatic load_march_cm();
    march.delete();
    march.push_back(element(ORDER_EITHER, 1, OP_WRITE, 1'b0, OP_READ, 1'b0));
    march.push_back(element(ORDER_UP, 2, OP_READ, 1'b0, OP_WRITE, 1'b1));
    march.push_back(element(ORDER_UP, 2, OP_READ, 1'b1, OP_WRITE, 1'b0));
    march.push_back(element(ORDER_DOWN, 2, OP_READ, 1'b0, OP_WRITE, 1'b1));
    march.push_back(element(ORDER_DOWN, 2, OP_READ, 1'b1, OP_WRITE, 1'b0));
    march.push_back(element(ORDER_EITHER, 1, OP_READ, 1'b0, OP_READ, 1'b0));
  endtask

  // RANDOM AND PLACEMENT
  int unsigned rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned phys_addr(int unsigned addr);
    int unsigned row;
    int unsigned result;
    row = addr / Mux;
    result = row;
    for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
      result[i] = row[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
    end
    return result * Mux + addr % Mux;
  endfunction

  // FAULTS AND EXPECTED RECORDS
  typedef struct {
    int unsigned addr;  // logical, raw space
    int unsigned bit_index;
    logic value;
  } fault_t;

  fault_t faults[$];
  amb_fail_t expected[$];
  amb_fail_t records[$];

  function automatic void place_faults();
    u_main.clear_faults();
    u_spare.clear_faults();
    foreach (faults[f]) begin
      if (faults[f].addr < Words)
        u_main.inject_stuck(phys_addr(faults[f].addr), faults[f].bit_index, faults[f].value);
      else u_spare.inject_stuck(faults[f].addr - Words, faults[f].bit_index, faults[f].value);
    end
  endfunction

  // Every read whose expected value differs from a stuck cell it covers fails once, a hammer read
  // once for all of its repeats. Binary row-fast order steps the row field first, and down is the
  // exact reverse of up.
  function automatic void predict(logic raw);
    int unsigned span;
    int unsigned addr;
    logic [MAX_IO_W-1:0] bits;
    logic [MAX_IO_W-1:0] visible;
    logic [MAX_IO_W-1:0] stuck_mask[int unsigned];
    logic [MAX_IO_W-1:0] stuck_value[int unsigned];
    expected.delete();
    span = raw ? RawWords : Words;
    visible = raw ? {MAX_IO_W{1'b1}} : MAX_IO_W'({DataW{1'b1}});
    foreach (faults[f]) begin
      if (!stuck_mask.exists(faults[f].addr)) begin
        stuck_mask[faults[f].addr]  = '0;
        stuck_value[faults[f].addr] = '0;
      end
      stuck_mask[faults[f].addr][faults[f].bit_index]  = 1'b1;
      stuck_value[faults[f].addr][faults[f].bit_index] = faults[f].value;
    end
    for (int e = 0; e < march.size(); e++) begin
      for (int n = 0; n < int'(span); n++) begin
        int unsigned step;
        step = (march[e].order == ORDER_DOWN) ? span - 1 - n : n;
        addr = (step % (span / Mux)) * Mux + step / (span / Mux);
        if (!stuck_mask.exists(addr)) continue;
        for (int k = 0; k <= int'(march[e].last_op); k++) begin
          if (!(march[e].ops[k].kind inside {OP_READ, OP_HAMMER_READ})) continue;
          bits = stuck_mask[addr] & (stuck_value[addr] ^ {MAX_IO_W{march[e].ops[k].pol}}) & visible;
          if (bits != '0) begin
            amb_fail_t r;
            r = '0;
            r.collar = COLLAR_ID_W'(COLLAR_ID);
            r.elem = ELEM_IDX_W'(e);
            r.op = OP_IDX_W'(k);
            r.addr = MAX_RAW_ADDR_W'(addr);
            r.fail_bits = bits;
            expected.push_back(r);
          end
        end
      end
    end
  endfunction

  // FAIL COUNTER MODEL
  // Counts follow the expected records in operation order: per IO, per physical row for the first
  // eight rows, and past them in the untracked count. Word offsets are the specification's.
  localparam int unsigned Rows = Words / Mux;
  localparam int unsigned CountMax = 255;
  localparam int unsigned UntrackedMax = 65535;
  localparam int unsigned TableRows = 8;
  localparam int unsigned CountWindow = 128;
  localparam int unsigned CountBase = 64;  // collar register of count word 0
  localparam int unsigned RowWord = 8;
  localparam int unsigned IoWord = 16;

  int unsigned exp_io_count[MAX_IO_W];
  int unsigned exp_rows[$];
  int unsigned exp_row_count[$];
  logic exp_overflow;
  int unsigned exp_untracked;

  function automatic int unsigned fail_row(int unsigned addr);
    int unsigned row;
    if (addr >= Words) row = Rows + (addr - Words) / Mux;
    else row = phys_addr(addr) / Mux;
    return row;
  endfunction

  function automatic void model_counts();
    foreach (exp_io_count[i]) exp_io_count[i] = 0;
    exp_rows.delete();
    exp_row_count.delete();
    exp_overflow  = 1'b0;
    exp_untracked = 0;
    foreach (expected[n]) begin
      int unsigned row;
      int slot;
      for (int i = 0; i < int'(MAX_IO_W); i++) begin
        if (expected[n].fail_bits[i] && (exp_io_count[i] < CountMax)) exp_io_count[i]++;
      end
      row  = fail_row(int'(expected[n].addr));
      slot = -1;
      foreach (exp_rows[k]) if (exp_rows[k] == row) slot = k;
      if (slot >= 0) begin
        if (exp_row_count[slot] < CountMax) exp_row_count[slot]++;
      end else if (exp_rows.size() < TableRows) begin
        exp_rows.push_back(row);
        exp_row_count.push_back(1);
      end else begin
        exp_overflow = 1'b1;
        if (exp_untracked < UntrackedMax) exp_untracked++;
      end
    end
  endfunction

  function automatic logic [31:0] count_word(int unsigned r);
    logic [31:0] word;
    word = '0;
    if (r == 0) begin
      word[3:0] = 4'(exp_rows.size());
      word[4] = exp_overflow;
      word[31:16] = 16'(exp_untracked);
    end else if ((r >= RowWord) && (r < RowWord + TableRows)) begin
      if (r - RowWord < exp_rows.size()) begin
        word[16:0]  = 17'(exp_rows[r-RowWord]);
        word[31:24] = 8'(exp_row_count[r-RowWord]);
      end
    end else if ((r >= IoWord) && (r < IoWord + (MAX_IO_W + 3) / 4)) begin
      for (int b = 0; b < 4; b++) begin
        if (4 * (r - IoWord) + b < IoW) word[8*b+:8] = 8'(exp_io_count[4*(r-IoWord)+b]);
      end
    end
    return word;
  endfunction

  // HUB MODEL
  // One credit after start, one back per elem_taken, and a restart from element 0 on rerun.
  logic hub_running;
  logic ready_random;
  logic ready_closed;  // stream held shut until the collar stalls
  int unsigned credit;
  int unsigned next_elem;
  int unsigned reruns;
  int unsigned stalled_cycles;
  int unsigned drops;
  int unsigned cycle;
  int unsigned ready_in_test;

  task automatic error(string text);
    errors++;
    $display("ERROR %s cycle %0d: %s", NAME, cycle, text);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  always @(negedge clk) begin
    if (rst_n && hub_running) begin
      if (rsp.rerun) begin
        next_elem = 0;
        credit = 1;
        reruns++;
      end else if (rsp.elem_taken) begin
        credit++;
      end
      cmd.elem_valid = 1'b0;
      cmd.elem_last  = 1'b0;
      if ((credit > 0) && (next_elem < march.size())) begin
        cmd.elem_valid = 1'b1;
        cmd.elem = march[next_elem];
        cmd.elem_last = next_elem == march.size() - 1;
        next_elem++;
        credit--;
      end
      if (credit > 2) error("more than two elements credited");
    end
    if (ready_random) fail_ready = ((rnd() % 128) == 0) && !ready_closed;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (fail_valid && fail_ready) records.push_back(fail);
      if (rsp.fail_drop) drops++;
      if (rsp.stalled) begin
        stalled_cycles++;
        ready_closed = 1'b0;
      end
      if ((cmd.mode != MODE_FUNC) && (func_rsp.rd_ready || func_rsp.wr_ready)) ready_in_test++;
    end
    cycle++;
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_march(amb_mode_e mode, logic diag, logic release_reset = 1'b0);
    int unsigned guard;
    @(negedge clk);
    if (release_reset) rst_n = 1'b1;
    cmd.mode  = mode;
    cmd.diag  = diag;
    cmd.start = 1'b1;
    @(negedge clk);
    cmd.start = 1'b0;
    credit = 1;
    next_elem = 0;
    hub_running = 1'b1;
    guard = 0;
    while (!(rsp.done && !rsp.busy) && (guard < 200 * RawWords + 10000)) begin
      @(negedge clk);
      guard++;
    end
    if (!rsp.done)
      error($sformatf(
            "March C- did not finish: element %0d credit %0d, %0d records, %0d reruns, stalled %0d",
            next_elem,
            credit,
            records.size(),
            reruns,
            rsp.stalled
            ));
    hub_running = 1'b0;
    cmd.elem_valid = 1'b0;
    ready_random = 1'b0;
    fail_ready = 1'b1;
    idle(8);
    cmd.mode = MODE_FUNC;
    idle(4);
  endtask

  task automatic reg_read(logic [COLLAR_REG_W-1:0] index, output logic [31:0] data);
    @(negedge clk);
    cmd.reg_rd_valid = 1'b1;
    cmd.reg_rd_addr  = index;
    @(negedge clk);
    cmd.reg_rd_valid = 1'b0;
    if (!rsp.reg_rd_valid) error($sformatf("register %0d not answered in one cycle", index));
    data = rsp.reg_rd_data;
  endtask

  task automatic check_records(string what);
    if (records.size() != expected.size())
      error($sformatf("%s: %0d records, expected %0d", what, records.size(), expected.size()));
    for (int i = 0; i < records.size() && i < expected.size(); i++) begin
      if (records[i] != expected[i])
        error($sformatf(
              "%s: record %0d is e%0d o%0d a%0d r%0d c%0d bits %h, expected e%0d o%0d a%0d bits %h",
              what,
              i,
              records[i].elem,
              records[i].op,
              records[i].addr,
              records[i].first_repeat,
              records[i].collar,
              records[i].fail_bits,
              expected[i].elem,
              expected[i].op,
              expected[i].addr,
              expected[i].fail_bits
              ));
    end
    records.delete();
  endtask

  task automatic check_window(int unsigned ops, int unsigned fails, string what);
    logic [31:0] data;
    reg_read(6'd0, data);
    if (data[1] != 1'b1 || data[0] != 1'b0) error($sformatf("%s: STATE %h", what, data));
    if (data[2] != (fails != 0)) error($sformatf("%s: STATE fail bit %h", what, data));
    reg_read(6'd1, data);
    if (data != fails) error($sformatf("%s: FAIL_COUNT %0d, expected %0d", what, data, fails));
    reg_read(6'd2, data);
    if (data != 0) error($sformatf("%s: DROP_COUNT %0d", what, data));
    reg_read(6'd3, data);
    if ((ops != 0) && (data != ops))
      error($sformatf("%s: OP_COUNT %0d, expected %0d", what, data, ops));
    reg_read(6'd4, data);
    if (data != march.size()) error($sformatf("%s: ELEM_COUNT %0d", what, data));
    // Words 7 and 44 to 63 are unused and read 0; 8 up hold the analysis result
    foreach (UnusedWords[i]) begin
      reg_read(UnusedWords[i], data);
      if (data != 0)
        error($sformatf("%s: unused register %0d reads %h", what, UnusedWords[i], data));
    end
  endtask

  task automatic check_cleared(logic raw);
    for (int a = 0; a < int'(Words); a++) begin
      if (raw ? (u_main.peek(phys_addr(a)) != '0) : (u_main.peek(phys_addr(a)) [DataW-1:0] != '0))
        error($sformatf("word %0d not cleared by March C-", a));
    end
    if (raw) begin
      for (int a = 0; a < int'(RawWords - Words); a++) begin
        if (u_spare.peek(a) != '0) error($sformatf("spare word %0d not cleared by March C-", a));
      end
    end
  endtask

  // Every count word, and a few past the window, against the model of the expected records
  task automatic check_counts(string what);
    logic [31:0] data;
    logic [31:0] want;
    int unsigned bad;
    model_counts();
    bad = 0;
    for (int unsigned r = 0; r < CountWindow + 8; r++) begin
      want = (r < CountWindow) ? count_word(r) : '0;
      reg_read(COLLAR_REG_W'(CountBase + r), data);
      if ((data != want) && (bad < 8)) begin
        error($sformatf("%s: count word %0d reads %h, expected %h", what, r, data, want));
        bad++;
      end
    end
  endtask

  function automatic amb_elem_t read_element(amb_order_e order, int unsigned reads, logic pol);
    amb_elem_t e;
    e = '0;
    e.order = order;
    e.amode = AMODE_BINARY;
    e.bg = BG_SOLID;
    e.last_op = OP_IDX_W'(reads - 1);
    for (int k = 0; k < int'(reads); k++) begin
      e.ops[k].kind = OP_READ;
      e.ops[k].pol  = pol;
    end
    return e;
  endfunction

  // {w0} then elements of eight r0, alternating up and down
  task automatic load_read_program(int unsigned elements);
    march.delete();
    march.push_back(element(ORDER_EITHER, 1, OP_WRITE, 1'b0, OP_READ, 1'b0));
    for (int e = 0; e < int'(elements); e++) begin
      march.push_back(read_element((e % 2 == 0) ? ORDER_UP : ORDER_DOWN, 8, 1'b0));
    end
  endtask

  // One IO stuck in every word of the span
  task automatic stuck_io(int unsigned bit_index, logic value, logic raw);
    for (int a = 0; a < int'(raw ? RawWords : Words); a++) begin
      faults.push_back('{addr: a, bit_index: bit_index, value: value});
    end
  endtask

  // Every cell of one raw physical row stuck at 1
  task automatic broken_row(int unsigned row);
    for (int a = 0; a < int'(RawWords); a++) begin
      if (fail_row(a) == row) begin
        for (int i = 0; i < int'(IoW); i++)
        faults.push_back('{addr: a, bit_index: i, value: 1'b1});
      end
    end
  endtask

  // FAIL COUNTER TESTS
  task automatic run_count_tests();
    logic [31:0] data;
    int unsigned elements;

    // A stuck IO fails every row, so the table fills and the rest count as untracked
    faults.delete();
    stuck_io(rnd() % IoW, 1'b1, 1'b1);
    place_faults();
    predict(1'b1);
    run_march(MODE_RAW, 1'b0);
    check_records("counts stuck IO raw");
    check_counts("counts stuck IO raw");
    if (!exp_overflow || (exp_io_count[faults[0].bit_index] != CountMax))
      error("stuck IO raw: the test missed saturation or overflow");

    // Counts clear at the start, before any read of the next run fails
    faults.delete();
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % DataW, value: 1'b1});
    place_faults();
    predict(1'b0);
    @(negedge clk);
    cmd.mode  = MODE_REPAIRED;
    cmd.diag  = 1'b0;
    cmd.start = 1'b1;
    @(negedge clk);
    cmd.start = 1'b0;
    for (int unsigned r = 0; r < IoWord + (IoW + 3) / 4; r++) begin
      reg_read(COLLAR_REG_W'(CountBase + r), data);
      if (data != 0) error($sformatf("count word %0d reads %h after the start", r, data));
    end
    credit = 1;
    next_elem = 0;
    hub_running = 1'b1;
    while (!(rsp.done && !rsp.busy)) @(negedge clk);
    hub_running = 1'b0;
    cmd.elem_valid = 1'b0;
    idle(8);
    cmd.mode = MODE_FUNC;
    idle(4);
    check_records("counts cleared");
    check_counts("counts cleared");

    // Repaired mode counts data IOs only, and a stuck spare IO stays invisible
    faults.delete();
    if (SpareCols > 0) stuck_io(DataW + rnd() % SpareCols, 1'b1, 1'b0);
    stuck_io(rnd() % DataW, 1'b0, 1'b0);
    place_faults();
    predict(1'b0);
    run_march(MODE_REPAIRED, 1'b0);
    check_records("counts stuck IO repaired");
    check_counts("counts stuck IO repaired");

    // A broken row saturates its count and every IO count
    elements = CountMax / (8 * Mux) + 1;
    faults.delete();
    broken_row(rnd() % Rows);
    place_faults();
    load_read_program(elements);
    predict(1'b1);
    run_march(MODE_RAW, 1'b0);
    check_records("counts broken row");
    check_counts("counts broken row");
    if ((exp_row_count[0] != CountMax) || (exp_rows.size() != 1))
      error("broken row: the test missed row saturation");

    // Scattered cells in main and spare rows, raw then repaired
    load_march_cm();
    faults.delete();
    for (int f = 0; f < 12; f++) begin
      faults.push_back('{addr: rnd() % RawWords, bit_index: rnd() % IoW, value: 1'(rnd())});
    end
    if (SpareRows > 0) broken_row(Rows + SpareRows - 1);
    place_faults();
    predict(1'b1);
    run_march(MODE_RAW, 1'b0);
    check_records("counts scattered raw");
    check_counts("counts scattered raw");
    predict(1'b0);
    run_march(MODE_REPAIRED, 1'b0);
    check_records("counts scattered repaired");
    check_counts("counts scattered repaired");

    // Untracked count saturation, where the shape has reads enough for it
    elements = (UntrackedMax + 1 + 8 * (Words - TableRows * Mux) - 1) / (8 * (Words - TableRows * Mux));
    if (elements < 32) begin
      faults.delete();
      stuck_io(rnd() % DataW, 1'b1, 1'b0);
      place_faults();
      load_read_program(elements);
      predict(1'b0);
      run_march(MODE_REPAIRED, 1'b0);
      check_records("counts untracked saturation");
      check_counts("counts untracked saturation");
      if (exp_untracked != UntrackedMax) error("untracked saturation missed");
    end
    load_march_cm();
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] data;
    int unsigned addr;

    rng = SEED * 32'h2545_F491 + 7;
    done = 1'b0;
    errors = 0;
    // A falling edge applies the asynchronous reset to flops that start from random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cmd = '0;
    cmd.mode = MODE_FUNC;
    cmd.param.hammer_count = 16'd16;
    cmd.param.pause_cycles = 24'd1024;
    func_req = '0;
    fail_ready = 1'b1;
    ready_random = 1'b0;
    ready_closed = 1'b0;
    hub_running = 1'b0;
    credit = 0;
    next_elem = 0;
    reruns = 0;
    drops = 0;
    stalled_cycles = 0;
    ready_in_test = 0;
    load_march_cm();
    for (int a = 0; a < int'(Words); a++) u_main.mem[a] = IoW'(rnd());
    idle(3);
    rst_n = 1'b1;
    func_req.rd_valid = 1'b1;
    idle(2);
    if (func_rsp.rd_ready || func_rsp.wr_ready) error("functional ready high before func_en");
    cmd.func_en = 1'b1;
    idle(2);
    if (!func_rsp.rd_ready || !func_rsp.wr_ready) error("functional ready low after func_en");
    func_req = '0;
    idle(Lat + 1);
    for (int a = 0; a < int'(Words); a++) u_main.mem[a] = IoW'(rnd());

    // Fault-free raw run over main and spare rows
    faults.delete();
    place_faults();
    predict(1'b1);
    run_march(MODE_RAW, 1'b0);
    check_records("fault-free raw");
    check_counts("fault-free raw");
    check_window(10 * RawWords, 0, "fault-free raw");
    check_cleared(1'b1);

    // Stuck cells in the main array and a spare row, raw mode
    faults.delete();
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % IoW, value: 1'b1});
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % IoW, value: 1'b0});
    if (SpareRows > 0) faults.push_back('{addr: RawWords - 1, bit_index: IoW - 1, value: 1'b0});
    place_faults();
    predict(1'b1);
    run_march(MODE_RAW, 1'b0);
    check_records("stuck cells raw");
    check_counts("stuck cells raw");
    check_window(10 * RawWords, expected.size(), "stuck cells raw");

    // Repaired mode: a stuck spare IO is not seen, a stuck data bit is
    faults.delete();
    if (SpareCols > 0) faults.push_back('{addr: rnd() % Words, bit_index: DataW, value: 1'b1});
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % DataW, value: 1'b1});
    place_faults();
    predict(1'b0);
    run_march(MODE_REPAIRED, 1'b0);
    check_records("repaired");
    check_counts("repaired");
    check_window(10 * Words, expected.size(), "repaired");
    if (ready_in_test != 0) error("functional ready high in a test mode");

    // Diagnostic run with a slow fail stream, shut until the queue backs up: same records, no drop
    faults.delete();
    for (int f = 0; f < 8; f++)
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % IoW, value: 1'b1});
    place_faults();
    predict(1'b1);
    reruns = 0;
    stalled_cycles = 0;
    ready_random = 1'b1;
    ready_closed = 1'b1;
    run_march(MODE_RAW, 1'b1);
    ready_closed = 1'b0;
    check_records("diagnostic");
    check_counts("diagnostic");
    if (drops != 0) error("records dropped in diagnostic mode");
    $display("%s: diagnostic run stalled %0d cycles, %0d reruns", NAME, stalled_cycles, reruns);
    if (stalled_cycles == 0) error("diagnostic run never stalled on the full queue");

    // Diagnostic run of eight reads per address with nothing failing runs at speed
    faults.delete();
    place_faults();
    load_read_program(1);
    predict(1'b1);
    reruns = 0;
    stalled_cycles = 0;
    run_march(MODE_RAW, 1'b1);
    check_records("diagnostic at speed");
    if ((stalled_cycles != 0) || (reruns != 0))
      error($sformatf(
            "diagnostic run without fails stalled %0d cycles, %0d reruns", stalled_cycles, reruns));
    check_window(9 * RawWords, 0, "diagnostic at speed");
    load_march_cm();

    // Fault-free diagnostic run: the queue covers every read in flight, so nothing stalls
    faults.delete();
    place_faults();
    predict(1'b1);
    reruns = 0;
    stalled_cycles = 0;
    run_march(MODE_RAW, 1'b1);
    check_records("fault-free diagnostic");
    check_window(10 * RawWords, 0, "fault-free diagnostic");
    if ((stalled_cycles != 0) || (reruns != 0))
      error($sformatf("fault-free diagnostic run stalled %0d cycles", stalled_cycles));

    // Hammer reads in a diagnostic run: one record per operation over all of its repeats
    march.delete();
    march.push_back(element(ORDER_UP, 1, OP_WRITE, 1'b0, OP_READ, 1'b0));
    march.push_back(element(ORDER_DOWN, 2, OP_HAMMER_READ, 1'b0, OP_READ, 1'b0));
    cmd.param.hammer_count = 16'd5;
    faults.delete();
    for (int f = 0; f < 8; f++) begin
      faults.push_back('{addr: rnd() % Words, bit_index: rnd() % IoW, value: 1'b1});
    end
    place_faults();
    predict(1'b1);
    reruns = 0;
    ready_random = 1'b1;
    run_march(MODE_RAW, 1'b1);
    check_records("hammer");
    check_counts("hammer");
    // A rerun replays accesses, which the operation count includes
    check_window((reruns == 0) ? 7 * RawWords : 0, expected.size(), "hammer");
    $display("%s: hammer run %0d reruns", NAME, reruns);
    cmd.param.hammer_count = 16'd16;
    load_march_cm();

    // Production run with the fail stream held: four kept, the rest dropped and counted
    faults.delete();
    for (int f = 0; f < 8; f++)
    faults.push_back('{addr: rnd() % Words, bit_index: rnd() % IoW, value: 1'b1});
    place_faults();
    predict(1'b1);
    drops = 0;
    @(negedge clk);
    fail_ready   = 1'b0;
    ready_random = 1'b0;
    begin
      int unsigned guard;
      @(negedge clk);
      cmd.mode  = MODE_RAW;
      cmd.diag  = 1'b0;
      cmd.start = 1'b1;
      @(negedge clk);
      cmd.start = 1'b0;
      credit = 1;
      next_elem = 0;
      hub_running = 1'b1;
      guard = 0;
      while (!(rsp.done && !rsp.busy) && (guard < 200 * RawWords)) begin
        @(negedge clk);
        guard++;
      end
      hub_running = 1'b0;
      cmd.elem_valid = 1'b0;
    end
    if (drops != expected.size() - QueueDepth)
      error($sformatf("%0d drops, expected %0d", drops, expected.size() - QueueDepth));
    reg_read(6'd2, data);
    if (data != expected.size() - QueueDepth) error($sformatf("DROP_COUNT %0d", data));
    reg_read(6'd1, data);
    if (data != expected.size()) error($sformatf("FAIL_COUNT %0d with drops", data));
    check_counts("production drop");
    fail_ready = 1'b1;
    idle(QueueDepth + 4);
    expected = expected[0:QueueDepth-1];
    check_records("production drop");
    cmd.mode = MODE_FUNC;
    idle(4);

    // Core reset in the middle of a run with records in flight, then a start in the first cycle
    // after it
    begin
      @(negedge clk);
      cmd.mode  = MODE_RAW;
      cmd.start = 1'b1;
      @(negedge clk);
      cmd.start = 1'b0;
      credit = 1;
      next_elem = 0;
      hub_running = 1'b1;
      idle(RawWords + 17);
      rst_n = 1'b0;
      hub_running = 1'b0;
      cmd.elem_valid = 1'b0;
      idle(2);
      if (rsp.busy || rsp.done || fail_valid || rsp.reg_rd_valid) error("collar active in reset");
      if (func_rsp.rd_ready || func_rsp.wr_ready) error("functional ready high in reset");
    end
    faults.delete();
    place_faults();
    predict(1'b1);
    records.delete();
    run_march(MODE_RAW, 1'b0, 1'b1);
    check_records("after a reset");
    check_window(10 * RawWords, 0, "after a reset");
    check_cleared(1'b1);

    run_count_tests();

    // Functional traffic after the tests: contents left by March C-
    u_main.clear_faults();
    for (int n = 0; n < 16; n++) begin
      // Always below the depth, which the port asserts on
      addr = rnd() % Words;
      @(negedge clk);
      func_req = '0;
      func_req.rd_valid = 1'b1;
      func_req.rd_addr = 16'(addr);
      @(posedge clk);
      if (!func_rsp.rd_ready) error("functional read not accepted after the test");
      @(negedge clk);
      func_req = '0;
      repeat (Lat - 1) @(negedge clk);
      if (!func_rsp.rd_valid || func_rsp.rd_data != '0)
        error($sformatf("functional read of %0d after March C- gave %h", addr, func_rsp.rd_data));
    end

    $display("%s: %0d errors", NAME, errors);
    done = 1'b1;
  end

endmodule
