// Model of the fakeregfile_64x64 macro: one read and one write port, per-bit write mask.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  // Both clocks are one net in every use here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wclk;
  assign unused_wclk = wclk;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_macro_cells #(
      .WORDS   (64),
      .BITS    (64),
      .TWO_PORT(1'b1)
  ) u_cells (
      .clk    (rclk),
      .rd_en  (ren_in),
      .rd_addr(raddr_in),
      .wr_en  (wen_in),
      .wr_addr(waddr_in),
      .wr_data(wdata_in),
      .wr_mask(wmask_in),
      .rd_data(rdata_out)
  );

endmodule
