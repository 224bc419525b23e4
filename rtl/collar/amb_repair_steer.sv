// Spare-row lookup on the physical row and IO shift around spare columns for one collar port.
module amb_repair_steer
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1,
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned IoW = shape_io_w(SHAPE),
    localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1
) (
    // Repair state, registered outside
    input logic [RowSlots-1:0] spare_row_valid,
    input logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr,
    input logic [DataW-1:0][ShiftW-1:0] io_rd_shift,  // data bit i reads IO i + shift
    input logic [IoW-1:0][ShiftW-1:0] io_wr_shift,  // IO p takes data bit p - shift
    // Read port row lookup
    input logic rd_bypass,
    input logic [MAX_ROW_W-1:0] rd_row,
    input logic [2:0] rd_col,
    output logic rd_row_hit,
    output logic [SPARE_ADDR_W-1:0] rd_spare_addr,
    // Write port row lookup
    input logic wr_bypass,
    input logic [MAX_ROW_W-1:0] wr_row,
    input logic [2:0] wr_col,
    output logic wr_row_hit,
    output logic [SPARE_ADDR_W-1:0] wr_spare_addr,
    // Write data and mask steering
    input logic [IoW-1:0] wr_data_in,
    input logic [IoW-1:0] wr_mask_in,
    output logic [IoW-1:0] wr_data_out,
    output logic [IoW-1:0] wr_mask_out,
    // Read data steering
    input logic [IoW-1:0] rd_data_in,
    output logic [DataW-1:0] rd_data_out
);

  localparam int unsigned SpareRows = int'(SHAPE.spare_rows);
  localparam int unsigned SpareCols = int'(SHAPE.spare_cols);
  localparam int unsigned MuxBits = clog2u(int'(SHAPE.mux));
  localparam int SpareWordsInRows = int'(SHAPE.spare_rows) * int'(SHAPE.mux);

  // ROW LOOKUP
  // One comparator per spare row on each port. Slots above the shape's spare rows never hit.
  // Should two entries name one row, the lowest spare row takes it on both ports.
  logic [RowSlots-1:0] rd_slot_hit;
  logic [RowSlots-1:0] wr_slot_hit;

  for (genvar k = 0; k < RowSlots; k++) begin : g_slot
    if (k < SpareRows) begin : g_used
      assign rd_slot_hit[k] = spare_row_valid[k] && (spare_row_addr[k] == rd_row);
      assign wr_slot_hit[k] = spare_row_valid[k] && (spare_row_addr[k] == wr_row);
    end else begin : g_unused
      assign rd_slot_hit[k] = 1'b0;
      assign wr_slot_hit[k] = 1'b0;
    end
  end

  function automatic logic [SPARE_ADDR_W-1:0] slot_addr(input logic [RowSlots-1:0] hit,
                                                        input logic [2:0] col);
    logic [SPARE_ADDR_W-1:0] addr;
    addr = '0;
    for (int k = RowSlots - 1; k >= 0; k--) begin
      if (hit[k]) addr = SPARE_ADDR_W'(k << MuxBits);
    end
    return addr | SPARE_ADDR_W'(col & 3'(int'(SHAPE.mux) - 1));
  endfunction

  if (SpareRows == 0) begin : g_no_rows
    // Without spare rows the row lookup has no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rows;
    assign unused_rows = ^{spare_row_valid, spare_row_addr, rd_row, wr_row};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign rd_row_hit = !rd_bypass && (|rd_slot_hit);
  assign wr_row_hit = !wr_bypass && (|wr_slot_hit);
  assign rd_spare_addr = slot_addr(rd_slot_hit, rd_col);
  assign wr_spare_addr = slot_addr(wr_slot_hit, wr_col);

  // WRITE SHIFT
  // IO p takes data bit p - shift, so a skipped IO leaves every higher bit one place up.
  for (genvar p = 0; p < IoW; p++) begin : g_wr_io
    always_comb begin
      wr_data_out[p] = wr_data_in[p];
      wr_mask_out[p] = wr_mask_in[p];
      if (!wr_bypass) begin
        for (int s = 1; (s <= SpareCols) && (s <= p); s++) begin
          if (int'(io_wr_shift[p]) == s) begin
            wr_data_out[p] = wr_data_in[p-s];
            wr_mask_out[p] = wr_mask_in[p-s];
          end
        end
        if (int'(io_wr_shift[p]) > p) begin
          wr_data_out[p] = 1'b0;
          wr_mask_out[p] = 1'b0;
        end
      end
    end
  end

  // READ SHIFT
  for (genvar i = 0; i < DataW; i++) begin : g_rd_bit
    always_comb begin
      rd_data_out[i] = rd_data_in[i];
      for (int s = 1; s <= SpareCols; s++) begin
        if (int'(io_rd_shift[i]) == s) rd_data_out[i] = rd_data_in[i+s];
      end
    end
  end

  // ASSERTIONS
  // A hit lands inside the spare-row macro. The shift range is checked where the shifts are made.
  always_comb begin
    if (rd_row_hit) assert (int'(rd_spare_addr) < SpareWordsInRows);
    if (wr_row_hit) assert (int'(wr_spare_addr) < SpareWordsInRows);
  end

endmodule
