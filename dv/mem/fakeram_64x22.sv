// Model of the fakeram_64x22 macro: one port, no write mask, read data one cycle later.
module fakeram_64x22 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  amb_macro_cells #(
      .WORDS   (64),
      .BITS    (22),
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
