// Simple dual-port RAM wrapper with one write port, one read port and a registered read.
module amb_ram_1r1w #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic             rd_valid,
    output logic [WIDTH-1:0] rd_data
);

  // READ VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= rd_en;
    end
  end

`ifdef AMB_RAM_MACROS
  // PLATFORM MACROS
  // No macro mapping exists yet, so a build that asks for one stops here.
  $error("amb_ram_1r1w: no platform macro mapping for %0d x %0d", DEPTH, WIDTH);
`else
  // BEHAVIOURAL ARRAY
  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] array[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      array[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= array[rd_addr];
    end
  end
`endif

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "amb_ram_1r1w: depth must be a power of two");
  end

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH);
  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH);
  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));

endmodule
