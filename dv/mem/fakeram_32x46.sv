// Model of the fakeram_32x46 macro: one port, no write mask, read data one cycle later.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  amb_macro_cells #(
      .WORDS   (32),
      .BITS    (46),
      .TWO_PORT(1'b0)
  ) u_cells (
      .clk    (clk),
      .rd_en  (ce_in && !we_in),
      .rd_addr(addr_in),
      .wr_en  (ce_in && we_in),
      .wr_addr(addr_in),
      .wr_data(wd_in),
      .wr_mask('1),
      .rd_data(rd_out)
  );

endmodule
