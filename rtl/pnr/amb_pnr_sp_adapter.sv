// Single-port macro adapter: one shared address, whole-word writes and an optional read register.
module amb_pnr_sp_adapter
  import amb_pkg::*;
#(
    parameter int unsigned ADDR_W = 8,  // macro address width
    parameter int unsigned MACRO_W = 34,  // macro word width
    parameter int unsigned IO_W = 34,  // bits the collar uses, from bit 0
    parameter bit READ_REG = 1'b0,  // one more read stage for read latency 2
    parameter type mem_req_t = amb_mem_req_t,
    parameter type mem_rsp_t = amb_mem_rsp_t
) (
    input  logic                   clk,
    // Collar side
    input  mem_req_t               req,
    output mem_rsp_t               rsp,
    // Macro side
    output logic                   ce,
    output logic                   we,
    output logic     [ ADDR_W-1:0] addr,
    output logic     [MACRO_W-1:0] wd,
    input  logic     [MACRO_W-1:0] rd
);

  // REQUEST
  // The macro has no write mask, so the collar's mask is not used and every write stores the
  // whole word.
  assign ce   = req.rd_en || req.wr_en;
  assign we   = req.wr_en;
  assign addr = req.wr_en ? req.wr_addr[ADDR_W-1:0] : req.rd_addr[ADDR_W-1:0];
  assign wd   = MACRO_W'(req.wr_data[IO_W-1:0]);

  // READ RETURN
  logic [IO_W-1:0] rd_data;

  if (READ_REG) begin : g_read_reg
    always_ff @(posedge clk) begin
      rd_data <= rd[IO_W-1:0];
    end
  end else begin : g_read_direct
    assign rd_data = rd[IO_W-1:0];
  end

  always_comb begin
    rsp = '0;
    rsp.rd_data = MAX_IO_W'(rd_data);
  end

  // The mask and the address bits above the macro's go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_req;
  assign unused_req = ^{req.wr_mask, req.rd_addr, req.wr_addr, req.wr_data};
  /* verilator lint_on UNUSEDSIGNAL */

  // Macro bits the collar does not use
  if (MACRO_W > IO_W) begin : g_unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rd;
    assign unused_rd = ^rd[MACRO_W-1:IO_W];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ASSERTIONS
  initial begin
    assert (IO_W <= MACRO_W && IO_W <= MAX_IO_W)
    else $fatal(1, "amb_pnr_sp_adapter: %0d bits do not fit a %0d-bit macro", IO_W, MACRO_W);
  end

  a_single_port :
  assert property (@(posedge clk) !(req.rd_en && req.wr_en));

endmodule
