// Platform macros of one layout-build collar: the main array and the spare-row array.
module amb_pnr_macros
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = with_whole_word(
        make_shape(256, 32, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0)
    ),
    parameter int unsigned COLLAR_ID = 0,
    parameter type mem_req_t = amb_mem_req_t,
    parameter type mem_rsp_t = amb_mem_rsp_t
) (
    input  logic     clk,
    input  mem_req_t mem_req,
    output mem_rsp_t mem_rsp,
    input  mem_req_t spare_req,
    output mem_rsp_t spare_rsp
);

  localparam int unsigned IoW = shape_io_w(SHAPE);

  // The shape of each collar must match the macros chosen for it here.
  function automatic logic shape_fits(input amb_shape_t s, input int unsigned collar);
    int unsigned io_w;
    int unsigned spare_words;
    logic sp;
    io_w = shape_io_w(s);
    spare_words = int'(s.spare_rows) * int'(s.mux);
    sp = s.port == PORT_SP;
    case (collar)
      0: return s.words == 256 && io_w == 34 && sp && s.read_lat == 1 && spare_words <= 32;
      1: return s.words == 64 && io_w == 64 && !sp && s.read_lat == 1 && spare_words == 0;
      2: return s.words == 512 && io_w == 8 && sp && s.read_lat == 2 && spare_words == 0;
      3: return s.words == 64 && io_w == 22 && sp && s.read_lat == 1 && spare_words == 0;
      default: return 1'b0;
    endcase
  endfunction

  // A single-port macro here has no write mask.
  localparam bit Fits = shape_fits(SHAPE, COLLAR_ID) && (SHAPE.port != PORT_SP || SHAPE.whole_word);

  if (!Fits) begin : g_shape_error
    $error("amb_pnr_macros: collar %0d has no macros for its shape", COLLAR_ID);
  end

  if (COLLAR_ID == 0) begin : g_collar0
    // MAIN ARRAY: 32 data bits and 2 spare IOs
    logic main_ce;
    logic main_we;
    logic [7:0] main_addr;
    logic [33:0] main_wd;
    logic [33:0] main_rd;

    amb_pnr_sp_adapter #(
        .ADDR_W   (8),
        .MACRO_W  (34),
        .IO_W     (IoW),
        .READ_REG (1'b0),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_main_port (
        .clk (clk),
        .req (mem_req),
        .rsp (mem_rsp),
        .ce  (main_ce),
        .we  (main_we),
        .addr(main_addr),
        .wd  (main_wd),
        .rd  (main_rd)
    );

    fakeram7_256x34 u_main (
        .clk    (clk),
        .ce_in  (main_ce),
        .we_in  (main_we),
        .addr_in(main_addr),
        .wd_in  (main_wd),
        .rd_out (main_rd)
    );

    // SPARE ROWS: R x mux words in the low 34 bits of a 32x46 macro
    logic spare_ce;
    logic spare_we;
    logic [4:0] spare_addr;
    logic [45:0] spare_wd;
    logic [45:0] spare_rd;

    amb_pnr_sp_adapter #(
        .ADDR_W   (5),
        .MACRO_W  (46),
        .IO_W     (IoW),
        .READ_REG (1'b0),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_spare_port (
        .clk (clk),
        .req (spare_req),
        .rsp (spare_rsp),
        .ce  (spare_ce),
        .we  (spare_we),
        .addr(spare_addr),
        .wd  (spare_wd),
        .rd  (spare_rd)
    );

    fakeram_32x46 u_spare (
        .clk    (clk),
        .ce_in  (spare_ce),
        .we_in  (spare_we),
        .addr_in(spare_addr),
        .wd_in  (spare_wd),
        .rd_out (spare_rd)
    );
  end else if (COLLAR_ID == 1) begin : g_collar1
    // MAIN ARRAY: one-read one-write register file with a per-bit write mask
    logic [63:0] main_rd;

    fakeregfile_64x64 u_main (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (mem_req.rd_en),
        .wen_in   (mem_req.wr_en),
        .raddr_in (mem_req.rd_addr[5:0]),
        .waddr_in (mem_req.wr_addr[5:0]),
        .wdata_in (mem_req.wr_data[63:0]),
        .wmask_in (mem_req.wr_mask[63:0]),
        .rdata_out(main_rd)
    );

    always_comb begin
      mem_rsp = '0;
      mem_rsp.rd_data = MAX_IO_W'(main_rd);
    end

    // No spare rows, and the macro's port is narrower than the request
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_req;
    assign unused_req = ^{spare_req, mem_req};
    /* verilator lint_on UNUSEDSIGNAL */
    assign spare_rsp  = '0;
  end else if (COLLAR_ID == 2) begin : g_collar2
    // MAIN ARRAY: registered read for read latency 2
    logic main_ce;
    logic main_we;
    logic [8:0] main_addr;
    logic [7:0] main_wd;
    logic [7:0] main_rd;

    amb_pnr_sp_adapter #(
        .ADDR_W   (9),
        .MACRO_W  (8),
        .IO_W     (IoW),
        .READ_REG (1'b1),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_main_port (
        .clk (clk),
        .req (mem_req),
        .rsp (mem_rsp),
        .ce  (main_ce),
        .we  (main_we),
        .addr(main_addr),
        .wd  (main_wd),
        .rd  (main_rd)
    );

    fakeram_512x8 u_main (
        .clk    (clk),
        .ce_in  (main_ce),
        .we_in  (main_we),
        .addr_in(main_addr),
        .wd_in  (main_wd),
        .rd_out (main_rd)
    );

    // No spare rows
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_spare;
    assign unused_spare = ^spare_req;
    /* verilator lint_on UNUSEDSIGNAL */
    assign spare_rsp = '0;
  end else begin : g_collar3
    // MAIN ARRAY: one 16-bit ECC lane, 22 stored bits
    logic main_ce;
    logic main_we;
    logic [5:0] main_addr;
    logic [21:0] main_wd;
    logic [21:0] main_rd;

    amb_pnr_sp_adapter #(
        .ADDR_W   (6),
        .MACRO_W  (22),
        .IO_W     (IoW),
        .READ_REG (1'b0),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_main_port (
        .clk (clk),
        .req (mem_req),
        .rsp (mem_rsp),
        .ce  (main_ce),
        .we  (main_we),
        .addr(main_addr),
        .wd  (main_wd),
        .rd  (main_rd)
    );

    fakeram_64x22 u_main (
        .clk    (clk),
        .ce_in  (main_ce),
        .we_in  (main_we),
        .addr_in(main_addr),
        .wd_in  (main_wd),
        .rd_out (main_rd)
    );

    // No spare rows
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_spare;
    assign unused_spare = ^spare_req;
    /* verilator lint_on UNUSEDSIGNAL */
    assign spare_rsp = '0;
  end

endmodule
