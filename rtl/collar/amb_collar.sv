// Collar around one SRAM: link decode, test engine, macro port, comparator and failure capture.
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
  // Room for every compared read between the engine and the capture at one read per cycle
  localparam int unsigned QueueDepth = 10 + int'(SHAPE.read_lat);

  // Collar register window
  localparam logic [5:0] RegState = 6'd0;
  localparam logic [5:0] RegFailCount = 6'd1;
  localparam logic [5:0] RegDropCount = 6'd2;
  localparam logic [5:0] RegOpCount = 6'd3;
  localparam logic [5:0] RegElemCount = 6'd4;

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

  // The link's own flops close ready in the cycle the mode leaves functional.
  logic func_open;
  assign func_open = func_en_q && cmd.func_en && (cmd.mode == MODE_FUNC);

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

  // MACRO PORT
  // No repair is loaded yet, so every spare row, IO shift and CAM entry is held empty.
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

  assign spare_row_valid = '0;
  assign spare_row_addr = '0;
  assign io_rd_shift = '0;
  assign io_wr_shift = '0;
  assign cam_valid = '0;
  assign cam_addr = '0;

  amb_collar_port #(
      .SHAPE     (SHAPE),
      .func_req_t(func_req_t),
      .func_rsp_t(func_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode           (mode_q),
      .func_en        (func_open),
      .test_hold      (engine_busy),
      .spare_row_valid(spare_row_valid),
      .spare_row_addr (spare_row_addr),
      .io_rd_shift    (io_rd_shift),
      .io_wr_shift    (io_wr_shift),
      .cam_valid      (cam_valid),
      .cam_addr       (cam_addr),
      .test_valid     (test_valid),
      .test_op        (test_op),
      .test_capture   (capture_en),
      .test_busy      (test_busy),
      .test_rd_valid  (test_rd_valid),
      .test_rd        (test_rd),
      .test_rd_raw    (test_rd_raw),
      .test_rd_capture(test_rd_capture),
      .func_req       (func_req),
      .func_rsp       (func_rsp),
      .mem_req        (mem_req),
      .mem_rsp        (mem_rsp),
      .spare_req      (spare_req),
      .spare_rsp      (spare_rsp)
  );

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
  logic fail_drop;

  amb_fail_capture #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(COLLAR_ID),
      .DEPTH    (QueueDepth)
  ) u_fail_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .diag        (diag_q),
      .clear       (cmd.start),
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
      default: reg_rd_data = '0;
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

  // Online controls and chain strobes have no load until those units are built.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cmd;
  assign unused_cmd = ^{cmd.online, cmd.chain_shift, cmd.chain_in, cmd.chain_capture, cmd.chain_apply};
  /* verilator lint_on UNUSEDSIGNAL */

  // RESPONSE
  // Online test and the repair chain are not built in the collar, so their fields stay low.
  always_comb begin
    rsp = '0;
    rsp.elem_taken = elem_taken;
    rsp.done = engine_done;
    rsp.fail = failed_q;
    rsp.busy = engine_busy;
    rsp.stalled = engine_stalled;
    rsp.ready_for_start = !engine_busy && !test_busy;
    rsp.reg_rd_valid = reg_rd_valid_q;
    rsp.reg_rd_data = reg_rd_data_q;
    rsp.fail_drop = fail_drop;
    rsp.rerun = engine_rerun;
  end

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_req.rd_valid && func_rsp.rd_ready) |-> (mode_q == MODE_FUNC));
  assert property (@(posedge clk) disable iff (!rst_n)
      (func_req.wr_valid && func_rsp.wr_ready) |-> (mode_q == MODE_FUNC));
  assert property (@(posedge clk) disable iff (!rst_n) !func_en_q |-> !func_rsp.rd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) cmd.reg_rd_valid |=> rsp.reg_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) fail_drop |-> !diag_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
