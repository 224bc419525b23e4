// Collar macro port: functional and test muxing, repair steering and read return.
module amb_collar_port
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter type func_req_t = amb_func_req_t,
    parameter type func_rsp_t = amb_func_rsp_t,
    parameter type mem_req_t = amb_mem_req_t,
    parameter type mem_rsp_t = amb_mem_rsp_t,
    localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1,
    localparam int unsigned CamEntries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1,
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned IoW = shape_io_w(SHAPE),
    localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1
) (
    input logic clk,
    input logic rst_n,
    // Mode, held by the collar
    input amb_mode_e mode,
    input logic func_en,
    input logic test_hold,  // engine busy
    // Repair state
    input logic [RowSlots-1:0] spare_row_valid,
    input logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr,
    input logic [DataW-1:0][ShiftW-1:0] io_rd_shift,
    input logic [IoW-1:0][ShiftW-1:0] io_wr_shift,
    input logic [CamEntries-1:0] cam_valid,
    input logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr,
    // Test accesses from the engine
    input logic test_valid,
    input amb_test_op_t test_op,
    input logic test_capture,
    output logic test_busy,
    // Test read return
    output logic test_rd_valid,
    output amb_test_rd_t test_rd,
    output logic test_rd_raw,
    output logic test_rd_capture,
    // Functional side
    input func_req_t func_req,
    output func_rsp_t func_rsp,
    // Main and spare-row macros
    output mem_req_t mem_req,
    input mem_rsp_t mem_rsp,
    output mem_req_t spare_req,
    input mem_rsp_t spare_rsp,
    // Online transparent test
    input amb_online_ctl_t online,
    input logic repair_hold,  // repair apply
    output logic online_busy,
    output logic online_err,
    output logic online_pass,
    output logic [15:0] online_passes,
    output logic online_err_valid,
    output logic [MAX_RAW_ADDR_W-1:0] online_err_addr,
    output logic [31:0] online_misr_exp,
    output logic [31:0] online_misr_obs,
    output logic [15:0] scrub_writes,
    output logic [15:0] scrub_demands,
    output logic [15:0] scrub_drops,
    // ECC error injection and decoded read errors, unused without ECC
    /* verilator lint_off UNUSEDSIGNAL */
    input amb_ecc_inject_t inject,  // armed injection: lane and positions
    input logic inject_armed,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic inject_taken,  // pulse: an accepted functional write took the injection
    output amb_ecc_event_t ecc_event  // registered together with the functional read data
);

  localparam int unsigned AddrW = shape_addr_w(SHAPE);
  localparam int unsigned RawAddrW = shape_raw_addr_w(SHAPE);
  localparam int unsigned Lat = int'(SHAPE.read_lat);
  localparam int unsigned BeW = shape_be_w(SHAPE);
  localparam bit Dual = (SHAPE.port == PORT_1R1W);

  // Stored codewords on an ECC shape, with the lane as write granule
  localparam bit Ecc = shape_has_ecc(SHAPE);
  localparam int unsigned FuncW = shape_func_w(SHAPE);
  localparam int unsigned GranW = shape_gran_w(SHAPE);
  localparam int unsigned Grans = shape_grans(SHAPE);

  // Word CAM lookups, one per source address
  localparam int unsigned LookTest = 0;
  localparam int unsigned LookOnline = 1;
  localparam int unsigned LookFuncRd = 2;
  localparam int unsigned LookFuncWr = 3;
  localparam int unsigned Lookups = 4;

  // Test port register entry
  typedef struct packed {
    logic valid;
    logic raw;
    logic capture;
    amb_test_op_t op;
  } test_reg_t;

  // Read in flight, aligned with the macro latency
  typedef struct packed {
    logic func;
    logic test;
    logic first;  // online first read
    logic second;  // online second read
    logic spare;
    logic raw;
    logic capture;
    logic cmp;
    logic cam_hit;
    logic [DataW-1:0] cam_data;
    logic held;  // functional read of the held word
    logic [Grans-1:0] held_mask;
    logic [DataW-1:0] held_data;
    logic [IoW-1:0] exp_data;
    amb_test_tag_t tag;
    logic [AddrW-1:0] addr;  // logical word address, ECC shapes only
  } rd_pipe_t;

  test_reg_t test_q;
  rd_pipe_t [Lat-1:0] rd_pipe_q;
  rd_pipe_t rd_pipe_d;
  rd_pipe_t rd_ret;

  logic func_mode;
  logic open_base;
  logic usable;
  logic running_q;
  logic rd_want;
  logic wr_want;
  logic rd_ready;
  logic wr_ready;
  logic func_rd_go;
  logic func_wr_go;
  logic func_wr_mem;
  logic sel_test;
  logic test_rd_pending;

  logic steal;
  logic rd_order_hold;
  logic wr_held_hit;
  logic rd_held_hit;
  logic [Grans-1:0] rd_snap_mask;
  logic [DataW-1:0] rd_snap_data;
  logic eng_rd_go;
  logic eng_rd_first;
  logic eng_wr_go;
  logic [AddrW-1:0] eng_addr;
  logic [DataW-1:0] eng_wr_data;
  logic [Grans-1:0] eng_wr_gran;
  logic [DataW-1:0] eng_wr_mask;
  logic [Grans-1:0] first_ce;
  logic [Grans-1:0] first_ue;
  logic rsp_corrected;
  logic [AddrW-1:0] rsp_addr;

  logic rd_go;
  logic wr_go;
  logic rd_bypass;
  logic wr_bypass;
  logic [MAX_RAW_ADDR_W-1:0] rd_log_addr;
  logic [MAX_RAW_ADDR_W-1:0] wr_log_addr;
  logic [IoW-1:0] wr_data_in;
  logic [IoW-1:0] wr_mask_in;
  logic [IoW-1:0] be_mask;
  logic [Grans-1:0] func_gran;
  logic [DataW-1:0] func_wr_mask;
  logic [DataW-1:0] func_wr_bits;

  logic rd_spare;
  logic wr_spare;
  logic [MAX_ROW_W-1:0] rd_row;
  logic [MAX_ROW_W-1:0] wr_row;
  logic [2:0] rd_col;
  logic [2:0] wr_col;
  logic [MAX_WORD_ADDR_W-1:0] rd_phys;
  logic [MAX_WORD_ADDR_W-1:0] wr_phys;

  logic rd_row_hit;
  logic wr_row_hit;
  logic [SPARE_ADDR_W-1:0] rd_spare_addr;
  logic [SPARE_ADDR_W-1:0] wr_spare_addr;
  logic [IoW-1:0] wr_data_out;
  logic [IoW-1:0] wr_mask_out;

  logic [Lookups-1:0][MAX_WORD_ADDR_W-1:0] cam_look_addr;
  logic [Lookups-1:0] cam_look_hit;
  logic [Lookups-1:0][CamEntries-1:0] cam_look_entry;
  logic rd_cam_hit;
  logic [CamEntries-1:0] rd_cam_entry;
  logic [DataW-1:0] rd_cam_data;
  logic wr_cam_hit;
  logic [CamEntries-1:0] wr_cam_entry;

  logic rd_to_spare;
  logic wr_to_spare;
  logic rd_to_main;
  logic wr_to_main;

  logic [IoW-1:0] ret_io;
  logic [DataW-1:0] ret_steered;
  logic [DataW-1:0] ret_data;
  logic [DataW-1:0] ret_held_bits;
  logic [DataW-1:0] func_data;
  logic [DataW-1:0] first_data;

  // READY
  // Test accesses own the macro from the test register until their reads have returned.
  always_comb begin
    test_rd_pending = 1'b0;
    for (int s = 0; s < Lat; s++) test_rd_pending |= rd_pipe_q[s].test;
  end

  // The port stays closed in reset and in the first cycle after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Online test shares the port in functional and online mode. A steal closes both readies, and
  // a 1R1W read also waits behind an older write.
  assign test_busy = test_q.valid || test_rd_pending;
  assign func_mode = (mode == MODE_FUNC) || (mode == MODE_ONLINE);
  assign usable = running_q && func_mode && !test_hold && !test_busy && !repair_hold;
  assign open_base = usable && func_en;
  assign rd_want = func_req.rd_valid && open_base;
  assign wr_want = func_req.wr_valid && open_base;
  assign rd_ready = open_base && !steal && !rd_order_hold;
  assign wr_ready = open_base && !steal;
  assign func_rd_go = func_req.rd_valid && rd_ready;
  assign func_wr_go = func_req.wr_valid && wr_ready;
  assign func_wr_mem = func_wr_go && !wr_held_hit;

  // TRANSPARENT ENGINE
  amb_transparent #(
      .SHAPE(SHAPE)
  ) u_transparent (
      .clk          (clk),
      .rst_n        (rst_n),
      .online       (online),
      .usable       (usable),
      .rd_want      (rd_want),
      .rd_addr      (func_req.rd_addr[AddrW-1:0]),
      .rd_accept    (func_rd_go),
      .wr_want      (wr_want),
      .wr_addr      (func_req.wr_addr[AddrW-1:0]),
      .wr_data      (func_wr_bits),
      .wr_gran      (func_gran),
      .wr_accept    (func_wr_go),
      .steal        (steal),
      .rd_order_hold(rd_order_hold),
      .wr_held_hit  (wr_held_hit),
      .rd_held_hit  (rd_held_hit),
      .rd_snap_mask (rd_snap_mask),
      .rd_snap_data (rd_snap_data),
      .eng_rd_go    (eng_rd_go),
      .eng_rd_first (eng_rd_first),
      .eng_wr_go    (eng_wr_go),
      .eng_addr     (eng_addr),
      .eng_wr_data  (eng_wr_data),
      .eng_wr_gran  (eng_wr_gran),
      .first_ret    (rd_ret.first),
      .second_ret   (rd_ret.second),
      .first_data   (first_data),
      .ret_data     (ret_data),
      .first_ce     (first_ce),
      .first_ue     (first_ue),
      .rsp_corrected(rsp_corrected),
      .rsp_addr     (rsp_addr),
      .busy         (online_busy),
      .err          (online_err),
      .pass         (online_pass),
      .passes       (online_passes),
      .err_valid    (online_err_valid),
      .err_addr     (online_err_addr),
      .misr_exp     (online_misr_exp),
      .misr_obs     (online_misr_obs),
      .wb_count     (scrub_writes),
      .demand_count (scrub_demands),
      .drop_count   (scrub_drops)
  );

  // TEST PORT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_q <= '0;
    end else begin
      test_q.valid <= test_valid && (test_op.rd || test_op.wr);
      test_q.raw <= (mode == MODE_RAW);
      test_q.capture <= test_capture;
      test_q.op <= test_op;
      if (!test_valid) begin
        test_q.op.rd  <= 1'b0;
        test_q.op.wr  <= 1'b0;
        test_q.op.cmp <= 1'b0;
      end
    end
  end

  // FUNCTIONAL, ONLINE AND TEST MUX
  // The test select comes from the test register. Online accesses come from the engine's own
  // registers, so the functional request passes one mux level on each side.
  assign sel_test = test_q.valid;

  // Engine write mask: every bit, or the scrub's write-back lanes
  for (genvar i = 0; i < DataW; i++) begin : g_eng_mask
    assign eng_wr_mask[i] = eng_wr_gran[i/GranW];
  end

  // Functional write mask: bytes, or lanes on an ECC shape
  for (genvar i = 0; i < IoW; i++) begin : g_be
    if (i < DataW) begin : g_data
      assign be_mask[i] = func_wr_mask[i];
    end else begin : g_spare
      assign be_mask[i] = 1'b0;
    end
  end

  always_comb begin
    if (sel_test) begin
      rd_go = test_q.op.rd;
      rd_bypass = test_q.raw;
      rd_log_addr = MAX_RAW_ADDR_W'(test_q.op.tag.addr[RawAddrW-1:0]);
    end else if (eng_rd_go) begin
      rd_go = 1'b1;
      rd_bypass = 1'b0;
      rd_log_addr = MAX_RAW_ADDR_W'(eng_addr);
    end else begin
      rd_go = func_rd_go;
      rd_bypass = 1'b0;
      rd_log_addr = MAX_RAW_ADDR_W'(func_req.rd_addr[AddrW-1:0]);
    end
  end

  always_comb begin
    if (sel_test) begin
      wr_go = test_q.op.wr;
      wr_bypass = test_q.raw;
      wr_log_addr = MAX_RAW_ADDR_W'(test_q.op.tag.addr[RawAddrW-1:0]);
      if (test_q.raw) begin
        wr_data_in = test_q.op.wr_data[IoW-1:0];
        wr_mask_in = '1;
      end else begin
        wr_data_in = IoW'(test_q.op.wr_data[DataW-1:0]);
        wr_mask_in = IoW'({DataW{1'b1}});
      end
    end else if (eng_wr_go) begin
      wr_go = 1'b1;
      wr_bypass = 1'b0;
      wr_log_addr = MAX_RAW_ADDR_W'(eng_addr);
      wr_data_in = IoW'(eng_wr_data);
      wr_mask_in = IoW'(eng_wr_mask);
    end else begin
      wr_go = func_wr_mem;
      wr_bypass = 1'b0;
      wr_log_addr = MAX_RAW_ADDR_W'(func_req.wr_addr[AddrW-1:0]);
      wr_data_in = IoW'(func_wr_bits);
      wr_mask_in = be_mask;
    end
  end

  // ADDRESS SCRAMBLE
  amb_addr_scramble #(
      .SHAPE(SHAPE)
  ) u_rd_scramble (
      .log_addr (rd_log_addr),
      .spare    (rd_spare),
      .row      (rd_row),
      .col      (rd_col),
      .phys_addr(rd_phys)
  );

  amb_addr_scramble #(
      .SHAPE(SHAPE)
  ) u_wr_scramble (
      .log_addr (wr_log_addr),
      .spare    (wr_spare),
      .row      (wr_row),
      .col      (wr_col),
      .phys_addr(wr_phys)
  );

  // REPAIR STEERING
  amb_repair_steer #(
      .SHAPE(SHAPE)
  ) u_repair_steer (
      .spare_row_valid(spare_row_valid),
      .spare_row_addr (spare_row_addr),
      .io_rd_shift    (io_rd_shift),
      .io_wr_shift    (io_wr_shift),
      .rd_bypass      (rd_bypass),
      .rd_row         (rd_row),
      .rd_col         (rd_col),
      .rd_row_hit     (rd_row_hit),
      .rd_spare_addr  (rd_spare_addr),
      .wr_bypass      (wr_bypass),
      .wr_row         (wr_row),
      .wr_col         (wr_col),
      .wr_row_hit     (wr_row_hit),
      .wr_spare_addr  (wr_spare_addr),
      .wr_data_in     (wr_data_in),
      .wr_mask_in     (wr_mask_in),
      .wr_data_out    (wr_data_out),
      .wr_mask_out    (wr_mask_out),
      .rd_data_in     (ret_io),
      .rd_data_out    (ret_steered)
  );

  // WORD CAM
  // Each source address has its own lookup and the source select only picks the result, so a
  // functional valid that decides the online steal does not wait for the CAM compare of the
  // address it selects. A test or online access reads and writes one address.
  assign cam_look_addr[LookTest]   = MAX_WORD_ADDR_W'(test_q.op.tag.addr[RawAddrW-1:0]);
  assign cam_look_addr[LookOnline] = MAX_WORD_ADDR_W'(eng_addr);
  assign cam_look_addr[LookFuncRd] = MAX_WORD_ADDR_W'(func_req.rd_addr[AddrW-1:0]);
  assign cam_look_addr[LookFuncWr] = MAX_WORD_ADDR_W'(func_req.wr_addr[AddrW-1:0]);

  amb_word_cam #(
      .SHAPE  (SHAPE),
      .LOOKUPS(Lookups)
  ) u_word_cam (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(cam_valid),
      .entry_addr (cam_addr),
      .look_addr  (cam_look_addr),
      .look_hit   (cam_look_hit),
      .look_entry (cam_look_entry),
      .rd_entry   (rd_cam_entry),
      .rd_data    (rd_cam_data),
      .wr_en      (wr_go),
      .wr_entry   (wr_cam_entry),
      .wr_data    (wr_data_in[DataW-1:0]),
      .wr_mask    (wr_mask_in[DataW-1:0])
  );

  // Late select, in the order of the source mux. Raw test accesses bypass the CAM.
  always_comb begin
    if (sel_test) begin
      rd_cam_hit   = !test_q.raw && cam_look_hit[LookTest];
      rd_cam_entry = test_q.raw ? '0 : cam_look_entry[LookTest];
    end else if (eng_rd_go) begin
      rd_cam_hit   = cam_look_hit[LookOnline];
      rd_cam_entry = cam_look_entry[LookOnline];
    end else begin
      rd_cam_hit   = cam_look_hit[LookFuncRd];
      rd_cam_entry = cam_look_entry[LookFuncRd];
    end
  end

  always_comb begin
    if (sel_test) begin
      wr_cam_hit   = !test_q.raw && cam_look_hit[LookTest];
      wr_cam_entry = test_q.raw ? '0 : cam_look_entry[LookTest];
    end else if (eng_wr_go) begin
      wr_cam_hit   = cam_look_hit[LookOnline];
      wr_cam_entry = cam_look_entry[LookOnline];
    end else begin
      wr_cam_hit   = cam_look_hit[LookFuncWr];
      wr_cam_entry = cam_look_entry[LookFuncWr];
    end
  end

  // MACRO REQUESTS
  // A raw access goes by address to the main or spare-row macro. Any other access is served by
  // the word CAM on a hit and touches neither macro, else goes to the spare-row macro on a row hit.
  // One at or above the depth touches neither macro.
  assign rd_to_spare = rd_go && (rd_bypass ? rd_spare : (rd_row_hit && !rd_cam_hit));
  assign wr_to_spare = wr_go && (wr_bypass ? wr_spare : (wr_row_hit && !wr_cam_hit));
  assign rd_to_main  = rd_go && !rd_spare && (rd_bypass || (!rd_row_hit && !rd_cam_hit));
  assign wr_to_main  = wr_go && !wr_spare && (wr_bypass || (!wr_row_hit && !wr_cam_hit));

  always_comb begin
    mem_req = '0;
    mem_req.rd_en = rd_to_main;
    mem_req.rd_addr = rd_phys;
    mem_req.wr_en = wr_to_main;
    mem_req.wr_addr = wr_phys;
    mem_req.wr_data = MAX_IO_W'(wr_data_out);
    mem_req.wr_mask = MAX_IO_W'(wr_mask_out);

    spare_req = '0;
    spare_req.rd_en = rd_to_spare;
    spare_req.rd_addr = rd_bypass ? rd_phys : MAX_WORD_ADDR_W'(rd_spare_addr);
    spare_req.wr_en = wr_to_spare;
    spare_req.wr_addr = wr_bypass ? wr_phys : MAX_WORD_ADDR_W'(wr_spare_addr);
    spare_req.wr_data = MAX_IO_W'(wr_data_out);
    spare_req.wr_mask = MAX_IO_W'(wr_mask_out);
  end

  // READ PIPELINE
  // Row hit, CAM data and the held word's state as of the read's cycle are registered here and
  // travel with the read to line up with the macro.
  always_comb begin
    rd_pipe_d = '0;
    rd_pipe_d.func = func_rd_go && !sel_test;
    rd_pipe_d.test = sel_test && test_q.op.rd;
    rd_pipe_d.first = eng_rd_go && !sel_test && eng_rd_first;
    rd_pipe_d.second = eng_rd_go && !sel_test && !eng_rd_first;
    rd_pipe_d.spare = rd_to_spare;
    rd_pipe_d.raw = rd_bypass;
    rd_pipe_d.capture = test_q.capture;
    rd_pipe_d.cmp = sel_test && test_q.op.rd && test_q.op.cmp;
    rd_pipe_d.cam_hit = rd_cam_hit;
    rd_pipe_d.cam_data = rd_cam_data;
    rd_pipe_d.held = func_rd_go && rd_held_hit;
    rd_pipe_d.held_mask = rd_snap_mask;
    rd_pipe_d.held_data = rd_snap_data;
    rd_pipe_d.exp_data = test_q.op.exp_data[IoW-1:0];
    rd_pipe_d.tag = test_q.op.tag;
    rd_pipe_d.addr = rd_log_addr[AddrW-1:0] & {AddrW{Ecc}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_q <= '0;
    end else begin
      rd_pipe_q[0] <= rd_pipe_d;
      for (int s = 1; s < Lat; s++) rd_pipe_q[s] <= rd_pipe_q[s-1];
    end
  end

  // READ RETURN
  // A functional read of the held word takes the bytes written since the window opened from the
  // save register, and the rest from the macro, which still held the original then.
  assign rd_ret   = rd_pipe_q[Lat-1];
  assign ret_io   = rd_ret.spare ? spare_rsp.rd_data[IoW-1:0] : mem_rsp.rd_data[IoW-1:0];
  assign ret_data = rd_ret.cam_hit ? rd_ret.cam_data : ret_steered;

  for (genvar i = 0; i < DataW; i++) begin : g_held_bits
    assign ret_held_bits[i] = rd_ret.held && rd_ret.held_mask[i/GranW];
  end

  assign func_data = (ret_data & ~ret_held_bits) | (rd_ret.held_data & ret_held_bits);

  // ECC
  // Functional writes are encoded after acceptance, so every store holds a codeword. Functional
  // reads are decoded after the steering and the held-word select, and data, flags and error
  // event are registered, which adds one cycle to the read latency.
  if (Ecc) begin : g_ecc
    localparam int unsigned FuncBeW = shape_func_be_w(SHAPE);

    logic rd_valid;
    logic [FuncW-1:0] rd_data;
    logic rd_corrected;
    logic rd_uncorrectable;

    amb_collar_ecc #(
        .SHAPE   (SHAPE),
        .rd_ret_t(rd_pipe_t)
    ) u_ecc (
        .clk             (clk),
        .rst_n           (rst_n),
        .wr_data         (func_req.wr_data[FuncW-1:0]),
        .wr_be           (func_req.wr_be[FuncBeW-1:0]),
        .wr_go           (func_wr_go),
        .wr_lane_en      (func_gran),
        .wr_mask         (func_wr_mask),
        .wr_code         (func_wr_bits),
        .inject          (inject),
        .inject_armed    (inject_armed),
        .inject_taken    (inject_taken),
        .rd_ret          (rd_ret),
        .rd_code         (func_data),
        .rd_fixed        (first_data),
        .rd_lane_ce      (first_ce),
        .rd_lane_ue      (first_ue),
        .rd_valid        (rd_valid),
        .rd_data         (rd_data),
        .rd_corrected    (rd_corrected),
        .rd_uncorrectable(rd_uncorrectable),
        .ecc_event       (ecc_event)
    );

    // A corrected response, with its read's address from the event register, asks for a scrub.
    assign rsp_corrected = rd_corrected;
    assign rsp_addr = ecc_event.addr[AddrW-1:0];

    always_comb begin
      func_rsp = '0;
      func_rsp.rd_ready = rd_ready;
      func_rsp.wr_ready = wr_ready;
      func_rsp.rd_valid = rd_valid;
      func_rsp.rd_corrected = rd_corrected;
      func_rsp.rd_uncorrectable = rd_uncorrectable;
      func_rsp.rd_data = MAX_DATA_W'(rd_data);
    end
  end else begin : g_no_ecc
    // A macro without write mask takes every functional write as a whole word.
    assign func_gran = SHAPE.whole_word ? '1 : func_req.wr_be[BeW-1:0];

    for (genvar i = 0; i < DataW; i++) begin : g_mask
      assign func_wr_mask[i] = func_gran[i/GranW];
    end

    assign func_wr_bits = func_req.wr_data[DataW-1:0];
    assign first_data = ret_data;
    assign first_ce = '0;
    assign first_ue = '0;
    assign rsp_corrected = 1'b0;
    assign rsp_addr = '0;
    assign inject_taken = 1'b0;
    assign ecc_event = '0;

    // The read address travels for the ECC error event only, so here it stays 0 and has no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_addr;
    assign unused_addr = ^rd_ret.addr;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      func_rsp = '0;
      func_rsp.rd_ready = rd_ready;
      func_rsp.wr_ready = wr_ready;
      func_rsp.rd_valid = rd_ret.func;
      func_rsp.rd_data = MAX_DATA_W'(func_data);
    end
  end

  always_comb begin
    test_rd = '0;
    test_rd.cmp = rd_ret.cmp;
    test_rd.rd_data = rd_ret.raw ? MAX_IO_W'(ret_io) : MAX_IO_W'(ret_data);
    test_rd.exp_data = MAX_IO_W'(rd_ret.exp_data);
    test_rd.tag = rd_ret.tag;
  end

  assign test_rd_valid = rd_ret.test;
  assign test_rd_raw = rd_ret.raw;
  assign test_rd_capture = rd_ret.capture;

  // FUNCTIONAL WAIT
  // Cycles each functional request has waited while the port was open to it.
  logic [1:0] rd_wait_q;
  logic [1:0] wr_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      rd_wait_q <= (rd_want && !func_rd_go) ? ((rd_wait_q == 2'd3) ? 2'd3 : rd_wait_q + 2'd1) : '0;
      wr_wait_q <= (wr_want && !func_wr_go) ? ((wr_wait_q == 2'd3) ? 2'd3 : wr_wait_q + 2'd1) : '0;
    end
  end

  // ASSERTIONS
  // Single-expression forms first, for reuse in the formal wrapper.
  // Checked at the clock edge, so a random state before the first reset is never judged.
  always @(posedge clk) begin
    if (rst_n) begin
      // A request presented in cycle t is taken by t + 2
      assert (!(rd_want && !func_rd_go && (rd_wait_q >= 2'd2)));
      assert (!(wr_want && !func_wr_go && (wr_wait_q >= 2'd2)));
      // A functional write to the held word never reaches a macro or the CAM
      assert (!(wr_held_hit && func_wr_go && wr_go && !eng_wr_go && !sel_test));
      // Online and functional accesses never meet on one macro port
      assert (!(eng_rd_go && func_rd_go));
      assert (!(eng_wr_go && func_wr_go));
      assert (Dual || !((eng_rd_go || eng_wr_go) && (func_rd_go || func_wr_go)));
      // Online accesses only outside test use
      assert (!((eng_rd_go || eng_wr_go) && sel_test));
    end
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  if (SHAPE.port == PORT_SP) begin : g_sp_assert
    assert property (@(posedge clk) disable iff (!rst_n) !(mem_req.rd_en && mem_req.wr_en));
    assert property (@(posedge clk) disable iff (!rst_n) !(spare_req.rd_en && spare_req.wr_en));
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_go && wr_go));
    assert property (@(posedge clk) disable iff (!rst_n) func_rsp.rd_ready == func_rsp.wr_ready);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (func_rd_go || func_wr_go) |-> func_mode && func_en && !test_busy && !repair_hold);
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_to_main && rd_to_spare));
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_to_main && wr_to_spare));
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ret.func && rd_ret.test));
  assert property (@(posedge clk) disable iff (!rst_n)
      test_valid |-> (mode == MODE_RAW) || (mode == MODE_REPAIRED));
  assert property (@(posedge clk) disable iff (!rst_n) !(test_valid && test_op.rd && test_op.wr));
  assert property (@(posedge clk) disable iff (!rst_n) rd_cam_hit == |rd_cam_entry);
  assert property (@(posedge clk) disable iff (!rst_n) wr_cam_hit == |wr_cam_entry);

  // Functional wait under online test: presented in t, taken by t + 2
  assert property (@(posedge clk) disable iff (!rst_n) rd_want && !func_rd_go && $past(
      rd_want && !func_rd_go
  ) |=> !rd_want || func_rd_go);
  assert property (@(posedge clk) disable iff (!rst_n) wr_want && !func_wr_go && $past(
      wr_want && !func_wr_go
  ) |=> !wr_want || func_wr_go);
  assert property (@(posedge clk) disable iff (!rst_n) rd_wait_q <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) wr_wait_q <= 2'd2);

  if (!Ecc) begin : g_no_ecc_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        !inject_taken && !ecc_event.valid && !func_rsp.rd_corrected && !func_rsp.rd_uncorrectable);
  end

  // A functional write to the held word stays off the macro
  assert property (@(posedge clk) disable iff (!rst_n) func_wr_go && wr_held_hit |-> !func_wr_mem);

  // Functional addresses at or above the depth are undefined, so an accepted one is an error
  assert property (@(posedge clk) disable iff (!rst_n)
      func_rd_go |-> {1'b0, func_req.rd_addr[AddrW-1:0]} < (AddrW + 1)'(SHAPE.words))
  else $error("amb_collar_port: functional read at or above the depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      func_wr_go |-> {1'b0, func_req.wr_addr[AddrW-1:0]} < (AddrW + 1)'(SHAPE.words))
  else $error("amb_collar_port: functional write at or above the depth");
  /* verilator lint_on SYNCASYNCNET */

endmodule
