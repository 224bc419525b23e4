// Logical word address to physical macro address, with spare-row words placed after the main rows.
module amb_addr_scramble
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)
) (
    input  logic [MAX_RAW_ADDR_W-1:0]  log_addr,
    output logic                       spare,
    output logic [      MAX_ROW_W-1:0] row,
    output logic [                2:0] col,
    output logic [MAX_WORD_ADDR_W-1:0] phys_addr
);

  localparam int unsigned MuxBits = clog2u(int'(SHAPE.mux));
  localparam int unsigned Words = int'(SHAPE.words);
  localparam int unsigned ScrambleBits = int'(SHAPE.scramble_bits);

  logic [MAX_RAW_ADDR_W-1:0] spare_index;
  logic [MAX_ROW_W-1:0] logical_row;
  logic [MAX_ROW_W-1:0] physical_row;

  // MAIN OR SPARE
  assign spare = log_addr >= MAX_RAW_ADDR_W'(Words);
  assign spare_index = log_addr - MAX_RAW_ADDR_W'(Words);

  // ROW SCRAMBLE
  assign logical_row = MAX_ROW_W'(log_addr >> MuxBits);

  for (genvar i = 0; i < MAX_ROW_W; i++) begin : g_row_bit
    if (i < ScrambleBits) begin : g_scrambled
      assign physical_row[i] = logical_row[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
    end else begin : g_straight
      assign physical_row[i] = logical_row[i];
    end
  end

  // PHYSICAL ADDRESS
  always_comb begin
    if (spare) begin
      row = MAX_ROW_W'(spare_index >> MuxBits);
      col = 3'(spare_index & MAX_RAW_ADDR_W'(int'(SHAPE.mux) - 1));
      phys_addr = MAX_WORD_ADDR_W'(spare_index);
    end else begin
      row = physical_row;
      col = 3'(log_addr & MAX_RAW_ADDR_W'(int'(SHAPE.mux) - 1));
      phys_addr = MAX_WORD_ADDR_W'((32'(physical_row) << MuxBits) | 32'(col));
    end
  end

  // ASSERTIONS
  initial begin
    assert (shape_ok(SHAPE))
    else $fatal(1, "amb_addr_scramble: shape out of range");
  end

endmodule
