// ESP or RM allocation of spare rows and spare IOs over the fault table, and spare row binding.
module amb_bira_alloc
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
    localparam int unsigned IoCountW = (R > 0) ? clog2u(R + 1) : 1,
    localparam int unsigned IoIdxW = clog2u(IoW)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     analyse,
    output logic                                     idle,
    // Fault table
    output logic                                     run_phase,
    output logic                                     drain_phase,
    input  logic                                     drained,
    input  logic [           IoW-1:0]                upd_vec,
    output logic [               3:0]                upd_count,
    output logic                                     alloc_rd_en,
    output logic [          IdxW-1:0]                alloc_rd_idx,
    input  logic                                     vec_rd_valid,
    input  logic [           IoW-1:0]                vec_rd_data,
    output logic [           IoW-1:0]                count_sub,
    input  logic [           IoW-1:0][ IoCountW-1:0] io_count,
    input  logic [         FillW-1:0]                fill,
    input  logic [       Entries-1:0][     RowW-1:0] entry_row,
    input  logic [       Entries-1:0]                entry_reserved,
    input  logic [           IoW-1:0]                col_reserved,
    input  logic [      RowSlots-1:0][      IoW-1:0] spare_vec,
    input  logic [               3:0]                reserved_rows,
    input  logic                                     overflow,
    // Coverage check
    output logic                                     list_start,
    output logic                                     list_phase,
    output logic                                     mask_phase,
    output logic                                     check_sample,
    output logic [           IoW-1:0]                col_sel,
    output logic [               3:0]                col_count,
    output logic [      RowSlots-1:0]                spare_assigned,
    input  logic [           IoW-1:0]                list_mask,
    output logic [          IoIdxW:0]                first_pick,
    input  logic                                     check_pass,
    // Result
    output logic                                     result_valid,
    output logic                                     repairable,
    output logic [MAX_SPARE_ROWS-1:0]                row_valid,
    output logic [MAX_SPARE_ROWS-1:0][MAX_ROW_W-1:0] row
);

  localparam int unsigned SpareIdxW = (R > 1) ? clog2u(R) : 1;
  localparam bit RepairMost = SHAPE.bira == BIRA_RM;

  typedef logic [3:0] count_t;  // saturating counts, at most 5
  typedef logic [IoW-1:0] io_vec_t;
  typedef logic [IoIdxW:0] pick_t;  // {found, index}

  // COUNT AND PRIORITY TREES
  localparam int unsigned TreeLevels = clog2u(IoW);

  function automatic count_t add_sat(input count_t a, input count_t b);
    logic [4:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > 5'(C + 1)) ? count_t'(C + 1) : count_t'(sum);
  endfunction

  // Set bits of an IO vector, saturating at C + 1
  function automatic count_t count_sat(input io_vec_t bits);
    count_t node[IoW];
    for (int i = 0; i < int'(IoW); i++) node[i] = count_t'(bits[i]);
    for (int l = 0; l < int'(TreeLevels); l++) begin
      for (int i = 0; i < int'(IoW); i += 2 << l) begin
        if (i + (1 << l) < int'(IoW)) node[i] = add_sat(node[i], node[i+(1<<l)]);
      end
    end
    return node[0];
  endfunction

  // Lowest set bit as {found, index}
  function automatic pick_t first_set(input io_vec_t bits);
    pick_t node[IoW];
    for (int i = 0; i < int'(IoW); i++) node[i] = {bits[i], IoIdxW'(i)};
    for (int l = 0; l < int'(TreeLevels); l++) begin
      for (int i = 0; i < int'(IoW); i += 2 << l) begin
        if (i + (1 << l) < int'(IoW) && !node[i][IoIdxW]) node[i] = node[i+(1<<l)];
      end
    end
    return node[0];
  endfunction

  // Table indices beyond the last entry read as empty
  function automatic logic entry_bit(input logic [Entries-1:0] bits, input logic [IdxW-1:0] idx);
    logic value;
    value = 1'b0;
    for (int e = 0; e < int'(Entries); e++) if (idx == IdxW'(e)) value = bits[e];
    return value;
  endfunction

  function automatic logic [RowW-1:0] entry_row_at(input logic [IdxW-1:0] idx);
    logic [RowW-1:0] value;
    value = '0;
    for (int e = 0; e < int'(Entries); e++) if (idx == IdxW'(e)) value = entry_row[e];
    return value;
  endfunction

  // ALLOCATION STATE
  typedef enum logic [4:0] {
    S_RUN,
    S_DRAIN,
    S_PREP,
    S_INIT,
    S_SCAN,
    S_COL_MAX,
    S_COL_PICK,
    S_DECIDE,
    S_ROW_READ,
    S_ROW_SUB,
    S_SPLIT_READ,
    S_SPLIT_PICK,
    S_BIND_SCAN,
    S_BIND_EVAL,
    S_BIND_ROW,
    S_LIST,
    S_MASK,
    S_CHECK_SCAN,
    S_FINISH,
    S_DONE
  } state_e;

  state_e state_q;
  state_e state_d;

  // One counter and one IO priority encoder serve the run and every allocation step
  count_t shared_count;
  pick_t shared_first;

  // ALLOCATION SIGNALS
  logic [Entries-1:0] row_sel_q;  // main rows given a spare row
  io_vec_t col_sel_q;  // IOs taken out of the data path
  logic [Entries-1:0] row_bound_q;
  count_t row_count_q;
  count_t col_count_q;
  count_t rows_left;
  count_t cols_left;
  logic [RowSlots-1:0] spare_assigned_q;
  logic alloc_fail_q;
  logic result_valid_q;
  logic repairable_q;
  logic [MAX_SPARE_ROWS-1:0] row_valid_q;
  logic [MAX_SPARE_ROWS-1:0][MAX_ROW_W-1:0] row_q;

  assign rows_left = count_t'(R) - row_count_q;
  assign cols_left = count_t'(C) - col_count_q;

  // SCAN OF THE TABLE
  // One entry per cycle: read, count its uncovered faults, then compare with the best so far.
  // The best entry is ranked by class first: a must-repair row, then for ESP a row of two or
  // more faults, then any row with a fault. Inside a class RM prefers the larger count, and the
  // lower physical row wins a tie.
  typedef enum logic [2:0] {
    SCAN_NONE,
    SCAN_SUB,   // take must-repair rows out of the IO counts
    SCAN_PICK,  // best row of the step
    SCAN_BIND,  // lowest replaced row not yet bound
    SCAN_CHECK  // coverage of every stored fault
  } scan_e;

  scan_e scan_mode;
  logic scan_run_q;
  logic [IdxW-1:0] scan_ptr_q;
  logic s1_valid_q;
  logic [IdxW-1:0] s1_idx_q;
  logic s2_valid_q;
  logic [IdxW-1:0] s2_idx_q;
  count_t s2_rc_q;
  logic [1:0] s2_class_q;
  logic s2_elig_q;
  logic best_valid_q;
  logic [IdxW-1:0] best_idx_q;
  count_t best_rc_q;
  logic [1:0] best_class_q;
  logic [RowW-1:0] best_row_q;
  logic scan_done;
  logic scan_start;

  io_vec_t s1_uncovered;
  count_t s1_rc;
  logic s1_sel;
  logic s1_elig;
  logic [1:0] s1_class;
  logic s2_better;
  logic [RowW-1:0] s2_row;
  logic s2_by_count;

  always_comb begin
    case (state_q)
      S_INIT: scan_mode = SCAN_SUB;
      S_SCAN: scan_mode = SCAN_PICK;
      S_BIND_SCAN: scan_mode = SCAN_BIND;
      S_CHECK_SCAN: scan_mode = SCAN_CHECK;
      default: scan_mode = SCAN_NONE;
    endcase
    s1_uncovered = vec_rd_data & ~col_sel_q;
    s1_rc = shared_count;
    s1_sel = entry_bit(row_sel_q, s1_idx_q);
    s1_elig = 1'b0;
    s1_class = 2'd1;
    if (scan_mode == SCAN_PICK) begin
      s1_elig = !s1_sel && (s1_rc != '0);
      if (s1_rc > cols_left) s1_class = 2'd3;
      else if (!RepairMost && (s1_rc >= count_t'(2))) s1_class = 2'd2;
    end else if (scan_mode == SCAN_BIND) begin
      s1_elig = s1_sel && !entry_bit(row_bound_q, s1_idx_q);
    end
    s2_row = entry_row_at(s2_idx_q);
    s2_by_count = RepairMost && (scan_mode == SCAN_PICK) && (s2_class_q == 2'd1);
    s2_better = s2_elig_q && (!best_valid_q || (s2_class_q > best_class_q) ||
        ((s2_class_q == best_class_q) && ((s2_by_count && (s2_rc_q > best_rc_q)) ||
        ((!s2_by_count || (s2_rc_q == best_rc_q)) && (s2_row < best_row_q)))));
  end

  assign scan_done = !scan_run_q && !s1_valid_q && !s2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_run_q <= 1'b0;
      scan_ptr_q <= '0;
      s1_valid_q <= 1'b0;
      s1_idx_q <= '0;
      s2_valid_q <= 1'b0;
      s2_idx_q <= '0;
      s2_rc_q <= '0;
      s2_class_q <= '0;
      s2_elig_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_idx_q <= '0;
      best_rc_q <= '0;
      best_class_q <= '0;
      best_row_q <= '0;
    end else if (clear) begin
      scan_run_q   <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      best_valid_q <= 1'b0;
    end else if (scan_start) begin
      scan_run_q   <= fill != '0;
      scan_ptr_q   <= '0;
      best_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= scan_run_q;
      s1_idx_q   <= scan_ptr_q;
      if (scan_run_q) begin
        scan_ptr_q <= scan_ptr_q + 1'b1;
        if (FillW'(scan_ptr_q) + 1'b1 == fill) scan_run_q <= 1'b0;
      end
      s2_valid_q <= s1_valid_q;
      s2_idx_q   <= s1_idx_q;
      s2_rc_q    <= s1_rc;
      s2_class_q <= s1_class;
      s2_elig_q  <= s1_valid_q && s1_elig;
      if (s2_valid_q && s2_better) begin
        best_valid_q <= 1'b1;
        best_idx_q   <= s2_idx_q;
        best_rc_q    <= s2_rc_q;
        best_class_q <= s2_class_q;
        best_row_q   <= s2_row;
      end
    end
  end

  // IO CHOICE
  // From the uncovered row counts per IO: the lowest must-repair IO, then the scheme's IO (RM the
  // lowest IO of the largest count, ESP the lowest IO of two or more).
  io_vec_t col_avail;
  io_vec_t col_ge;
  io_vec_t col_force_pred;
  io_vec_t col_pred;
  count_t col_max;
  count_t col_max_q;
  logic col_force_found_q;
  logic [IoIdxW-1:0] col_force_idx_q;
  logic col_found_q;
  logic [IoIdxW-1:0] col_idx_q;

  always_comb begin
    col_avail = ~col_sel_q;
    col_max   = '0;
    col_ge    = '0;
    for (int t = 1; t <= int'(R); t++) begin
      for (int i = 0; i < int'(IoW); i++) col_ge[i] = col_avail[i] && (int'(io_count[i]) >= t);
      if (col_ge != '0) col_max = count_t'(t);
    end
    for (int i = 0; i < int'(IoW); i++) begin
      col_force_pred[i] = col_avail[i] && (count_t'(io_count[i]) > rows_left);
      if (RepairMost) begin
        col_pred[i] = col_avail[i] && (col_max_q != '0) && (count_t'(io_count[i]) == col_max_q);
      end else begin
        col_pred[i] = col_avail[i] && (count_t'(io_count[i]) >= count_t'(2));
      end
    end
  end

  // SPARE ROW BINDING
  // Spare rows are weighed one per cycle: the fewest faulty IOs not taken out, lower index on a tie.
  logic [SpareIdxW-1:0] eval_idx_q;
  logic eval_last;
  io_vec_t eval_vec;
  logic min_valid_q;
  logic [SpareIdxW-1:0] min_idx_q;
  count_t min_count_q;
  io_vec_t min_vec;
  logic bind_fits;
  logic [1:0] min_slot;

  assign min_slot = 2'(min_idx_q);

  always_comb begin
    eval_vec = '0;
    min_vec  = '0;
    for (int k = 0; k < int'(R); k++) begin
      if (eval_idx_q == SpareIdxW'(k)) eval_vec = spare_vec[k] & ~col_sel_q;
      if (min_idx_q == SpareIdxW'(k)) min_vec = spare_vec[k];
    end
    eval_last = int'(eval_idx_q) + 1 >= int'(R);
    bind_fits = min_valid_q && (min_count_q <= cols_left);
  end

  // ALLOCATION SEQUENCE
  logic prep_fail;
  count_t init_col_count;
  logic take_row;
  logic take_col;
  logic [IoIdxW-1:0] take_col_idx;
  logic fail_now;

  assign init_col_count = shared_count;
  assign prep_fail = overflow || (init_col_count > count_t'(C)) || (reserved_rows > count_t'(R));

  always_comb begin
    state_d = state_q;
    take_row = 1'b0;
    take_col = 1'b0;
    take_col_idx = col_idx_q;
    fail_now = 1'b0;
    case (state_q)
      S_RUN: if (analyse) state_d = S_DRAIN;
      S_DRAIN: if (drained) state_d = S_PREP;
      S_PREP: state_d = prep_fail ? S_FINISH : S_INIT;
      S_INIT: if (scan_done) state_d = S_SCAN;
      S_SCAN: if (scan_done) state_d = S_COL_MAX;
      S_COL_MAX: state_d = S_COL_PICK;
      S_COL_PICK: state_d = S_DECIDE;
      S_DECIDE: begin
        if (!best_valid_q) begin
          state_d = S_BIND_SCAN;
        end else if (best_class_q == 2'd3) begin
          // Must-repair row
          take_row = rows_left != '0;
          fail_now = rows_left == '0;
          state_d  = (rows_left != '0) ? S_ROW_READ : S_FINISH;
        end else if (col_force_found_q) begin
          // Must-repair IO
          take_col = cols_left != '0;
          take_col_idx = col_force_idx_q;
          fail_now = cols_left == '0;
          state_d = (cols_left != '0) ? S_SCAN : S_FINISH;
        end else if (rows_left == '0 || cols_left == '0) begin
          // Unreachable once must-repair has settled, kept as a safe end
          fail_now = 1'b1;
          state_d  = S_FINISH;
        end else if (RepairMost) begin
          if (col_found_q && (col_max_q > best_rc_q)) begin
            take_col = 1'b1;
            state_d  = S_SCAN;
          end else begin
            take_row = 1'b1;
            state_d  = S_ROW_READ;
          end
        end else if (best_class_q == 2'd2) begin
          take_row = 1'b1;
          state_d  = S_ROW_READ;
        end else if (col_found_q) begin
          take_col = 1'b1;
          state_d  = S_SCAN;
        end else if (rows_left >= cols_left) begin
          // Single fault on a spare row
          take_row = 1'b1;
          state_d  = S_ROW_READ;
        end else begin
          state_d = S_SPLIT_READ;
        end
      end
      S_ROW_READ: state_d = S_ROW_SUB;
      S_ROW_SUB: state_d = S_SCAN;
      S_SPLIT_READ: state_d = S_SPLIT_PICK;
      S_SPLIT_PICK: begin
        // Single fault on a column entry: its IO is the only uncovered one of the row
        take_col = shared_first[IoIdxW];
        take_col_idx = shared_first[IoIdxW-1:0];
        fail_now = !shared_first[IoIdxW];
        state_d = shared_first[IoIdxW] ? S_SCAN : S_FINISH;
      end
      S_BIND_SCAN: if (scan_done) state_d = best_valid_q ? S_BIND_EVAL : S_LIST;
      S_BIND_EVAL: if (eval_last) state_d = S_BIND_ROW;
      S_BIND_ROW: begin
        fail_now = !bind_fits;
        state_d  = bind_fits ? S_BIND_SCAN : S_FINISH;
      end
      S_LIST: if (!shared_first[IoIdxW]) state_d = S_MASK;
      S_MASK: state_d = S_CHECK_SCAN;
      S_CHECK_SCAN: if (scan_done) state_d = S_FINISH;
      S_FINISH: state_d = S_DONE;
      default: ;
    endcase
    scan_start = (state_d != state_q) && ((state_d == S_INIT) || (state_d == S_SCAN) ||
        (state_d == S_BIND_SCAN) || (state_d == S_CHECK_SCAN));
  end

  // RAM read port after the run: the scans and single reads
  always_comb begin
    if (state_q == S_ROW_READ || state_q == S_SPLIT_READ) begin
      alloc_rd_en  = 1'b1;
      alloc_rd_idx = best_idx_q;
    end else begin
      alloc_rd_en  = scan_run_q;
      alloc_rd_idx = scan_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_RUN;
      row_sel_q <= '0;
      col_sel_q <= '0;
      row_bound_q <= '0;
      row_count_q <= '0;
      col_count_q <= '0;
      col_max_q <= '0;
      col_force_found_q <= 1'b0;
      col_force_idx_q <= '0;
      col_found_q <= 1'b0;
      col_idx_q <= '0;
      spare_assigned_q <= '0;
      eval_idx_q <= '0;
      min_valid_q <= 1'b0;
      min_idx_q <= '0;
      min_count_q <= '0;
      alloc_fail_q <= 1'b0;
      result_valid_q <= 1'b0;
      repairable_q <= 1'b0;
      row_valid_q <= '0;
      row_q <= '0;
    end else if (clear) begin
      state_q <= S_RUN;
      row_sel_q <= '0;
      col_sel_q <= '0;
      row_bound_q <= '0;
      row_count_q <= '0;
      col_count_q <= '0;
      spare_assigned_q <= '0;
      alloc_fail_q <= 1'b0;
      result_valid_q <= 1'b0;
      repairable_q <= 1'b0;
      row_valid_q <= '0;
      row_q <= '0;
    end else begin
      state_q <= state_d;
      if (take_row) begin
        row_sel_q[best_idx_q] <= 1'b1;
        row_count_q <= row_count_q + 1'b1;
      end
      if (take_col) begin
        col_sel_q[take_col_idx] <= 1'b1;
        col_count_q <= col_count_q + 1'b1;
      end
      if (fail_now) alloc_fail_q <= 1'b1;

      case (state_q)
        S_PREP: begin
          row_sel_q <= entry_reserved;
          col_sel_q <= col_reserved;
          row_count_q <= reserved_rows;
          col_count_q <= init_col_count;
          alloc_fail_q <= prep_fail;
        end
        S_COL_MAX: begin
          col_max_q <= col_max;
          col_force_found_q <= shared_first[IoIdxW];
          col_force_idx_q <= shared_first[IoIdxW-1:0];
        end
        S_COL_PICK: begin
          col_found_q <= shared_first[IoIdxW];
          col_idx_q   <= shared_first[IoIdxW-1:0];
        end
        S_BIND_SCAN: begin
          eval_idx_q  <= '0;
          min_valid_q <= 1'b0;
        end
        S_BIND_EVAL: begin
          if (!spare_assigned_q[eval_idx_q] && (!min_valid_q || (shared_count < min_count_q))) begin
            min_valid_q <= 1'b1;
            min_idx_q   <= eval_idx_q;
            min_count_q <= shared_count;
          end
          eval_idx_q <= eval_idx_q + 1'b1;
        end
        S_BIND_ROW: begin
          if (bind_fits) begin
            spare_assigned_q[min_idx_q] <= 1'b1;
            row_valid_q[min_slot] <= 1'b1;
            row_q[min_slot] <= MAX_ROW_W'(best_row_q);
            row_bound_q[best_idx_q] <= 1'b1;
            col_sel_q <= col_sel_q | min_vec;
            col_count_q <= col_count_q + min_count_q;
          end
        end
        S_FINISH: begin
          result_valid_q <= 1'b1;
          repairable_q   <= !alloc_fail_q && check_pass;
        end
        default: ;
      endcase
    end
  end

  // IO COUNT SUBTRACTION
  always_comb begin
    count_sub = '0;
    if (scan_mode == SCAN_SUB && s1_valid_q && s1_sel) count_sub = s1_uncovered;
    if (state_q == S_ROW_SUB) count_sub = vec_rd_data & ~col_sel_q;
  end

  // SHARED COUNTER AND ENCODER
  io_vec_t count_in;
  io_vec_t first_in;

  always_comb begin
    case (state_q)
      S_RUN, S_DRAIN: count_in = upd_vec;
      S_PREP: count_in = col_reserved;
      S_BIND_EVAL: count_in = eval_vec;
      default: count_in = s1_uncovered;
    endcase
    case (state_q)
      S_COL_MAX: first_in = col_force_pred;
      S_SPLIT_PICK: first_in = vec_rd_data & ~col_sel_q;
      S_LIST: first_in = list_mask;
      default: first_in = col_pred;
    endcase
    shared_count = count_sat(count_in);
    shared_first = first_set(first_in);
  end

  // OUTPUTS
  assign idle = state_q == S_RUN || state_q == S_DONE;
  assign run_phase = state_q == S_RUN;
  assign drain_phase = state_q == S_DRAIN;
  assign upd_count = shared_count;
  assign list_start = (state_q == S_BIND_SCAN) && (state_d == S_LIST);
  assign list_phase = state_q == S_LIST;
  assign mask_phase = state_q == S_MASK;
  assign check_sample = s1_valid_q && (scan_mode == SCAN_CHECK) && !s1_sel;
  assign col_sel = col_sel_q;
  assign col_count = col_count_q;
  assign spare_assigned = spare_assigned_q;
  assign first_pick = shared_first;
  assign result_valid = result_valid_q;
  assign repairable = repairable_q;
  assign row_valid = row_valid_q;
  assign row = row_q;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_scan_read :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> vec_rd_valid);
  a_spares_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != S_RUN && !alloc_fail_q |-> row_count_q <= count_t'(R) &&
      col_count_q <= count_t'(C));
  a_scan_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) scan_run_q |-> FillW'(scan_ptr_q) < fill);
  /* verilator lint_on SYNCASYNCNET */

endmodule
