// Fault table of the row and column analysis: failing rows with their IO vectors and must-repair.
module amb_bira_table
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(256, 16, PORT_SP, 4, 1, 2, 2, 0, BIRA_ESP, 0),
    localparam int unsigned R = int'(SHAPE.spare_rows),
    localparam int unsigned C = int'(SHAPE.spare_cols),
    localparam int unsigned IoW = int'(SHAPE.data_bits) + C,
    localparam int unsigned Entries = 2 * R + R * C + 1,
    localparam int unsigned IdxW = (Entries > 1) ? clog2u(Entries) : 1,
    localparam int unsigned FillW = clog2u(Entries + 1),
    localparam int unsigned RowW = shape_row_idx_w(SHAPE),
    localparam int unsigned RowSlots = (R > 0) ? R : 1,
    localparam int unsigned IoCountW = (R > 0) ? clog2u(R + 1) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    fail_valid,
    input  logic [MAX_RAW_ADDR_W-1:0]               fail_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // IOs at and above W + C never fail
    input  logic [      MAX_IO_W-1:0]               fail_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    // Analysis phase
    input  logic                                    run_phase,
    input  logic                                    drain_phase,
    output logic                                    drained,
    // Shared counter
    output logic [           IoW-1:0]               upd_vec,
    input  logic [               3:0]               upd_count,
    // Vector reads of the allocation
    input  logic                                    alloc_rd_en,
    input  logic [          IdxW-1:0]               alloc_rd_idx,
    output logic                                    vec_rd_valid,
    output logic [           IoW-1:0]               vec_rd_data,
    // IO counts
    input  logic [           IoW-1:0]               count_sub,
    output logic [           IoW-1:0][IoCountW-1:0] io_count,
    // Table
    output logic [         FillW-1:0]               fill,
    output logic [       Entries-1:0][    RowW-1:0] entry_row,
    output logic [       Entries-1:0]               entry_reserved,
    output logic [           IoW-1:0]               col_reserved,
    output logic [      RowSlots-1:0][     IoW-1:0] spare_vec,
    output logic [               3:0]               reserved_rows,
    output logic                                    overflow
);

  localparam int unsigned RamDepth = 1 << IdxW;
  localparam int unsigned SpareIdxW = (R > 1) ? clog2u(R) : 1;

  typedef logic [3:0] count_t;  // saturating counts, at most 5
  typedef logic [IoW-1:0] io_vec_t;

  // INPUT STAGE
  logic in_valid_q;
  logic [MAX_RAW_ADDR_W-1:0] in_addr_q;
  io_vec_t in_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_addr_q  <= '0;
      in_bits_q  <= '0;
    end else begin
      in_valid_q <= fail_valid;
      if (fail_valid) begin
        in_addr_q <= fail_addr;
        in_bits_q <= fail_bits[IoW-1:0];
      end
    end
  end

  // PHYSICAL ROW
  logic map_spare;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row is needed, because a row fault covers every mux position.
  logic [MAX_ROW_W-1:0] map_row;
  logic [2:0] map_col;
  logic [MAX_WORD_ADDR_W-1:0] map_phys;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_addr_scramble #(
      .SHAPE(SHAPE)
  ) u_scramble (
      .log_addr (in_addr_q),
      .spare    (map_spare),
      .row      (map_row),
      .col      (map_col),
      .phys_addr(map_phys)
  );

  logic sc_valid_q;
  logic sc_spare_q;
  logic [RowW-1:0] sc_row_q;
  logic [SpareIdxW-1:0] sc_spare_idx_q;
  io_vec_t sc_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_q <= 1'b0;
      sc_spare_q <= 1'b0;
      sc_row_q <= '0;
      sc_spare_idx_q <= '0;
      sc_bits_q <= '0;
    end else begin
      sc_valid_q <= in_valid_q && !clear;
      if (in_valid_q) begin
        sc_spare_q <= map_spare;
        sc_row_q <= map_row[RowW-1:0];
        sc_spare_idx_q <= map_row[SpareIdxW-1:0];
        sc_bits_q <= in_bits_q;
      end
    end
  end

  // FAULT TABLE
  // Row addresses sit in flops for the lookup, the IO vectors in the RAM wrapper.
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0][RowW-1:0] entry_row_q;
  logic [Entries-1:0] entry_reserved_q;  // must-repair row
  logic [FillW-1:0] fill_q;
  logic [IoW-1:0][IoCountW-1:0] io_count_q;  // distinct stored rows per IO, then uncovered rows
  io_vec_t col_reserved_q;  // must-repair IOs, spare IOs included
  logic [RowSlots-1:0][IoW-1:0] spare_vec_q;
  logic overflow_q;
  count_t reserved_rows_q;  // saturates at R + 1

  // Table indices beyond the last entry read as empty
  function automatic logic entry_bit(input logic [Entries-1:0] bits, input logic [IdxW-1:0] idx);
    logic value;
    value = 1'b0;
    for (int e = 0; e < int'(Entries); e++) if (idx == IdxW'(e)) value = bits[e];
    return value;
  endfunction

  logic vec_wr_en;
  logic [IdxW-1:0] vec_wr_idx;
  io_vec_t vec_wr_data;
  logic vec_rd_en;
  logic [IdxW-1:0] vec_rd_idx;

  amb_ram_1r1w #(
      .WIDTH(IoW),
      .DEPTH(RamDepth)
  ) u_vectors (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (vec_wr_en),
      .wr_addr (vec_wr_idx),
      .wr_data (vec_wr_data),
      .rd_en   (vec_rd_en),
      .rd_addr (vec_rd_idx),
      .rd_valid(vec_rd_valid),
      .rd_data (vec_rd_data)
  );

  // LOOKUP STAGE
  // A row sits in at most one entry, so the hit index is an OR of the hitting indices.
  logic [Entries-1:0] hit_vec;
  logic hit_found;
  logic [IdxW-1:0] hit_idx;
  logic lookup_fwd;

  always_comb begin
    hit_vec = '0;
    hit_idx = '0;
    for (int e = 0; e < int'(Entries); e++) begin
      hit_vec[e] = entry_valid_q[e] && (entry_row_q[e] == sc_row_q);
      hit_idx |= hit_vec[e] ? IdxW'(e) : '0;
    end
    hit_found = hit_vec != '0;
  end

  logic lk_valid_q;
  logic lk_spare_q;
  logic [RowW-1:0] lk_row_q;
  logic [SpareIdxW-1:0] lk_spare_idx_q;
  io_vec_t lk_bits_q;
  logic lk_hit_q;
  logic [IdxW-1:0] lk_idx_q;
  logic lk_reserved_q;
  logic lk_fwd_q;  // same row as the fail ahead: take its result, not the table

  assign lookup_fwd = lk_valid_q && !lk_spare_q && !sc_spare_q && (lk_row_q == sc_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= 1'b0;
      lk_spare_q <= 1'b0;
      lk_row_q <= '0;
      lk_spare_idx_q <= '0;
      lk_bits_q <= '0;
      lk_hit_q <= 1'b0;
      lk_idx_q <= '0;
      lk_reserved_q <= 1'b0;
      lk_fwd_q <= 1'b0;
    end else begin
      lk_valid_q <= sc_valid_q && !clear;
      if (sc_valid_q) begin
        lk_spare_q <= sc_spare_q;
        lk_row_q <= sc_row_q;
        lk_spare_idx_q <= sc_spare_idx_q;
        lk_bits_q <= sc_bits_q;
        lk_hit_q <= hit_found;
        lk_idx_q <= hit_idx;
        lk_reserved_q <= entry_bit(entry_reserved_q, hit_idx);
        lk_fwd_q <= lookup_fwd;
      end
    end
  end

  // RAM read port: the lookup during the run, the allocation afterwards
  always_comb begin
    if (run_phase || drain_phase) begin
      vec_rd_en  = sc_valid_q && !sc_spare_q && hit_found;
      vec_rd_idx = hit_idx;
    end else begin
      vec_rd_en  = alloc_rd_en;
      vec_rd_idx = alloc_rd_idx;
    end
  end

  // UPDATE STAGE
  logic last_exists_q;
  logic [IdxW-1:0] last_idx_q;
  io_vec_t last_vec_q;
  logic last_reserved_q;

  logic upd_main;
  logic upd_exists;
  logic [IdxW-1:0] upd_idx;
  io_vec_t upd_old;
  logic upd_reserved;
  io_vec_t at_limit;
  io_vec_t upd_new;
  io_vec_t upd_trip;
  io_vec_t upd_keep;
  logic upd_live;
  logic upd_full;
  logic upd_need;
  logic upd_alloc;
  logic upd_store;
  logic upd_write;
  logic [IdxW-1:0] upd_wr_idx;
  logic upd_row_trip;

  always_comb begin
    for (int i = 0; i < int'(IoW); i++) at_limit[i] = io_count_q[i] == IoCountW'(R);
    upd_main = lk_valid_q && !lk_spare_q;
    upd_exists = lk_fwd_q ? last_exists_q : lk_hit_q;
    upd_idx = lk_fwd_q ? last_idx_q : lk_idx_q;
    upd_old = lk_fwd_q ? last_vec_q : (lk_hit_q ? vec_rd_data : '0);
    upd_reserved = lk_fwd_q ? last_reserved_q : (lk_hit_q && lk_reserved_q);

    // A bit that trips its IO's limit reserves the IO and is not stored.
    upd_new = lk_bits_q & ~upd_old & ~col_reserved_q;
    upd_trip = upd_new & at_limit;
    upd_keep = upd_new & ~at_limit;
    upd_live = upd_main && !upd_reserved;
    upd_full = fill_q == FillW'(Entries);
    upd_need = upd_live && !upd_exists && (upd_keep != '0);
    upd_alloc = upd_need && !upd_full;
    upd_store = upd_live && (upd_exists || !upd_full);
    upd_write = upd_live && (upd_exists || upd_alloc);
    upd_vec = upd_old | upd_keep;
    upd_wr_idx = upd_exists ? upd_idx : IdxW'(fill_q);
    upd_row_trip = upd_count > count_t'(C);
  end

  assign vec_wr_en   = upd_write;
  assign vec_wr_idx  = upd_wr_idx;
  assign vec_wr_data = upd_vec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_exists_q <= 1'b0;
      last_idx_q <= '0;
      last_vec_q <= '0;
      last_reserved_q <= 1'b0;
    end else if (upd_main) begin
      last_exists_q <= upd_exists || upd_alloc;
      last_idx_q <= upd_wr_idx;
      last_vec_q <= upd_write ? upd_vec : upd_old;
      last_reserved_q <= upd_reserved || (upd_write && upd_row_trip);
    end
  end

  // IO COUNTS
  // During the run they count stored rows per IO. Allocation turns them into uncovered rows per
  // IO by taking out every row given a spare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_count_q <= '0;
    end else if (clear) begin
      io_count_q <= '0;
    end else begin
      for (int i = 0; i < int'(IoW); i++) begin
        if (upd_store && upd_keep[i]) io_count_q[i] <= io_count_q[i] + 1'b1;
        else if (count_sub[i]) io_count_q[i] <= io_count_q[i] - 1'b1;
      end
    end
  end

  // TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_row_q <= '0;
      entry_reserved_q <= '0;
      fill_q <= '0;
      col_reserved_q <= '0;
      spare_vec_q <= '0;
      overflow_q <= 1'b0;
      reserved_rows_q <= '0;
    end else if (clear) begin
      reserved_rows_q <= '0;
      entry_valid_q <= '0;
      entry_reserved_q <= '0;
      fill_q <= '0;
      col_reserved_q <= '0;
      spare_vec_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (upd_alloc) begin
        entry_valid_q[upd_wr_idx] <= 1'b1;
        entry_row_q[upd_wr_idx] <= lk_row_q;
        fill_q <= fill_q + 1'b1;
      end
      if (upd_write && upd_row_trip) begin
        entry_reserved_q[upd_wr_idx] <= 1'b1;
        if (reserved_rows_q <= count_t'(R)) reserved_rows_q <= reserved_rows_q + 1'b1;
      end
      if (upd_need && upd_full) overflow_q <= 1'b1;
      if (upd_live) col_reserved_q <= col_reserved_q | upd_trip;
      if (R > 0 && lk_valid_q && lk_spare_q) begin
        spare_vec_q[lk_spare_idx_q] <= spare_vec_q[lk_spare_idx_q] | lk_bits_q;
      end
    end
  end

  // OUTPUTS
  assign drained = !in_valid_q && !sc_valid_q && !lk_valid_q;
  assign io_count = io_count_q;
  assign fill = fill_q;
  assign entry_row = entry_row_q;
  assign entry_reserved = entry_reserved_q;
  assign col_reserved = col_reserved_q;
  assign spare_vec = spare_vec_q;
  assign reserved_rows = reserved_rows_q;
  assign overflow = overflow_q;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_q) <= Entries);
  // A fail may come with analyse, never after it
  a_fail_during_run :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> run_phase || clear);
  a_alloc_fills_run :
  assert property (@(posedge clk) disable iff (!rst_n) upd_alloc |-> !upd_exists && lk_valid_q);
  a_lookup_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid_q |-> run_phase || drain_phase);
  /* verilator lint_on SYNCASYNCNET */

endmodule
