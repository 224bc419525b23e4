// Coverage check of the row and column analysis: IO list, data IOs and a check of every fault.
module amb_bira_check
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(256, 16, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0),
    localparam int unsigned R = int'(SHAPE.spare_rows),
    localparam int unsigned C = int'(SHAPE.spare_cols),
    localparam int unsigned IoW = int'(SHAPE.data_bits) + C,
    localparam int unsigned RowSlots = (R > 0) ? R : 1,
    localparam int unsigned IoIdxW = clog2u(IoW)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    // Allocation
    input  logic                                    list_start,
    input  logic                                    list_phase,
    input  logic                                    mask_phase,
    input  logic                                    check_sample,
    input  logic [           IoW-1:0]               col_sel,
    input  logic [               3:0]               col_count,
    input  logic [      RowSlots-1:0]               spare_assigned,
    input  logic [      RowSlots-1:0][     IoW-1:0] spare_vec,
    input  logic [           IoW-1:0]               vec_rd_data,
    output logic [           IoW-1:0]               list_mask,
    input  logic [          IoIdxW:0]               first_pick,
    output logic                                    check_pass,
    // Result
    output logic [MAX_SPARE_COLS-1:0]               col_valid,
    output logic [MAX_SPARE_COLS-1:0][IO_IDX_W-1:0] col
);

  localparam int unsigned W = int'(SHAPE.data_bits);

  typedef logic [3:0] count_t;
  typedef logic [IoW-1:0] io_vec_t;

  io_vec_t data_mask_q;  // IOs that carry data after the repair
  io_vec_t list_mask_q;
  count_t list_count_q;
  logic check_fail_q;
  logic [MAX_SPARE_COLS-1:0] col_valid_q;
  logic [MAX_SPARE_COLS-1:0][IO_IDX_W-1:0] col_q;

  // DATA IOS
  // Data bit i uses the i-th IO not listed, so spare IO j carries data when more than j listed
  // IOs lie below it.
  io_vec_t data_mask;
  logic [2:0] listed_below;

  always_comb begin
    data_mask = ~col_sel;
    listed_below = '0;
    for (int j = 0; j < int'(C); j++) begin
      listed_below = '0;
      for (int k = 0; k < int'(C); k++) begin
        if (col_valid_q[k] && (int'(col_q[k]) < int'(W) + j)) begin
          listed_below = listed_below + 1'b1;
        end
      end
      if (int'(listed_below) <= j) data_mask[int'(W)+j] = 1'b0;
    end
  end

  // SPARE ROW HEALTH
  // A bound spare row must have no fault on an IO that carries data.
  logic spare_row_clean;

  always_comb begin
    spare_row_clean = 1'b1;
    for (int k = 0; k < int'(R); k++) begin
      if (spare_assigned[k] && ((spare_vec[k] & data_mask_q) != '0)) spare_row_clean = 1'b0;
    end
  end

  // LIST, MASK AND CHECK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_mask_q <= '0;
      list_mask_q <= '0;
      list_count_q <= '0;
      check_fail_q <= 1'b0;
      col_valid_q <= '0;
      col_q <= '0;
    end else if (clear) begin
      data_mask_q <= '0;
      list_mask_q <= '0;
      list_count_q <= '0;
      check_fail_q <= 1'b0;
      col_valid_q <= '0;
      col_q <= '0;
    end else begin
      if (list_start) list_mask_q <= col_sel;
      if (list_phase && first_pick[IoIdxW]) begin
        list_mask_q[first_pick[IoIdxW-1:0]] <= 1'b0;
        col_valid_q[list_count_q[1:0]] <= 1'b1;
        col_q[list_count_q[1:0]] <= IO_IDX_W'(first_pick[IoIdxW-1:0]);
        list_count_q <= list_count_q + 1'b1;
      end
      if (mask_phase) data_mask_q <= data_mask;

      // Coverage check
      if (check_sample && ((vec_rd_data & data_mask_q) != '0)) check_fail_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign list_mask = list_mask_q;
  assign check_pass = !check_fail_q && spare_row_clean;
  assign col_valid = col_valid_q;
  assign col = col_q;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_list_matches :
  assert property (@(posedge clk) disable iff (!rst_n) mask_phase |-> list_count_q == col_count);
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(list_count_q) <= C);
  /* verilator lint_on SYNCASYNCNET */

endmodule
