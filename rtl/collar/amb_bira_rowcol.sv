// Row and column redundancy analysis: fault table, ESP or RM allocation and the coverage check.
module amb_bira_rowcol
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(256, 16, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             fail_valid,
    input  logic        [MAX_RAW_ADDR_W-1:0] fail_addr,
    input  logic        [      MAX_IO_W-1:0] fail_bits,
    input  logic                             analyse,
    output logic                             busy,
    output logic                             result_valid,
    output logic                             repairable,
    output logic                             overflow,
    output amb_repair_t                      result
);

  localparam int unsigned R = int'(SHAPE.spare_rows);
  localparam int unsigned C = int'(SHAPE.spare_cols);
  localparam int unsigned IoW = int'(SHAPE.data_bits) + C;
  localparam int unsigned Entries = 2 * R + R * C + 1;
  localparam int unsigned IdxW = (Entries > 1) ? clog2u(Entries) : 1;
  localparam int unsigned FillW = clog2u(Entries + 1);
  localparam int unsigned RowW = shape_row_idx_w(SHAPE);
  localparam int unsigned RowSlots = (R > 0) ? R : 1;
  localparam int unsigned IoCountW = (R > 0) ? clog2u(R + 1) : 1;
  localparam int unsigned IoIdxW = clog2u(IoW);

  // Fault table
  logic drained;
  logic [IoW-1:0] upd_vec;
  logic vec_rd_valid;
  logic [IoW-1:0] vec_rd_data;
  logic [IoW-1:0][IoCountW-1:0] io_count;
  logic [FillW-1:0] fill_q;
  logic [Entries-1:0][RowW-1:0] entry_row_q;
  logic [Entries-1:0] entry_reserved_q;
  logic [IoW-1:0] col_reserved_q;
  logic [RowSlots-1:0][IoW-1:0] spare_vec_q;
  logic [3:0] reserved_rows_q;
  logic overflow_q;

  // Allocation
  logic idle;
  logic run_phase;
  logic drain_phase;
  logic [3:0] upd_count;
  logic alloc_rd_en;
  logic [IdxW-1:0] alloc_rd_idx;
  logic [IoW-1:0] count_sub;
  logic list_start;
  logic list_phase;
  logic mask_phase;
  logic check_sample;
  logic [IoW-1:0] col_sel;
  logic [3:0] col_count;
  logic [RowSlots-1:0] spare_assigned;
  logic [IoIdxW:0] first_pick;
  logic result_valid_q;
  logic repairable_q;
  logic [MAX_SPARE_ROWS-1:0] row_valid;
  logic [MAX_SPARE_ROWS-1:0][MAX_ROW_W-1:0] row;

  // Coverage check
  logic [IoW-1:0] list_mask;
  logic check_pass;
  logic [MAX_SPARE_COLS-1:0] col_valid;
  logic [MAX_SPARE_COLS-1:0][IO_IDX_W-1:0] col;

  // FAULT TABLE
  amb_bira_table #(
      .SHAPE(SHAPE)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .fail_valid    (fail_valid),
      .fail_addr     (fail_addr),
      .fail_bits     (fail_bits),
      .run_phase     (run_phase),
      .drain_phase   (drain_phase),
      .drained       (drained),
      .upd_vec       (upd_vec),
      .upd_count     (upd_count),
      .alloc_rd_en   (alloc_rd_en),
      .alloc_rd_idx  (alloc_rd_idx),
      .vec_rd_valid  (vec_rd_valid),
      .vec_rd_data   (vec_rd_data),
      .count_sub     (count_sub),
      .io_count      (io_count),
      .fill          (fill_q),
      .entry_row     (entry_row_q),
      .entry_reserved(entry_reserved_q),
      .col_reserved  (col_reserved_q),
      .spare_vec     (spare_vec_q),
      .reserved_rows (reserved_rows_q),
      .overflow      (overflow_q)
  );

  // ALLOCATION
  amb_bira_alloc #(
      .SHAPE(SHAPE)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .analyse       (analyse),
      .idle          (idle),
      .run_phase     (run_phase),
      .drain_phase   (drain_phase),
      .drained       (drained),
      .upd_vec       (upd_vec),
      .upd_count     (upd_count),
      .alloc_rd_en   (alloc_rd_en),
      .alloc_rd_idx  (alloc_rd_idx),
      .vec_rd_valid  (vec_rd_valid),
      .vec_rd_data   (vec_rd_data),
      .count_sub     (count_sub),
      .io_count      (io_count),
      .fill          (fill_q),
      .entry_row     (entry_row_q),
      .entry_reserved(entry_reserved_q),
      .col_reserved  (col_reserved_q),
      .spare_vec     (spare_vec_q),
      .reserved_rows (reserved_rows_q),
      .overflow      (overflow_q),
      .list_start    (list_start),
      .list_phase    (list_phase),
      .mask_phase    (mask_phase),
      .check_sample  (check_sample),
      .col_sel       (col_sel),
      .col_count     (col_count),
      .spare_assigned(spare_assigned),
      .list_mask     (list_mask),
      .first_pick    (first_pick),
      .check_pass    (check_pass),
      .result_valid  (result_valid_q),
      .repairable    (repairable_q),
      .row_valid     (row_valid),
      .row           (row)
  );

  // COVERAGE CHECK
  amb_bira_check #(
      .SHAPE(SHAPE)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .list_start    (list_start),
      .list_phase    (list_phase),
      .mask_phase    (mask_phase),
      .check_sample  (check_sample),
      .col_sel       (col_sel),
      .col_count     (col_count),
      .spare_assigned(spare_assigned),
      .spare_vec     (spare_vec_q),
      .vec_rd_data   (vec_rd_data),
      .list_mask     (list_mask),
      .first_pick    (first_pick),
      .check_pass    (check_pass),
      .col_valid     (col_valid),
      .col           (col)
  );

  // OUTPUTS
  amb_repair_t result_q;

  always_comb begin
    result_q = '0;
    result_q.row_valid = row_valid;
    result_q.row = row;
    result_q.col_valid = col_valid;
    result_q.col = col;
  end

  assign busy = analyse || !drained || !idle;
  assign result_valid = result_valid_q;
  assign repairable = result_valid_q && repairable_q;
  assign overflow = result_valid_q && overflow_q;
  assign result = (result_valid_q && repairable_q) ? result_q : '0;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_result_idle :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid_q |-> !busy || analyse);
  a_result_covers_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid_q && repairable_q |-> !overflow_q && check_pass);
  /* verilator lint_on SYNCASYNCNET */

endmodule
