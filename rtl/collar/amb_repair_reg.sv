// Repair register of one collar: its chain segment, the active repair state and the steering registers.
module amb_repair_reg
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1,
    localparam int unsigned CamEntries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1,
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned IoW = shape_io_w(SHAPE),
    localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Chain
    input  logic                                              chain_shift,
    input  logic                                              chain_in,
    output logic                                              chain_out_valid,
    output logic                                              chain_out,
    input  logic                                              chain_capture,
    input  logic                                              capture_result,
    input  amb_repair_t                                       result,
    input  logic                                              chain_apply,
    // Active state
    output amb_repair_t                                       active,
    output logic                                              applying,
    // Steering registers
    output logic        [  RowSlots-1:0]                      spare_row_valid,
    output logic        [  RowSlots-1:0][      MAX_ROW_W-1:0] spare_row_addr,
    output logic        [     DataW-1:0][         ShiftW-1:0] io_rd_shift,
    output logic        [       IoW-1:0][         ShiftW-1:0] io_wr_shift,
    output logic        [CamEntries-1:0]                      cam_valid,
    output logic        [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr
);

  localparam int SpareRows = int'(SHAPE.spare_rows);
  localparam int SpareCols = int'(SHAPE.spare_cols);
  localparam int SpareWords = int'(SHAPE.spare_words);
  localparam int RowW = shape_row_idx_w(SHAPE);
  localparam int IoIdxW = shape_io_idx_w(SHAPE);
  localparam int WordW = shape_addr_w(SHAPE);
  localparam int unsigned SegW = shape_seg_w(SHAPE);
  localparam int unsigned SegSlots = (SegW > 0) ? SegW : 1;
  localparam int unsigned ColSlots = (SpareCols > 0) ? SpareCols : 1;
  localparam logic [MAX_SPARE_ROWS-1:0] RowMask = MAX_SPARE_ROWS'((1 << SpareRows) - 1);
  localparam logic [MAX_SPARE_COLS-1:0] ColMask = MAX_SPARE_COLS'((1 << SpareCols) - 1);
  localparam logic [MAX_SPARE_WORDS-1:0] WordMask = MAX_SPARE_WORDS'((1 << SpareWords) - 1);
  localparam int unsigned ColBase = SpareRows * (1 + RowW);
  localparam int unsigned WordBase = ColBase + SpareCols * (1 + IoIdxW);

  // SEGMENT PACKING
  // Position 0 leaves the segment first: row 0 valid, row 0 value from bit 0, then the next entry.
  function automatic logic [SegSlots-1:0] pack(input amb_repair_t state);
    logic [SegSlots-1:0] seg;
    seg = '0;
    for (int k = 0; k < SpareRows; k++) begin
      seg[k*(1+RowW)] = state.row_valid[k];
      for (int b = 0; b < RowW; b++) seg[k*(1+RowW)+1+b] = state.row[k][b];
    end
    for (int k = 0; k < SpareCols; k++) begin
      seg[ColBase+k*(1+IoIdxW)] = state.col_valid[k];
      for (int b = 0; b < IoIdxW; b++) seg[ColBase+k*(1+IoIdxW)+1+b] = state.col[k][b];
    end
    for (int k = 0; k < SpareWords; k++) begin
      seg[WordBase+k*(1+WordW)] = state.word_valid[k];
      for (int b = 0; b < WordW; b++) seg[WordBase+k*(1+WordW)+1+b] = state.word[k][b];
    end
    return seg;
  endfunction

  function automatic amb_repair_t unpack(input logic [SegSlots-1:0] seg);
    amb_repair_t state;
    state = '0;
    for (int k = 0; k < SpareRows; k++) begin
      state.row_valid[k] = seg[k*(1+RowW)];
      for (int b = 0; b < RowW; b++) state.row[k][b] = seg[k*(1+RowW)+1+b];
    end
    for (int k = 0; k < SpareCols; k++) begin
      state.col_valid[k] = seg[ColBase+k*(1+IoIdxW)];
      for (int b = 0; b < IoIdxW; b++) state.col[k][b] = seg[ColBase+k*(1+IoIdxW)+1+b];
    end
    for (int k = 0; k < SpareWords; k++) begin
      state.word_valid[k] = seg[WordBase+k*(1+WordW)];
      for (int b = 0; b < WordW; b++) state.word[k][b] = seg[WordBase+k*(1+WordW)+1+b];
    end
    return state;
  endfunction

  // SEGMENT
  logic [SegSlots-1:0] seg_q;
  amb_repair_t active_q;

  if (SegW > 0) begin : g_segment
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg_q <= '0;
      end else if (chain_capture) begin
        seg_q <= pack(capture_result ? result : active_q);
      end else if (chain_shift) begin
        seg_q <= SegSlots'({chain_in, seg_q} >> 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_out_valid <= 1'b0;
        chain_out <= 1'b0;
      end else begin
        chain_out_valid <= chain_shift;
        chain_out <= chain_shift && seg_q[0];
      end
    end

  end else begin : g_pass
    // A collar without spares only forwards the chain.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{capture_result, result};
    /* verilator lint_on UNUSEDSIGNAL */
    assign seg_q  = '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_out_valid <= 1'b0;
        chain_out <= 1'b0;
      end else begin
        chain_out_valid <= chain_shift;
        chain_out <= chain_shift && chain_in;
      end
    end
  end

  // ACTIVE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (chain_apply) begin
      active_q <= unpack(seg_q);
    end
  end

  assign active = active_q;

  // APPLY WINDOW
  logic [1:0] apply_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_q <= '0;
    else apply_q <= {apply_q[0], chain_apply};
  end

  assign applying = chain_apply || (|apply_q);

  // ROW AND WORD REGISTERS
  for (genvar k = 0; k < RowSlots; k++) begin : g_row
    assign spare_row_valid[k] = active_q.row_valid[k];
    assign spare_row_addr[k]  = active_q.row[k];
  end

  for (genvar k = 0; k < CamEntries; k++) begin : g_word
    assign cam_valid[k] = active_q.word_valid[k];
    assign cam_addr[k]  = active_q.word[k];
  end

  // COLUMN STAGE
  // An entry counts once, and only when it names an IO of the macro. Its rank among the counted
  // entries makes the shift independent of the entry order.
  logic [ColSlots-1:0] col_used;
  logic [ColSlots-1:0][IO_IDX_W-1:0] col_rank;
  logic [ColSlots-1:0] col_used_q;
  logic [ColSlots-1:0][IO_IDX_W-1:0] col_io_q;
  logic [ColSlots-1:0][IO_IDX_W-1:0] col_free_q;  // free IOs below the listed one

  always_comb begin
    col_used = '0;
    col_rank = '0;
    for (int k = 0; k < SpareCols; k++) begin
      col_used[k] = active_q.col_valid[k] && (int'(active_q.col[k]) < IoW);
      for (int j = 0; j < k; j++) begin
        if (active_q.col_valid[j] && (active_q.col[j] == active_q.col[k])) col_used[k] = 1'b0;
      end
    end
    for (int k = 0; k < SpareCols; k++) begin
      for (int j = 0; j < SpareCols; j++) begin
        if (col_used[j] && (active_q.col[j] < active_q.col[k])) col_rank[k] = col_rank[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_used_q <= '0;
      col_io_q   <= '0;
      col_free_q <= '0;
    end else begin
      col_used_q <= col_used;
      for (int k = 0; k < ColSlots; k++) begin
        col_io_q[k]   <= (k < SpareCols) ? active_q.col[k] : '0;
        col_free_q[k] <= (k < SpareCols) ? active_q.col[k] - col_rank[k] : '0;
      end
    end
  end

  // SHIFT REGISTERS
  // Data bit i sits on the i-th free IO, so it moves up by the listed IOs with at most i free IOs
  // below them. IO p carries data from as many places down as there are listed IOs below it.
  if (SpareCols > 0) begin : g_shift
    logic [DataW-1:0][ShiftW-1:0] rd_shift_d;
    logic [  IoW-1:0][ShiftW-1:0] wr_shift_d;

    always_comb begin
      rd_shift_d = '0;
      wr_shift_d = '0;
      for (int i = 0; i < DataW; i++) begin
        for (int k = 0; k < SpareCols; k++) begin
          if (col_used_q[k] && (int'(col_free_q[k]) <= i)) rd_shift_d[i] = rd_shift_d[i] + 1'b1;
        end
      end
      for (int p = 0; p < IoW; p++) begin
        for (int k = 0; k < SpareCols; k++) begin
          if (col_used_q[k] && (int'(col_io_q[k]) < p)) wr_shift_d[p] = wr_shift_d[p] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        io_rd_shift <= '0;
        io_wr_shift <= '0;
      end else begin
        io_rd_shift <= rd_shift_d;
        io_wr_shift <= wr_shift_d;
      end
    end

  end else begin : g_no_shift
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cols;
    assign unused_cols = ^{col_used_q, col_io_q, col_free_q};
    /* verilator lint_on UNUSEDSIGNAL */
    assign io_rd_shift = '0;
    assign io_wr_shift = '0;
  end

  // ASSERTIONS
  logic shift_over;  // a data bit would read past the macro's top IO

  always_comb begin
    shift_over = 1'b0;
    for (int i = 0; i < DataW; i++) shift_over |= int'(io_rd_shift[i]) > SpareCols;
    for (int p = 0; p < IoW; p++) shift_over |= int'(io_wr_shift[p]) > SpareCols;
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_apply_alone :
  assert property (@(posedge clk) disable iff (!rst_n) chain_apply |-> !chain_shift && !chain_capture);
  a_capture_alone :
  assert property (@(posedge clk) disable iff (!rst_n) chain_capture |-> !chain_shift);
  a_active_changes_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(chain_apply) |-> $stable(active_q));
  a_shift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_over);
  a_unused_entries_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((active_q.row_valid & ~RowMask) == '0) && ((active_q.col_valid & ~ColMask) == '0) &&
      ((active_q.word_valid & ~WordMask) == '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule
