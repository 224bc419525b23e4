// Test data background from the physical row and column of every IO, inverted per operation.
module amb_data_gen
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)
) (
    input  amb_bg_e                bg,
    input  logic                   row_odd,   // physical row parity
    input  logic                   mux_odd,   // mux select parity
    input  logic                   pair_odd,  // odd position in the up sequence
    input  logic                   pol,
    input  logic                   raw,
    output logic    [MAX_IO_W-1:0] data
);

  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned IoW = shape_io_w(SHAPE);

  // Bit i of mux select m sits in physical column i x mux + m. With a mux of two or more the
  // column parity is that of m for every bit, and without a mux it is the parity of i, so every
  // background reduces to one value on the even bits and one on the odd bits.
  localparam logic ColumnByBit = SHAPE.mux == 4'd1;

  logic even_bit;
  logic odd_bit;
  logic [MAX_IO_W-1:0] mask;

  // EVEN AND ODD BITS
  always_comb begin
    case (bg)
      BG_CHECKER: begin
        even_bit = row_odd ^ (!ColumnByBit && mux_odd);
        odd_bit  = row_odd ^ (ColumnByBit || mux_odd);
      end
      BG_ROW_STRIPE: begin
        even_bit = row_odd;
        odd_bit  = row_odd;
      end
      BG_COL_STRIPE: begin
        even_bit = !ColumnByBit && mux_odd;
        odd_bit  = ColumnByBit || mux_odd;
      end
      BG_PAIR_55AA: begin
        even_bit = !pair_odd;
        odd_bit  = pair_odd;
      end
      default: begin
        even_bit = 1'b0;
        odd_bit  = 1'b0;
      end
    endcase
  end

  // WORD
  assign mask = raw ? MAX_IO_W'((MAX_IO_W + 1)'(1) << IoW) - 1'b1 :
      MAX_IO_W'((MAX_IO_W + 1)'(1) << DataW) - 1'b1;
  assign data = {(MAX_IO_W / 2) {odd_bit ^ pol, even_bit ^ pol}} & mask;

  // ASSERTIONS
  initial begin
    assert (shape_ok(SHAPE))
    else $fatal(1, "amb_data_gen: shape out of range");
    assert (MAX_IO_W % 2 == 0)
    else $fatal(1, "amb_data_gen: IO width must be even");
  end

  always_comb begin
    assert (raw || (data & ~(MAX_IO_W'((MAX_IO_W + 1)'(1) << DataW) - 1'b1)) == '0)
    else $error("amb_data_gen: repaired data drives a spare IO");
  end

endmodule
