// Collar around one SRAM: link decode, test engine, macro port, compare, capture, analysis and repair.
module amb_collar
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned COLLAR_ID = 0,
    parameter type func_req_t = amb_func_req_t,
    parameter type func_rsp_t = amb_func_rsp_t,
    parameter type mem_req_t = amb_mem_req_t,
    parameter type mem_rsp_t = amb_mem_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    // Hub link
    input  amb_cmd_t  cmd,
    output amb_rsp_t  rsp,
    output logic      fail_valid,
    output amb_fail_t fail,
    input  logic      fail_ready,
    // Functional side
    input  func_req_t func_req,
    output func_rsp_t func_rsp,
    // Main and spare-row macros
    output mem_req_t  mem_req,
    input  mem_rsp_t  mem_rsp,
    output mem_req_t  spare_req,
    input  mem_rsp_t  spare_rsp
);

  localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1;
  localparam int unsigned CamEntries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1;
  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1;
  // A diagnostic address starts only with room for its reads and for every read still owed,
  // which at one access per cycle is up to ReadsOwed (take to resolve, with the engine's
  // registered room). The queue takes both, so an at-speed run never stalls on an empty queue.
  localparam int unsigned ReadsOwed = 7 + int'(SHAPE.read_lat);
  localparam int unsigned QueueDepth = ReadsOwed + ELEM_OPS;

  // Collar register window
  localparam logic [COLLAR_REG_W-1:0] RegState = 8'd0;
  localparam logic [COLLAR_REG_W-1:0] RegFailCount = 8'd1;
  localparam logic [COLLAR_REG_W-1:0] RegDropCount = 8'd2;
  localparam logic [COLLAR_REG_W-1:0] RegOpCount = 8'd3;
  localparam logic [COLLAR_REG_W-1:0] RegElemCount = 8'd4;
  localparam logic [COLLAR_REG_W-1:0] RegRepairResult = 8'd5;
  localparam logic [COLLAR_REG_W-1:0] RegRepairActive = 8'd6;
  localparam logic [COLLAR_REG_W-1:0] RegResultRow = 8'd8;  // + k, k < 4
  localparam logic [COLLAR_REG_W-1:0] RegResultCol = 8'd12;  // + k, k < 4
  localparam logic [COLLAR_REG_W-1:0] RegResultWord = 8'd16;  // + k, k < 8
  localparam logic [COLLAR_REG_W-1:0] RegActiveRow = 8'd24;
  localparam logic [COLLAR_REG_W-1:0] RegActiveCol = 8'd28;
  localparam logic [COLLAR_REG_W-1:0] RegActiveWord = 8'd32;
  localparam logic [COLLAR_REG_W-1:0] RegOnlineState = 8'd40;
  localparam logic [COLLAR_REG_W-1:0] RegOnlineError = 8'd41;
  localparam logic [COLLAR_REG_W-1:0] RegOnlineExp = 8'd42;
  localparam logic [COLLAR_REG_W-1:0] RegOnlineObs = 8'd43;
  localparam logic [COLLAR_REG_W-1:0] RegEccState = COLLAR_REG_W'(WIN_ECC_STATE);
  localparam logic [COLLAR_REG_W-1:0] RegEccFuncRec = COLLAR_REG_W'(WIN_ECC_FUNC_REC);
  localparam logic [COLLAR_REG_W-1:0] RegEccFuncAddr = COLLAR_REG_W'(WIN_ECC_FUNC_ADDR);
  localparam logic [COLLAR_REG_W-1:0] RegEccFuncCount = COLLAR_REG_W'(WIN_ECC_FUNC_COUNT);
  localparam logic [COLLAR_REG_W-1:0] RegEccOnlineRec = COLLAR_REG_W'(WIN_ECC_ONLINE_REC);
  localparam logic [COLLAR_REG_W-1:0] RegEccOnlineAddr = COLLAR_REG_W'(WIN_ECC_ONLINE_ADDR);
  localparam logic [COLLAR_REG_W-1:0] RegEccOnlineCount = COLLAR_REG_W'(WIN_ECC_ONLINE_COUNT);
  localparam logic [COLLAR_REG_W-1:0] RegScrubWritebacks = COLLAR_REG_W'(WIN_SCRUB_WRITEBACKS);
  localparam logic [COLLAR_REG_W-1:0] RegScrubDemands = COLLAR_REG_W'(WIN_SCRUB_DEMANDS);
  localparam logic [COLLAR_REG_W-1:0] RegScrubDrops = COLLAR_REG_W'(WIN_SCRUB_DROPS);

  // SHAPE CHECK
  if (!shape_ecc_ok(SHAPE)) begin : g_ecc_error
    $fatal(1, "amb_collar %0d: ECC lanes do not fill its %0d bits", COLLAR_ID, SHAPE.data_bits);
  end

  // MODE
  amb_mode_e mode_q;
  logic func_en_q;
  logic diag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_FUNC;
      func_en_q <= 1'b0;
      diag_q <= 1'b0;
    end else begin
      mode_q <= cmd.mode;
      func_en_q <= cmd.func_en;
      diag_q <= cmd.diag;
    end
  end

  // The link's own flops close ready in the cycle the mode leaves functional. Online test keeps
  // the functional port open.
  logic func_open;
  assign func_open = func_en_q && cmd.func_en && ((cmd.mode == MODE_FUNC) || (cmd.mode == MODE_ONLINE));

  // TEST ENGINE
  logic elem_taken;
  logic engine_done;
  logic engine_busy;
  logic engine_stalled;
  logic engine_rerun;
  logic [31:0] op_count;
  logic [31:0] elem_count;
  logic test_valid;
  amb_test_op_t test_op;
  logic [7:0] queue_free;
  logic cmp_resolved;
  logic capture_en;

  amb_collar_engine #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(COLLAR_ID)
  ) u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode        (cmd.mode),
      .diag        (cmd.diag),
      .start       (cmd.start),
      .abort_run   (cmd.abort_run),
      .elem_valid  (cmd.elem_valid),
      .elem_last   (cmd.elem_last),
      .elem        (cmd.elem),
      .param       (cmd.param),
      .elem_taken  (elem_taken),
      .done        (engine_done),
      .busy        (engine_busy),
      .stalled     (engine_stalled),
      .rerun       (engine_rerun),
      .op_count    (op_count),
      .elem_count  (elem_count),
      .test_valid  (test_valid),
      .test_op     (test_op),
      .queue_free  (queue_free),
      .cmp_resolved(cmp_resolved),
      .capture_en  (capture_en)
  );

  // REPAIR REGISTER
  logic test_busy;
  logic test_rd_valid;
  amb_test_rd_t test_rd;
  logic test_rd_raw;
  logic test_rd_capture;

  logic [RowSlots-1:0] spare_row_valid;
  logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr;
  logic [DataW-1:0][ShiftW-1:0] io_rd_shift;
  logic [IoW-1:0][ShiftW-1:0] io_wr_shift;
  logic [CamEntries-1:0] cam_valid;
  logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr;
  amb_repair_t repair_active;
  logic repair_applying;
  logic chain_out_valid;
  logic chain_out;

  logic bira_busy;
  logic bira_valid;
  logic bira_repairable;
  logic bira_overflow;
  amb_repair_t bira_result;
  logic bira_uses_spare;

  assign bira_uses_spare = (|bira_result.row_valid) || (|bira_result.col_valid) ||
      (|bira_result.word_valid);

  amb_repair_reg #(
      .SHAPE(SHAPE)
  ) u_repair_reg (
      .clk            (clk),
      .rst_n          (rst_n),
      .chain_shift    (cmd.chain_shift),
      .chain_in       (cmd.chain_in),
      .chain_out_valid(chain_out_valid),
      .chain_out      (chain_out),
      .chain_capture  (cmd.chain_capture),
      .capture_result (bira_valid && bira_repairable && bira_uses_spare),
      .result         (bira_result),
      .chain_apply    (cmd.chain_apply),
      .active         (repair_active),
      .applying       (repair_applying),
      .spare_row_valid(spare_row_valid),
      .spare_row_addr (spare_row_addr),
      .io_rd_shift    (io_rd_shift),
      .io_wr_shift    (io_wr_shift),
      .cam_valid      (cam_valid),
      .cam_addr       (cam_addr)
  );

  // MACRO PORT
  logic online_busy;
  logic online_err;
  logic online_pass;
  logic [15:0] online_passes;
  logic online_err_valid;
  logic [MAX_RAW_ADDR_W-1:0] online_err_addr;
  logic [31:0] online_misr_exp;
  logic [31:0] online_misr_obs;
  logic [15:0] scrub_writes;
  logic [15:0] scrub_demands;
  logic [15:0] scrub_drops;
  amb_ecc_inject_t ecc_inject;
  logic ecc_inject_armed;
  logic ecc_inject_taken;
  amb_ecc_event_t ecc_event;

  amb_collar_port #(
      .SHAPE     (SHAPE),
      .func_req_t(func_req_t),
      .func_rsp_t(func_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode_q),
      .func_en         (func_open),
      .test_hold       (engine_busy),
      .spare_row_valid (spare_row_valid),
      .spare_row_addr  (spare_row_addr),
      .io_rd_shift     (io_rd_shift),
      .io_wr_shift     (io_wr_shift),
      .cam_valid       (cam_valid),
      .cam_addr        (cam_addr),
      .online          (cmd.online),
      .repair_hold     (repair_applying),
      .online_busy     (online_busy),
      .online_err      (online_err),
      .online_pass     (online_pass),
      .online_passes   (online_passes),
      .online_err_valid(online_err_valid),
      .online_err_addr (online_err_addr),
      .online_misr_exp (online_misr_exp),
      .online_misr_obs (online_misr_obs),
      .scrub_writes    (scrub_writes),
      .scrub_demands   (scrub_demands),
      .scrub_drops     (scrub_drops),
      .inject          (ecc_inject),
      .inject_armed    (ecc_inject_armed),
      .inject_taken    (ecc_inject_taken),
      .ecc_event       (ecc_event),
      .test_valid      (test_valid),
      .test_op         (test_op),
      .test_capture    (capture_en),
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
      .spare_rsp       (spare_rsp)
  );

  // ECC RECORDS AND INJECTION
  logic ecc_ue;
  logic ecc_ce;
  logic ecc_valid;
  logic online_ecc_err;
  logic [31:0] ecc_rd_data;

  if (shape_has_ecc(SHAPE)) begin : g_ecc
    amb_ecc_report #(
        .SHAPE(SHAPE)
    ) u_ecc_report (
        .clk           (clk),
        .rst_n         (rst_n),
        .capture       (cmd.ecc_capture),
        .online_enable (cmd.online.enable),
        .online_scrub  (cmd.online.scrub),
        .arm           (cmd.ecc_inject_arm),
        .arm_inject    (cmd.ecc_inject),
        .ce_threshold  (cmd.ecc_ce_threshold),
        .ecc_event     (ecc_event),
        .inject        (ecc_inject),
        .inject_armed  (ecc_inject_armed),
        .inject_taken  (ecc_inject_taken),
        .ecc_ue        (ecc_ue),
        .ecc_ce        (ecc_ce),
        .ecc_valid     (ecc_valid),
        .online_ecc_err(online_ecc_err),
        .rd_addr       (cmd.reg_rd_addr),
        .rd_data       (ecc_rd_data)
    );

  end else begin : g_no_ecc
    // Without ECC the port reports no error, nothing is armed, and the ECC commands have no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{cmd.ecc_capture, cmd.ecc_inject_arm, cmd.ecc_inject, cmd.ecc_ce_threshold,
                      ecc_event, ecc_inject_taken};
    /* verilator lint_on UNUSEDSIGNAL */
    assign ecc_inject = '0;
    assign ecc_inject_armed = 1'b0;
    assign ecc_ue = 1'b0;
    assign ecc_ce = 1'b0;
    assign ecc_valid = 1'b0;
    assign online_ecc_err = 1'b0;
    assign ecc_rd_data = '0;
  end

  // COMPARE
  logic cmp_valid;
  logic cmp_cmp;
  logic cmp_fail;
  logic [MAX_IO_W-1:0] cmp_bits;
  amb_test_tag_t cmp_tag;
  logic cmp_capture;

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

  // FAILURE CAPTURE
  logic op_failed;
  logic [MAX_RAW_ADDR_W-1:0] op_failed_addr;
  logic [MAX_IO_W-1:0] op_failed_bits;
  logic fail_drop;

  amb_fail_capture #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(COLLAR_ID),
      .DEPTH    (QueueDepth)
  ) u_fail_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .diag          (diag_q),
      .clear         (cmd.start),
      .in_valid      (cmp_valid),
      .in_cmp        (cmp_cmp),
      .in_fail       (cmp_fail),
      .in_bits       (cmp_bits),
      .in_tag        (cmp_tag),
      .in_capture    (cmp_capture),
      .fail_valid    (fail_valid),
      .fail          (fail),
      .fail_ready    (fail_ready),
      .queue_free    (queue_free),
      .cmp_resolved  (cmp_resolved),
      .op_failed     (op_failed),
      .op_failed_addr(op_failed_addr),
      .op_failed_bits(op_failed_bits),
      .fail_drop     (fail_drop)
  );

  // FAIL COUNTERS
  localparam int unsigned CountIndexW = COLLAR_REG_W - 1;
  localparam int unsigned CountWords = 1 << CountIndexW;

  logic [CountIndexW-1:0] count_rd_offset;
  logic [31:0] count_rd_data;

  assign count_rd_offset = CountIndexW'(cmd.reg_rd_addr - COLLAR_REG_W'(COUNT_REG_BASE));

  amb_fail_count #(
      .SHAPE(SHAPE)
  ) u_fail_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (cmd.start),
      .in_valid(op_failed),
      .in_addr (op_failed_addr),
      .in_bits (op_failed_bits),
      .rd_index(count_rd_offset),
      .rd_data (count_rd_data)
  );

  // REDUNDANCY ANALYSIS
  // A raw run is analysed when it ends normally. The collar reports done only once the analysis
  // has its result, so software reading after DONE sees it.
  logic raw_run_q;
  logic aborted_q;
  logic engine_done_q;
  logic analyse;
  logic analysing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_run_q <= 1'b0;
      aborted_q <= 1'b0;
      engine_done_q <= 1'b0;
      analysing_q <= 1'b0;
    end else begin
      engine_done_q <= engine_done;
      if (cmd.start) begin
        raw_run_q   <= cmd.mode == MODE_RAW;
        aborted_q   <= 1'b0;
        analysing_q <= 1'b0;
      end else begin
        if (cmd.abort_run && engine_busy) aborted_q <= 1'b1;
        if (analyse) analysing_q <= 1'b1;
        else if (analysing_q && bira_valid && !bira_busy) analysing_q <= 1'b0;
      end
    end
  end

  assign analyse = engine_done && !engine_done_q && raw_run_q && !aborted_q && !cmd.start;

  amb_bira #(
      .SHAPE(SHAPE)
  ) u_bira (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cmd.start && (cmd.mode == MODE_RAW)),
      .fail_valid  (cmp_valid && cmp_cmp && cmp_fail && cmp_capture && raw_run_q),
      .fail_addr   (cmp_tag.addr),
      .fail_bits   (cmp_bits),
      .analyse     (analyse),
      .busy        (bira_busy),
      .result_valid(bira_valid),
      .repairable  (bira_repairable),
      .overflow    (bira_overflow),
      .result      (bira_result)
  );

  // RUN COUNTERS
  // Counts saturate and clear at the next start.
  logic failed_q;
  logic [31:0] fail_count_q;
  logic [31:0] drop_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
      fail_count_q <= '0;
      drop_count_q <= '0;
    end else if (cmd.start) begin
      failed_q <= 1'b0;
      fail_count_q <= '0;
      drop_count_q <= '0;
    end else begin
      if (op_failed) begin
        failed_q <= 1'b1;
        if (fail_count_q != '1) fail_count_q <= fail_count_q + 1'b1;
      end
      if (fail_drop && (drop_count_q != '1)) drop_count_q <= drop_count_q + 1'b1;
    end
  end

  // REGISTER WINDOW
  function automatic int unsigned count_ones(input logic [7:0] bits);
    int unsigned n = 0;
    for (int i = 0; i < 8; i++) n += int'(bits[i]);
    return n;
  endfunction

  // Result and active repair entries and the count words, zero outside their ranges
  function automatic logic [31:0] entry_word(input logic [COLLAR_REG_W-1:0] addr);
    logic [31:0] word;
    word = '0;
    if ((int'(addr) >= COUNT_REG_BASE) && (int'(addr) < COUNT_REG_BASE + CountWords)) begin
      word = count_rd_data;
    end
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (addr == RegResultRow + 8'(k))
        word = {bira_result.row_valid[k], 15'd0, bira_result.row[k]};
      if (addr == RegActiveRow + 8'(k))
        word = {repair_active.row_valid[k], 15'd0, repair_active.row[k]};
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (addr == RegResultCol + 8'(k))
        word = {bira_result.col_valid[k], 23'd0, bira_result.col[k]};
      if (addr == RegActiveCol + 8'(k))
        word = {repair_active.col_valid[k], 23'd0, repair_active.col[k]};
    end
    for (int k = 0; k < MAX_SPARE_WORDS; k++) begin
      if (addr == RegResultWord + 8'(k)) begin
        word = {bira_result.word_valid[k], 15'd0, bira_result.word[k]};
      end
      if (addr == RegActiveWord + 8'(k)) begin
        word = {repair_active.word_valid[k], 15'd0, repair_active.word[k]};
      end
    end
    return word;
  endfunction

  logic reg_rd_valid_q;
  logic [31:0] reg_rd_data_q;
  logic [31:0] reg_rd_data;

  always_comb begin
    reg_rd_data = '0;
    case (cmd.reg_rd_addr)
      RegState: begin
        reg_rd_data[0]   = engine_busy;
        reg_rd_data[1]   = engine_done;
        reg_rd_data[2]   = failed_q;
        reg_rd_data[3]   = engine_stalled;
        reg_rd_data[5:4] = mode_q;
      end
      RegFailCount: reg_rd_data = fail_count_q;
      RegDropCount: reg_rd_data = drop_count_q;
      RegOpCount: reg_rd_data = op_count;
      RegElemCount: reg_rd_data = elem_count;
      RegRepairResult: begin
        reg_rd_data[0] = bira_valid;
        reg_rd_data[1] = bira_valid && bira_repairable;
        reg_rd_data[2] = bira_valid && bira_overflow;
        reg_rd_data[6:4] = 3'(count_ones(MAX_SPARE_ROWS'(bira_result.row_valid)));
        reg_rd_data[10:8] = 3'(count_ones(MAX_SPARE_COLS'(bira_result.col_valid)));
        reg_rd_data[15:12] = 4'(count_ones(MAX_SPARE_WORDS'(bira_result.word_valid)));
      end
      RegRepairActive: begin
        reg_rd_data[3:0]  = repair_active.row_valid;
        reg_rd_data[7:4]  = repair_active.col_valid;
        reg_rd_data[15:8] = repair_active.word_valid;
      end
      RegOnlineState: begin
        reg_rd_data[0] = online_busy;
        reg_rd_data[1] = online_err || online_ecc_err;
        reg_rd_data[2] = online_ecc_err;
        reg_rd_data[3] = shape_has_ecc(SHAPE) && cmd.online.scrub;
        reg_rd_data[31:16] = online_passes;
      end
      RegOnlineError: begin
        reg_rd_data[31] = online_err_valid;
        reg_rd_data[MAX_RAW_ADDR_W-1:0] = online_err_addr;
      end
      RegOnlineExp: reg_rd_data = online_misr_exp;
      RegOnlineObs: reg_rd_data = online_misr_obs;
      RegEccState, RegEccFuncRec, RegEccFuncAddr, RegEccFuncCount, RegEccOnlineRec,
          RegEccOnlineAddr, RegEccOnlineCount:
      reg_rd_data = ecc_rd_data;
      RegScrubWritebacks: reg_rd_data = 32'(scrub_writes);
      RegScrubDemands: reg_rd_data = 32'(scrub_demands);
      RegScrubDrops: reg_rd_data = 32'(scrub_drops);
      default: reg_rd_data = entry_word(cmd.reg_rd_addr);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_valid_q <= 1'b0;
      reg_rd_data_q  <= '0;
    end else begin
      reg_rd_valid_q <= cmd.reg_rd_valid;
      if (cmd.reg_rd_valid) reg_rd_data_q <= reg_rd_data;
    end
  end

  // RESPONSE
  always_comb begin
    rsp = '0;
    rsp.elem_taken = elem_taken;
    rsp.done = engine_done && !analysing_q && !analyse;
    rsp.fail = failed_q;
    rsp.busy = engine_busy || analysing_q;
    rsp.stalled = engine_stalled;
    rsp.ready_for_start = !engine_busy && !test_busy && !analysing_q && !online_busy;
    rsp.reg_rd_valid = reg_rd_valid_q;
    rsp.reg_rd_data = reg_rd_data_q;
    rsp.fail_drop = fail_drop;
    rsp.rerun = engine_rerun;
    rsp.chain_out_valid = chain_out_valid;
    rsp.chain_out = chain_out;
    rsp.ecc_ue = ecc_ue;
    rsp.ecc_ce = ecc_ce;
    rsp.ecc_valid = ecc_valid;
    rsp.repair_needed = bira_valid && bira_repairable && bira_uses_spare;
    rsp.not_repairable = bira_valid && !bira_repairable;
    rsp.online_busy = online_busy;
    // An online ECC error counts as an online error of the collar. Both flags are sticky and
    // clear when the enable rises, so the hub still sees one rising edge per start.
    rsp.online_err = online_err || online_ecc_err;
    rsp.online_pass = online_pass;
  end

  // ASSERTIONS
  // The simulation builds take elaboration messages as warnings, so the shape is checked again
  // at time zero.
  initial begin
    assert (shape_ecc_ok(SHAPE))
    else
      $fatal(1, "amb_collar %0d: ECC lanes do not fill its %0d bits", COLLAR_ID, SHAPE.data_bits);
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_req.rd_valid && func_rsp.rd_ready) |-> ((mode_q == MODE_FUNC) || (mode_q == MODE_ONLINE)));
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_req.wr_valid && func_rsp.wr_ready) |-> ((mode_q == MODE_FUNC) || (mode_q == MODE_ONLINE)));
  assert property (@(posedge clk) disable iff (!rst_n) !func_en_q |-> !func_rsp.rd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) cmd.reg_rd_valid |=> rsp.reg_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) fail_drop |-> !diag_q);
  assert property (@(posedge clk) disable iff (!rst_n) analyse |=> analysing_q || cmd.start);
  assert property (@(posedge clk) disable iff (!rst_n) repair_applying |-> !func_rsp.rd_ready);
  // A diagnostic stall is entered only behind a record in the local queue
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(engine_stalled) |-> $past(queue_free, 2) != 8'(QueueDepth));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule
