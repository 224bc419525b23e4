// Behavioural model of a one-read one-write register-file macro of the layout platform.
module amb_regfile_model #(
    parameter  int unsigned WORDS = 64,
    parameter  int unsigned BITS  = 64,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic             wen_in,
    input  logic [AddrW-1:0] raddr_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ BITS-1:0] wdata_in,
    input  logic [ BITS-1:0] wmask_in,
    output logic [ BITS-1:0] rdata_out
);

  // STORAGE
  // Enables and mask bits are active high. Read data changes only on a read, and a read of the
  // word written on the same edge returns the old word.
  logic [BITS-1:0] array[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array[raddr_in];
    end
  end

  // ASSERTIONS
  a_controls_known :
  assert property (@(posedge wclk) !$isunknown({wen_in, ren_in}));
  a_write_address_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));
  a_read_address_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

endmodule
