// Collar port, comparator and failure capture of one shape, checked against a logical reference.
module tb_amb_collar_port_harness
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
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
  localparam int unsigned SpareWords = int'(SHAPE.spare_words);
  localparam int unsigned RawWords = shape_raw_words(SHAPE);
  localparam int unsigned SpareMacroWords = (SpareRows > 0) ? SpareRows * Mux : 1;
  localparam int unsigned Lat = int'(SHAPE.read_lat);
  localparam int unsigned RowSlots = (SpareRows > 0) ? SpareRows : 1;
  localparam int unsigned CamEntries = (SpareWords > 0) ? SpareWords : 1;
  localparam int unsigned ShiftW = (SpareCols > 0) ? clog2u(SpareCols + 1) : 1;
  localparam int unsigned QueueDepth = 4;
  localparam bit Dual = (SHAPE.port == PORT_1R1W);
  // ECC lanes; a shape without ECC is one lane of plain data bits
  localparam bit Ecc = shape_has_ecc(SHAPE);
  localparam int unsigned FuncW = shape_func_w(SHAPE);
  localparam int unsigned FuncLat = shape_func_lat(SHAPE);
  localparam int unsigned Lanes = shape_lanes(SHAPE);
  localparam int unsigned LaneDataW = Ecc ? ecc_data_w(SHAPE.ecc) : DataW;
  localparam int unsigned LaneW = Ecc ? shape_lane_w(SHAPE) : DataW;
  localparam int unsigned LaneBytes = (LaneDataW + 7) / 8;

  // DUT SIGNALS
  logic rst_n;
  amb_mode_e mode;
  logic func_en;
  logic diag;
  logic clear;
  logic [RowSlots-1:0] spare_row_valid;
  logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr;
  logic [DataW-1:0][ShiftW-1:0] io_rd_shift;
  logic [IoW-1:0][ShiftW-1:0] io_wr_shift;
  logic [CamEntries-1:0] cam_valid;
  logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr;
  logic test_valid;
  amb_test_op_t test_op;
  logic test_capture;
  logic test_busy;
  logic test_rd_valid;
  amb_test_rd_t test_rd;
  logic test_rd_raw;
  logic test_rd_capture;
  amb_func_req_t func_req;
  amb_func_rsp_t func_rsp;
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  amb_mem_req_t spare_req;
  amb_mem_rsp_t spare_rsp;

  logic cmp_valid;
  logic cmp_cmp;
  logic cmp_fail;
  logic [MAX_IO_W-1:0] cmp_bits;
  amb_test_tag_t cmp_tag;
  logic cmp_capture;

  logic fail_valid;
  amb_fail_t fail;
  logic fail_ready;
  logic [7:0] queue_free;
  logic cmp_resolved;
  logic op_failed;
  logic fail_drop;

  amb_ecc_inject_t inject;
  logic inject_armed;
  logic inject_taken;
  amb_ecc_event_t ecc_event;

  // DUT
  amb_collar_port #(
      .SHAPE(SHAPE)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode),
      .func_en         (func_en),
      .test_hold       (1'b0),
      .spare_row_valid (spare_row_valid),
      .spare_row_addr  (spare_row_addr),
      .io_rd_shift     (io_rd_shift),
      .io_wr_shift     (io_wr_shift),
      .cam_valid       (cam_valid),
      .cam_addr        (cam_addr),
      .test_valid      (test_valid),
      .test_op         (test_op),
      .test_capture    (test_capture),
      .test_busy       (test_busy),
      .test_rd_valid   (test_rd_valid),
      .test_rd         (test_rd),
      .test_rd_raw     (test_rd_raw),
      .test_rd_capture (test_rd_capture),
      .func_req        (func_req),
      .func_rsp        (func_rsp),
      .mem_req         (mem_req),
      .mem_rsp         (mem_rsp),
      .spare_req       (spare_req),
      .spare_rsp       (spare_rsp),
      .online          ('0),
      .repair_hold     (1'b0),
      .online_busy     (),
      .online_err      (),
      .online_pass     (),
      .online_passes   (),
      .online_err_valid(),
      .online_err_addr (),
      .online_misr_exp (),
      .online_misr_obs (),
      .inject          (inject),
      .inject_armed    (inject_armed),
      .inject_taken    (inject_taken),
      .ecc_event       (ecc_event)
  );

  amb_compare #(
      .SHAPE(SHAPE)
  ) u_compare (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (test_rd_valid),
      .in_rd      (test_rd),
      .in_raw     (test_rd_raw),
      .in_capture (test_rd_capture),
      .out_valid  (cmp_valid),
      .out_cmp    (cmp_cmp),
      .out_fail   (cmp_fail),
      .out_bits   (cmp_bits),
      .out_tag    (cmp_tag),
      .out_capture(cmp_capture)
  );

  amb_fail_capture #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(5),
      .DEPTH    (QueueDepth)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .diag        (diag),
      .clear       (clear),
      .in_valid    (cmp_valid),
      .in_cmp      (cmp_cmp),
      .in_fail     (cmp_fail),
      .in_bits     (cmp_bits),
      .in_tag      (cmp_tag),
      .in_capture  (cmp_capture),
      .fail_valid  (fail_valid),
      .fail        (fail),
      .fail_ready  (fail_ready),
      .queue_free  (queue_free),
      .cmp_resolved(cmp_resolved),
      .op_failed   (op_failed),
      .fail_drop   (fail_drop)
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

  // RANDOM AND PATTERNS
  int unsigned rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic logic [MAX_IO_W-1:0] rnd_wide();
    logic [MAX_IO_W-1:0] value;
    for (int k = 0; k < (MAX_IO_W + 31) / 32; k++) value[32*k+:32] = rnd();
    return value;
  endfunction

  function automatic logic [IoW-1:0] pattern(int unsigned addr, int unsigned salt);
    logic [IoW-1:0] value;
    int unsigned h;
    h = (addr + 1) * 32'h9E37_79B1 ^ salt * 32'h85EB_CA6B;
    for (int i = 0; i < int'(IoW); i++) begin
      h ^= h << 13;
      h ^= h >> 17;
      h ^= h << 5;
      value[i] = h[7];
    end
    return value;
  endfunction

  // Physical placement from the scramble rule: row bit i is logical row bit perm[i], inverted
  // where the invert mask is set; spare words follow the main rows.
  function automatic int unsigned phys_row(int unsigned addr);
    int unsigned row;
    int unsigned result;
    row = addr / Mux;
    result = row;
    for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
      result[i] = row[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
    end
    return result;
  endfunction

  function automatic int unsigned phys_addr(int unsigned addr);
    return phys_row(addr) * Mux + addr % Mux;
  endfunction

  // REFERENCE CODE
  // A shape without ECC passes its data bits through.
  localparam amb_ecc_e RefCode = Ecc ? SHAPE.ecc : ECC_D16;
  localparam int unsigned RefDataW = Lanes * ecc_data_w(RefCode);
  localparam int unsigned RefCodeW = Lanes * (ecc_data_w(RefCode) + ecc_check_w(RefCode));

  typedef amb_ecc_ref_pkg::amb_ecc_ref#(RefCode, Lanes) code_ref;

  typedef struct {
    logic [FuncW-1:0] data;
    logic corrected;
    logic uncorrectable;
    int unsigned lane;
    logic [ECC_SYN_W-1:0] syndrome;
  } decoded_t;

  function automatic logic [ECC_SYN_W-1:0] code_column(int unsigned i);
    return code_ref::column(i);
  endfunction

  // Stored bits of a functional data word, every lane
  function automatic logic [DataW-1:0] encode(logic [FuncW-1:0] data);
    if (!Ecc) return DataW'(data);
    return DataW'(code_ref::encode(RefDataW'(data)));
  endfunction

  function automatic decoded_t decode(logic [DataW-1:0] word);
    code_ref::decoded_t value;
    decoded_t result;
    result = '{default: '0};
    result.data = FuncW'(word);
    if (!Ecc) return result;
    value = code_ref::decode(RefCodeW'(word));
    result.data = FuncW'(value.data);
    result.corrected = value.corrected;
    result.uncorrectable = value.uncorrectable;
    result.lane = value.lane;
    result.syndrome = value.syndrome;
    return result;
  endfunction

  // Lane enables of a write: the byte enable of each lane's lowest byte
  function automatic logic [Lanes-1:0] lane_enables(logic [MAX_BE_W-1:0] be);
    logic [Lanes-1:0] enables;
    for (int l = 0; l < int'(Lanes); l++) enables[l] = SHAPE.whole_word || be[l*LaneBytes];
    return enables;
  endfunction

  function automatic logic [MAX_BE_W-1:0] lane_bytes(logic [Lanes-1:0] enables);
    logic [MAX_BE_W-1:0] be;
    be = '0;
    for (int b = 0; b < int'(Lanes * LaneBytes); b++) be[b] = enables[b/LaneBytes];
    return be;
  endfunction

  // Stored-bit inversions of the armed injection within its lane
  function automatic logic [LaneW-1:0] inject_bits(amb_ecc_inject_t value);
    logic [LaneW-1:0] bits;
    bits = '0;
    for (int p = 0; p < 2; p++) if (value.pos_valid[p]) bits[value.pos[p]] = 1'b1;
    return bits;
  endfunction

  // REFERENCE
  logic [IoW-1:0] ref_mem[RawWords];

  typedef struct {
    int unsigned due;
    logic [DataW-1:0] data;  // stored bits
    int unsigned addr;
  } func_read_t;

  func_read_t read_queue[$];
  amb_fail_t records[$];
  int unsigned cycle;
  int unsigned resolved_count;
  int unsigned drop_count;
  int unsigned failed_count;
  int unsigned func_reads_done;
  int unsigned ready_in_test;
  int unsigned reads_corrected;
  int unsigned reads_uncorrectable;
  int unsigned injections_taken;
  amb_ecc_event_t last_event;

  task automatic error(string text);
    errors++;
    $display("ERROR %s cycle %0d: %s", NAME, cycle, text);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      if (func_rsp.rd_ready || func_rsp.wr_ready || func_rsp.rd_valid || test_rd_valid || fail_valid)
        error("port active in reset");
      if (inject_taken || ecc_event.valid) error("ECC outputs active in reset");
    end else begin
      if (func_req.rd_valid && func_rsp.rd_ready) begin
        int unsigned addr;
        addr = int'(func_req.rd_addr) % Words;
        read_queue.push_back('{due: cycle + FuncLat, data: ref_mem[addr][DataW-1:0], addr: addr
                             });
      end
      if (func_req.wr_valid && func_rsp.wr_ready) begin
        int unsigned addr;
        logic [Lanes-1:0] enables;
        logic [DataW-1:0] code;
        logic take;
        addr = int'(func_req.wr_addr) % Words;
        if (Ecc) begin
          enables = lane_enables(func_req.wr_be);
          code = encode(func_req.wr_data[FuncW-1:0]);
          take = inject_armed && (int'(inject.lane) < int'(Lanes)) && enables[inject.lane];
          if (take) code[inject.lane*LaneW+:LaneW] ^= inject_bits(inject);
          for (int i = 0; i < int'(DataW); i++) if (enables[i/LaneW]) ref_mem[addr][i] = code[i];
          if (inject_taken != take)
            error($sformatf(
                  "write of %0d: injection taken %0d, expected %0d", addr, inject_taken, take));
          if (take) begin
            injections_taken++;
            inject_armed <= 1'b0;
          end
        end else begin
          for (int i = 0; i < int'(DataW); i++) begin
            if (func_req.wr_be[i/8]) ref_mem[addr][i] = func_req.wr_data[i];
          end
        end
      end else if (inject_taken) begin
        error("injection taken with no functional write");
      end
      if (!Ecc && (inject_taken || ecc_event.valid || func_rsp.rd_corrected ||
                   func_rsp.rd_uncorrectable))
        error("ECC output set on a shape without ECC");
      if (ecc_event.valid && !func_rsp.rd_valid) error("ECC event with no functional read data");
      if (func_rsp.rd_valid) begin
        if (read_queue.size() == 0) begin
          error("functional read data with no read outstanding");
        end else begin
          func_read_t expect_read;
          decoded_t   expect_data;
          expect_read = read_queue.pop_front();
          expect_data = decode(expect_read.data);
          if (expect_read.due != cycle)
            error($sformatf(
                  "read of %0d returned at %0d, due %0d", expect_read.addr, cycle, expect_read.due
                  ));
          if (func_rsp.rd_data != MAX_DATA_W'(expect_data.data))
            error($sformatf(
                  "read of %0d gave %h, expected %h",
                  expect_read.addr,
                  func_rsp.rd_data,
                  expect_data.data
                  ));
          if ((func_rsp.rd_corrected != expect_data.corrected) ||
              (func_rsp.rd_uncorrectable != expect_data.uncorrectable))
            error($sformatf(
                  "read of %0d flagged corrected %0d uncorrectable %0d, expected %0d %0d",
                  expect_read.addr,
                  func_rsp.rd_corrected,
                  func_rsp.rd_uncorrectable,
                  expect_data.corrected,
                  expect_data.uncorrectable
                  ));
          if (ecc_event.valid != (expect_data.corrected || expect_data.uncorrectable)) begin
            error($sformatf("read of %0d: ECC event %0d", expect_read.addr, ecc_event.valid));
          end else if (ecc_event.valid) begin
            if (ecc_event.online || (ecc_event.ue != expect_data.uncorrectable) ||
                (int'(ecc_event.addr) != expect_read.addr) ||
                (int'(ecc_event.lane) != expect_data.lane) ||
                (ecc_event.syndrome != expect_data.syndrome))
              error($sformatf(
                    "read of %0d: event online %0d ue %0d address %0d lane %0d syndrome %h, expected ue %0d lane %0d syndrome %h",
                    expect_read.addr,
                    ecc_event.online,
                    ecc_event.ue,
                    ecc_event.addr,
                    ecc_event.lane,
                    ecc_event.syndrome,
                    expect_data.uncorrectable,
                    expect_data.lane,
                    expect_data.syndrome
                    ));
          end
          if (ecc_event.valid) last_event = ecc_event;
          if (expect_data.corrected) reads_corrected++;
          if (expect_data.uncorrectable) reads_uncorrectable++;
          func_reads_done++;
        end
      end
      if ((read_queue.size() != 0) && (read_queue[0].due < cycle)) begin
        error($sformatf(
              "read of %0d due at %0d never returned", read_queue[0].addr, read_queue[0].due));
        void'(read_queue.pop_front());
      end
      if ((mode != MODE_FUNC) && (func_rsp.rd_ready || func_rsp.wr_ready)) ready_in_test++;
      if (!Dual && (func_rsp.rd_ready != func_rsp.wr_ready)) error("SP ready differs");
      if (fail_valid && fail_ready) records.push_back(fail);
      if (cmp_resolved) resolved_count++;
      if (fail_drop) drop_count++;
      if (op_failed) failed_count++;
    end
    cycle++;
  end

  // DRIVERS
  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic func_idle();
    func_req = '0;
  endtask

  // One cycle of random functional requests. Bits above the shape's widths carry noise.
  // Every shape here has a power-of-two depth, so the address bits below the width always name
  // a word and no request trips the port's assertion on addresses at or above the depth.
  task automatic func_random(int unsigned addr_span, int unsigned load);
    @(negedge clk);
    func_req = rnd_wide();
    func_req.wr_data = MAX_DATA_W'(rnd_wide());
    func_req.wr_be = MAX_BE_W'(rnd());
    // ECC shapes write whole lanes, and an injection is armed now and then
    if (Ecc) begin
      func_req.wr_be = (func_req.wr_be & ~lane_bytes('1)) | lane_bytes(Lanes'(rnd()));
      if (!inject_armed && (rnd() % 32 == 0))
        arm(rnd() % Lanes, 2'(rnd()), rnd() % LaneW, rnd() % LaneW);
    end
    func_req.rd_addr  = 16'(rnd() % addr_span * (Words / addr_span)) | 16'(rnd() & ~(Words - 1));
    func_req.wr_addr  = 16'(rnd() % addr_span * (Words / addr_span)) | 16'(rnd() & ~(Words - 1));
    func_req.rd_valid = (rnd() % 100) < load;
    func_req.wr_valid = (rnd() % 100) < load;
    if (!Dual && func_req.rd_valid && func_req.wr_valid) begin
      if (rnd() % 2 == 0) func_req.rd_valid = 1'b0;
      else func_req.wr_valid = 1'b0;
    end
  endtask

  task automatic arm(int unsigned lane, logic [1:0] valid, int unsigned pos0, int unsigned pos1);
    inject.lane = ECC_LANE_W'(lane);
    inject.pos_valid = valid;
    inject.pos[0] = ECC_POS_W'(pos0);
    inject.pos[1] = ECC_POS_W'(pos1);
    inject_armed = 1'b1;
  endtask

  task automatic func_write(int unsigned addr, logic [DataW-1:0] data, logic [MAX_BE_W-1:0] be);
    @(negedge clk);
    func_req = '0;
    func_req.wr_valid = 1'b1;
    func_req.wr_addr = 16'(addr);
    func_req.wr_data = MAX_DATA_W'(data);
    func_req.wr_be = be;
    @(posedge clk);
    if (!func_rsp.wr_ready) error("functional write not accepted");
  endtask

  task automatic func_read(int unsigned addr);
    @(negedge clk);
    func_req = '0;
    func_req.rd_valid = 1'b1;
    func_req.rd_addr = 16'(addr);
    @(posedge clk);
    if (!func_rsp.rd_ready) error("functional read not accepted");
  endtask

  task automatic func_drain();
    @(negedge clk);
    func_idle();
    idle(Lat + 2);
  endtask

  // One test access in the next cycle; the caller ends a burst with test_end.
  task automatic test_issue(logic rd, logic wr, int unsigned addr, logic [IoW-1:0] data,
                            logic [IoW-1:0] expect_data, logic cmp, int unsigned elem,
                            int unsigned op, int unsigned repeat_idx, logic op_last);
    @(negedge clk);
    test_set(rd, wr, addr, data, expect_data, cmp, elem, op, repeat_idx, op_last);
  endtask

  task automatic test_set(logic rd, logic wr, int unsigned addr, logic [IoW-1:0] data,
                          logic [IoW-1:0] expect_data, logic cmp, int unsigned elem,
                          int unsigned op, int unsigned repeat_idx, logic op_last);
    test_valid = 1'b1;
    test_op = '0;
    test_op.rd = rd;
    test_op.wr = wr;
    test_op.cmp = cmp;
    test_op.wr_data = MAX_IO_W'(data);
    test_op.exp_data = MAX_IO_W'(expect_data);
    test_op.tag.elem = ELEM_IDX_W'(elem);
    test_op.tag.op = OP_IDX_W'(op);
    test_op.tag.addr = MAX_RAW_ADDR_W'(addr);
    test_op.tag.repeat_idx = HAMMER_W'(repeat_idx);
    test_op.tag.op_last = op_last;
    if (wr) begin
      if (mode == MODE_RAW) ref_mem[addr] = data;
      else ref_mem[addr][DataW-1:0] = data[DataW-1:0];
    end
  endtask

  task automatic test_end();
    @(negedge clk);
    test_valid = 1'b0;
    test_op = '0;
  endtask

  task automatic test_write(int unsigned addr, logic [IoW-1:0] data);
    test_issue(1'b0, 1'b1, addr, data, '0, 1'b0, 0, 0, 0, 1'b1);
  endtask

  task automatic test_read(int unsigned addr, logic [IoW-1:0] expect_data, int unsigned elem,
                           int unsigned op);
    test_issue(1'b1, 1'b0, addr, '0, expect_data, 1'b1, elem, op, 0, 1'b1);
  endtask

  // Compare and capture follow the read by the macro latency plus three stages.
  task automatic test_drain();
    test_end();
    idle(Lat + 8);
  endtask

  task automatic expect_records(int unsigned count, string what);
    if (records.size() != count)
      error($sformatf("%s: %0d records, expected %0d", what, records.size(), count));
  endtask

  task automatic check_record(amb_fail_t got, int unsigned addr, logic [IoW-1:0] bits,
                              int unsigned elem, int unsigned op, int unsigned first, string what);
    if (got.collar != 6'd5) error($sformatf("%s: collar %0d", what, got.collar));
    if (int'(got.addr) != addr)
      error($sformatf("%s: address %0d, expected %0d", what, got.addr, addr));
    if (got.fail_bits != MAX_IO_W'(bits))
      error($sformatf("%s: bits %h, expected %h", what, got.fail_bits, bits));
    if (int'(got.elem) != elem)
      error($sformatf("%s: element %0d, expected %0d", what, got.elem, elem));
    if (int'(got.op) != op) error($sformatf("%s: operation %0d, expected %0d", what, got.op, op));
    if (int'(got.first_repeat) != first)
      error($sformatf("%s: first repeat %0d, expected %0d", what, got.first_repeat, first));
  endtask

  task automatic set_mode(amb_mode_e value);
    @(negedge clk);
    mode = value;
  endtask

  function automatic logic [IoW-1:0] bit_mask(int unsigned index);
    logic [IoW-1:0] value;
    value = '0;
    value[index] = 1'b1;
    return value;
  endfunction

  // ECC CASES
  task automatic expect_event(logic ue, int unsigned lane, logic [ECC_SYN_W-1:0] syndrome,
                              int unsigned corrected_before, int unsigned uncorrectable_before,
                              string what);
    if (reads_corrected - corrected_before != (ue ? 0 : 1) ||
        reads_uncorrectable - uncorrectable_before != (ue ? 1 : 0))
      error($sformatf(
            "%s: %0d corrected and %0d uncorrectable reads",
            what,
            reads_corrected - corrected_before,
            reads_uncorrectable - uncorrectable_before
            ));
    if (last_event.ue != ue || int'(last_event.lane) != lane || last_event.syndrome != syndrome)
      error($sformatf(
            "%s: event ue %0d lane %0d syndrome %h, expected %0d %0d %h",
            what,
            last_event.ue,
            last_event.lane,
            last_event.syndrome,
            ue,
            lane,
            syndrome
            ));
  endtask

  // Another stored bit of the same lane
  function automatic int unsigned other_bit(int unsigned index);
    return index / LaneW * LaneW + (index % LaneW + 1 + rnd() % (LaneW - 1)) % LaneW;
  endfunction

  task automatic ecc_cases();
    int unsigned addr;
    int unsigned lane;
    int unsigned pos;
    int unsigned other;
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    int unsigned taken_before;
    logic [DataW-1:0] value;
    logic [DataW-1:0] code;

    @(negedge clk);
    inject_armed = 1'b0;

    // Write and read back: the macro holds the codeword, the read is clean
    addr = rnd() % Words;
    value = DataW'(rnd_wide());
    code = encode(value[FuncW-1:0]);
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_write(addr, value, '1);
    func_read(addr);
    func_drain();
    if (u_main.peek(phys_addr(addr)) [DataW-1:0] != code)
      error("stored word is not the codeword of the written data");
    if (reads_corrected != corrected_before || reads_uncorrectable != uncorrectable_before)
      error("clean codeword read with an error flag");

    // One stored bit inverted is corrected, with that bit's column as syndrome
    pos = rnd() % DataW;
    u_main.inject_stuck(phys_addr(addr), pos, !code[pos]);
    ref_mem[addr][pos] = !code[pos];
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_read(addr);
    func_drain();
    expect_event(1'b0, pos / LaneW, code_column(pos % LaneW), corrected_before,
                 uncorrectable_before, "one stored bit inverted");

    // A second one in the same lane is uncorrectable
    other = other_bit(pos);
    u_main.inject_stuck(phys_addr(addr), other, !code[other]);
    ref_mem[addr][other] = !code[other];
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_read(addr);
    func_drain();
    expect_event(1'b1, pos / LaneW, code_column(pos % LaneW) ^ code_column(other % LaneW),
                 corrected_before, uncorrectable_before, "two stored bits of a lane inverted");
    u_main.clear_faults();
    ref_mem[addr] = u_main.peek(phys_addr(addr));

    // A corrected low lane and an uncorrectable high lane report the high lane
    if (Lanes > 1) begin
      pos   = rnd() % LaneW;
      other = (Lanes - 1) * LaneW + rnd() % LaneW;
      u_main.inject_stuck(phys_addr(addr), pos, !code[pos]);
      u_main.inject_stuck(phys_addr(addr), other, !code[other]);
      other = other_bit(other);
      u_main.inject_stuck(phys_addr(addr), other, !code[other]);
      ref_mem[addr][DataW-1:0] = u_main.read_cell(phys_addr(addr)) [DataW-1:0];
      uncorrectable_before = reads_uncorrectable;
      func_read(addr);
      func_drain();
      if (reads_uncorrectable != uncorrectable_before + 1 || !last_event.ue ||
          int'(last_event.lane) != Lanes - 1)
        error("uncorrectable high lane not reported over a corrected low lane");
      u_main.clear_faults();
      ref_mem[addr] = u_main.peek(phys_addr(addr));
    end

    // Injection: a write without the armed lane leaves it armed, the next write of the lane
    // takes it and stores the codeword with the position inverted
    lane = Lanes - 1;
    pos  = rnd() % LaneW;
    @(negedge clk);
    arm(lane, 2'b01, pos, 0);
    taken_before = injections_taken;
    if (Lanes > 1 && !SHAPE.whole_word) begin
      func_write(addr, ~value, lane_bytes(1));
      func_drain();
      if (!inject_armed || injections_taken != taken_before)
        error("injection taken by a write of another lane");
    end
    func_write(addr, value, '1);
    func_drain();
    if (inject_armed || injections_taken != taken_before + 1) error("injection not taken");
    code = encode(value[FuncW-1:0]);
    code[lane*LaneW+pos] = !code[lane*LaneW+pos];
    if (u_main.peek(phys_addr(addr)) [DataW-1:0] != code)
      error("injected write not stored with its position inverted");
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_read(addr);
    func_drain();
    expect_event(1'b0, lane, code_column(pos), corrected_before, uncorrectable_before,
                 "one injected position");

    // Two positions make the lane uncorrectable, two equal ones invert the bit once
    other = other_bit(pos);
    @(negedge clk);
    arm(lane, 2'b11, pos, other);
    func_write(addr, value, '1);
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_read(addr);
    func_drain();
    expect_event(1'b1, lane, code_column(pos) ^ code_column(other), corrected_before,
                 uncorrectable_before, "two injected positions");

    @(negedge clk);
    arm(lane, 2'b11, other, other);
    func_write(addr, value, '1);
    corrected_before = reads_corrected;
    uncorrectable_before = reads_uncorrectable;
    func_read(addr);
    func_drain();
    expect_event(1'b0, lane, code_column(other), corrected_before, uncorrectable_before,
                 "two equal injected positions");
    if (injections_taken != taken_before + 3) error("injections taken not counted once each");
  endtask

  // SEQUENCE
  initial begin
    int unsigned resolved_before;
    int unsigned reads_before;
    int unsigned main_rd;
    int unsigned main_wr;
    int unsigned spare_rd;
    int unsigned spare_wr;
    int unsigned addr;
    int unsigned bit_index;
    logic [IoW-1:0] value;
    logic [DataW-1:0] code;

    rng = SEED * 32'h2545_F491 + 1;
    done = 1'b0;
    errors = 0;
    // A falling edge applies the asynchronous reset to flops that start from random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    mode = MODE_FUNC;
    func_en = 1'b0;
    diag = 1'b0;
    clear = 1'b0;
    spare_row_valid = '0;
    spare_row_addr = '0;
    io_rd_shift = '0;
    io_wr_shift = '0;
    cam_valid = '0;
    cam_addr = '0;
    test_valid = 1'b0;
    test_op = '0;
    test_capture = 1'b1;
    fail_ready = 1'b1;
    func_req = '0;
    inject = '0;
    inject_armed = 1'b0;
    reads_corrected = 0;
    reads_uncorrectable = 0;
    injections_taken = 0;
    for (int a = 0; a < int'(RawWords); a++) ref_mem[a] = '0;

    // Ready low in reset and until func_en
    func_req.rd_valid = 1'b1;
    func_req.wr_valid = !Dual ? 1'b0 : 1'b1;
    idle(3);
    if (func_rsp.rd_ready || func_rsp.wr_ready) error("ready high in reset");
    rst_n = 1'b1;
    idle(4);
    if (func_rsp.rd_ready || func_rsp.wr_ready) error("ready high before func_en");
    if (u_main.rd_count != 0 || u_main.wr_count != 0) error("macro accessed before func_en");
    func_idle();
    func_en = 1'b1;
    @(posedge clk);
    if (!func_rsp.rd_ready || !func_rsp.wr_ready) error("ready low after func_en");

    // Back-to-back functional traffic on a few hot words, then over the whole depth
    for (int n = 0; n < 600; n++) func_random(8, 95);
    for (int n = 0; n < 600; n++) func_random(Words, 90);
    func_drain();
    if (read_queue.size() != 0) error("functional reads outstanding after traffic");
    $display("%s: %0d functional reads checked", NAME, func_reads_done);

    // Reset in mid-traffic loses the reads in flight, and the first cycle after it takes an access
    for (int n = 0; n < 50; n++) func_random(Words, 90);
    main_rd = u_main.rd_count;
    main_wr = u_main.wr_count;
    rst_n   = 1'b0;
    for (int n = 0; n < 3; n++) func_random(Words, 100);
    if (u_main.rd_count != main_rd || u_main.wr_count != main_wr) error("macro accessed in reset");
    rst_n = 1'b1;
    @(posedge clk);
    if (func_rsp.rd_ready || func_rsp.wr_ready) error("ready high in the first cycle after reset");
    for (int n = 0; n < 200; n++) func_random(Words, 90);
    func_drain();
    if (read_queue.size() != 0) error("functional reads outstanding after the reset");

    // Physical placement of what was written
    for (int n = 0; n < 64; n++) begin
      addr = rnd() % Words;
      if (u_main.peek(phys_addr(addr)) != IoW'(ref_mem[addr][DataW-1:0]))
        error($sformatf("word %0d not at physical %0d", addr, phys_addr(addr)));
    end

    // ECC: stored codeword, corrected and uncorrectable reads, injection
    if (Ecc) ecc_cases();

    // Test mode holds ready low and keeps functional requests off the macro
    main_rd = u_main.rd_count;
    main_wr = u_main.wr_count;
    reads_before = func_reads_done;
    set_mode(MODE_RAW);
    for (int n = 0; n < 40; n++) func_random(Words, 100);
    func_drain();
    if (ready_in_test != 0) error("functional ready high in test mode");
    if (u_main.rd_count != main_rd || u_main.wr_count != main_wr)
      error("functional access reached the macro in test mode");
    if (func_reads_done != reads_before) error("functional read data in test mode");

    // Raw writes over main and spare rows, back to back, then reads with compare. An armed
    // injection stays armed through test writes.
    resolved_before = resolved_count;
    if (Ecc) arm(0, 2'b01, 0, 0);
    spare_rd = u_spare.rd_count;
    spare_wr = u_spare.wr_count;
    for (int a = 0; a < int'(RawWords); a++) test_write(a, pattern(a, 1));
    for (int a = 0; a < int'(RawWords); a++) test_read(a, pattern(a, 1), 1, 0);
    test_drain();
    expect_records(0, "fault-free raw reads");
    if (Ecc) begin
      if (!inject_armed) error("injection taken by a test write");
      @(negedge clk);
      inject_armed = 1'b0;
    end
    if (resolved_count - resolved_before != RawWords)
      error($sformatf("%0d reads resolved, expected %0d", resolved_count - resolved_before, RawWords
            ));
    if (u_spare.wr_count - spare_wr != RawWords - Words) error("spare-row macro write count");
    if (u_spare.rd_count - spare_rd != RawWords - Words) error("spare-row macro read count");
    for (int a = 0; a < int'(Words); a++) begin
      if (u_main.peek(phys_addr(a)) != pattern(a, 1))
        error($sformatf("raw word %0d not at physical %0d", a, phys_addr(a)));
    end
    for (int a = int'(Words); a < int'(RawWords); a++) begin
      if (u_spare.peek(a - Words) != pattern(a, 1))
        error($sformatf("raw spare word %0d not in the spare-row macro", a));
    end

    // Stuck bit in the main array: exactly one record
    addr = rnd() % Words;
    bit_index = rnd() % IoW;
    value = pattern(addr, 1);
    u_main.inject_stuck(phys_addr(addr), bit_index, !value[bit_index]);
    for (int a = 0; a < int'(RawWords); a++) test_read(a, pattern(a, 1), 2, 1);
    test_drain();
    expect_records(1, "stuck bit in the main array");
    if (records.size() == 1) check_record(records[0], addr, bit_mask(bit_index), 2, 1, 0, "stuck");
    records.delete();
    u_main.clear_faults();

    // Stuck bit in the spare-row macro, found in raw mode
    if (SpareRows > 0) begin
      addr = RawWords - 1;
      bit_index = IoW - 1;
      value = pattern(addr, 1);
      u_spare.inject_stuck(addr - Words, bit_index, !value[bit_index]);
      for (int a = int'(Words) - 1; a < int'(RawWords); a++) test_read(a, pattern(a, 1), 3, 2);
      test_drain();
      expect_records(1, "stuck bit in a spare row");
      if (records.size() == 1)
        check_record(records[0], addr, bit_mask(bit_index), 3, 2, 0, "spare stuck");
      records.delete();
      u_spare.clear_faults();
    end

    // Hammer read: failing repeats 3 and 5 merge into one record
    resolved_before = resolved_count;
    addr = rnd() % Words;
    for (int r = 0; r < 8; r++) begin
      value = pattern(addr, 1);
      if (r == 3) value[1] = !value[1];
      if (r == 5) value[4] = !value[4];
      test_issue(1'b1, 1'b0, addr, '0, value, 1'b1, 4, 3, r, r == 7);
    end
    for (int r = 0; r < 5; r++)
    test_issue(1'b1, 1'b0, addr, '0, pattern(addr, 1), 1'b1, 4, 4, r, r == 4);
    test_drain();
    expect_records(1, "hammer read");
    if (records.size() == 1)
      check_record(records[0], addr, bit_mask(1) | bit_mask(4), 4, 3, 3, "hammer");
    if (resolved_count - resolved_before != 2) error("hammer reads not resolved once each");
    records.delete();

    // Capture disabled: resolved, not recorded
    resolved_before = resolved_count;
    test_capture = 1'b0;
    addr = rnd() % Words;
    test_read(addr, ~pattern(addr, 1), 5, 0);
    test_drain();
    test_capture = 1'b1;
    expect_records(0, "capture disabled");
    if (resolved_count - resolved_before != 1) error("read with capture off not resolved");

    // Production mode drops at a full queue
    fail_ready = 1'b0;
    resolved_before = failed_count;
    for (int k = 0; k < 6; k++) test_read(k, ~pattern(k, 1), 6, k);
    test_drain();
    if (queue_free != 0) error($sformatf("queue_free %0d with a full queue", queue_free));
    if (drop_count != 2) error($sformatf("%0d drops, expected 2", drop_count));
    if (failed_count - resolved_before != 6) error("failing operations not counted");
    @(negedge clk);
    fail_ready = 1'b1;
    idle(QueueDepth + 2);
    expect_records(4, "records after a full queue");
    for (int k = 0; k < 4 && k < int'(records.size()); k++)
    check_record(records[k], k, '1, 6, k, 0, "queued");
    if (queue_free != QueueDepth) error("queue not empty after draining");
    records.delete();

    // Reset with failing reads in the compare pipeline and the queue, then a read right after it
    fail_ready = 1'b0;
    for (int k = 0; k < 3; k++) test_read(k, ~pattern(k, 1), 9, k);
    test_end();
    idle(Lat + 3);
    rst_n = 1'b0;
    fail_ready = 1'b1;
    test_read(3, ~pattern(3, 1), 9, 3);
    @(negedge clk);
    rst_n = 1'b1;
    test_set(1'b1, 1'b0, 4, '0, ~pattern(4, 1), 1'b1, 9, 4, 0, 1'b1);
    test_drain();
    if (queue_free != QueueDepth) error("queue not empty after reset and one record");
    expect_records(1, "records across a reset");
    if (records.size() == 1) check_record(records[0], 4, '1, 9, 4, 0, "after reset");
    records.delete();

    // Repaired mode compares the data bits only and leaves the spare IOs alone
    if (SpareCols > 0) begin
      addr  = rnd() % Words;
      value = pattern(addr, 1);
      u_main.inject_stuck(phys_addr(addr), DataW, !value[DataW]);
      set_mode(MODE_REPAIRED);
      test_read(addr, IoW'(value[DataW-1:0]), 7, 0);
      test_write(addr, ~value);
      test_read(addr, IoW'(~value[DataW-1:0]), 7, 1);
      test_drain();
      expect_records(0, "stuck spare IO in repaired mode");
      if (u_main.peek(phys_addr(addr)) != {value[IoW-1:DataW], ~value[DataW-1:0]})
        error("repaired-mode write touched a spare IO");
      records.delete();
      set_mode(MODE_RAW);
      value = ref_mem[addr];
      test_read(addr, value, 7, 2);
      test_drain();
      expect_records(1, "stuck spare IO in raw mode");
      if (records.size() == 1) check_record(records[0], addr, bit_mask(DataW), 7, 2, 0, "raw IO");
      records.delete();
      u_main.clear_faults();
    end

    // Back to functional: ready waits for the last test read
    addr = rnd() % Words;
    test_issue(1'b1, 1'b0, addr, '0, ref_mem[addr], 1'b1, 8, 0, 0, 1'b1);
    @(negedge clk);
    test_valid = 1'b0;
    mode = MODE_FUNC;
    @(posedge clk);
    if (func_rsp.rd_ready) error("ready high while a test read is in flight");
    idle(Lat + 1);
    if (!func_rsp.rd_ready) error("ready low after the test read returned");
    ready_in_test = 0;
    for (int a = 0; a < 32; a++) func_read(rnd() % Words);
    func_drain();
    expect_records(0, "functional traffic");

    // Loaded repair: spare row, spare column shift and spare word
    if (SpareRows > 0) begin
      addr = rnd() % Words;
      spare_wr = u_spare.wr_count;
      @(negedge clk);
      spare_row_valid[SpareRows-1] = 1'b1;
      spare_row_addr[SpareRows-1] = MAX_ROW_W'(phys_row(addr));
      value = pattern(addr, 9);
      func_write(addr, value[DataW-1:0], '1);
      func_read(addr);
      func_drain();
      if (u_spare.wr_count != spare_wr + 1) error("row-hit write missed the spare-row macro");
      if (u_spare.peek((SpareRows - 1) * Mux + addr % Mux) [DataW-1:0] != encode(value[FuncW-1:0]))
        error("row-hit write not in the spare-row slot");
      if (u_main.peek(phys_addr(addr)) [DataW-1:0] == encode(value[FuncW-1:0]))
        error("row-hit write reached the main array");
      spare_row_valid = '0;
      ref_mem[addr]   = u_main.peek(phys_addr(addr));
    end

    if (SpareCols > 0) begin
      addr  = rnd() % Words;
      value = pattern(addr, 11);
      @(negedge clk);
      for (int i = 0; i < int'(DataW); i++) io_rd_shift[i] = ShiftW'(i >= 3 ? 1 : 0);
      for (int p = 0; p < int'(IoW); p++) io_wr_shift[p] = ShiftW'(p >= 4 ? 1 : 0);
      code = encode(value[FuncW-1:0]);
      u_main.inject_stuck(phys_addr(addr), 3, !code[3]);
      func_write(addr, value[DataW-1:0], '1);
      func_read(addr);
      func_drain();
      for (int i = 3; i < int'(DataW); i++) begin
        if (u_main.peek(phys_addr(addr)) [i+1] != code[i]) error("shifted write not one IO up");
      end
      @(negedge clk);
      io_rd_shift = '0;
      io_wr_shift = '0;
      u_main.clear_faults();
      ref_mem[addr] = u_main.peek(phys_addr(addr));
    end

    if (SpareWords > 0) begin
      addr = rnd() % Words;
      @(negedge clk);
      cam_valid[SpareWords-1] = 1'b1;
      cam_addr[SpareWords-1]  = 16'(addr);
      for (int i = 0; i < int'(IoW); i++) u_main.inject_stuck(phys_addr(addr), i, 1'b1);
      value = pattern(addr, 13);
      func_write(addr, value[DataW-1:0], '1);
      func_write(addr, ~value[DataW-1:0], Ecc ? lane_bytes(1) : MAX_BE_W'(1));
      func_read(addr);
      func_drain();
      @(negedge clk);
      cam_valid = '0;
      u_main.clear_faults();
      ref_mem[addr] = u_main.peek(phys_addr(addr));
    end

    if (read_queue.size() != 0) error("functional reads outstanding at the end");
    if (Ecc) begin
      $display("%s: %0d corrected and %0d uncorrectable reads, %0d injections", NAME,
               reads_corrected, reads_uncorrectable, injections_taken);
      if (reads_corrected == 0 || reads_uncorrectable == 0 || injections_taken == 0)
        error("random traffic left a class of ECC outcome unseen");
    end
    $display("%s: %0d errors", NAME, errors);
    done = 1'b1;
  end

endmodule
