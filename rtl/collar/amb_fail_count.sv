// Fail counters of one collar: per-IO counts and a table of the first failing rows.
module amb_fail_count
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    localparam int unsigned CountIndexW = COLLAR_REG_W - 1  // count words 0 to 127
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,     // run start
    // One pulse per failing read operation
    input  logic                      in_valid,
    input  logic [MAX_RAW_ADDR_W-1:0] in_addr,
    input  logic [      MAX_IO_W-1:0] in_bits,
    // Count window
    input  logic [   CountIndexW-1:0] rd_index,
    output logic [              31:0] rd_data
);

  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned MuxBits = clog2u(int'(SHAPE.mux));
  localparam int unsigned RawRows = shape_raw_words(SHAPE) / int'(SHAPE.mux);
  localparam int unsigned RowW = (RawRows > 1) ? clog2u(RawRows) : 1;
  localparam int unsigned RowFieldW = MAX_RAW_ADDR_W;  // raw rows fit the raw address width
  localparam int unsigned TrackedW = clog2u(COUNT_ROWS + 1);
  localparam int unsigned IoPerWord = 32 / COUNT_W;
  localparam int unsigned IoWords = (IoW + IoPerWord - 1) / IoPerWord;
  localparam int unsigned StatusOverflow = TrackedW;
  localparam int unsigned StatusUntracked = 32 - COUNT_UNTRACKED_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_ROWS-1:0] entry_vec_t;

  // PER-IO COUNTS
  count_t [IoW-1:0] io_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_count_q <= '0;
    end else if (clear) begin
      io_count_q <= '0;
    end else if (in_valid) begin
      for (int i = 0; i < int'(IoW); i++) begin
        if (in_bits[i] && (io_count_q[i] != '1)) io_count_q[i] <= io_count_q[i] + 1'b1;
      end
    end
  end

  // ROW OF THE READ
  // Raw spare rows follow the main rows unscrambled, so their row is the raw address over mux.
  logic map_spare;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_ROW_W-1:0] map_row;
  logic [2:0] map_col;
  logic [MAX_WORD_ADDR_W-1:0] map_phys;
  logic [MAX_RAW_ADDR_W-1:0] raw_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RowW-1:0] in_row;

  amb_addr_scramble #(
      .SHAPE(SHAPE)
  ) u_scramble (
      .log_addr (in_addr),
      .spare    (map_spare),
      .row      (map_row),
      .col      (map_col),
      .phys_addr(map_phys)
  );

  assign raw_row = in_addr >> MuxBits;
  assign in_row  = map_spare ? RowW'(raw_row) : RowW'(map_row);

  // ROW TABLE STATE
  // Entries fill in order, so the valid bits form a thermometer.
  entry_vec_t entry_valid_q;
  logic [COUNT_ROWS-1:0][RowW-1:0] entry_row_q;
  count_t [COUNT_ROWS-1:0] entry_count_q;
  logic [TrackedW-1:0] tracked_q;
  logic overflow_q;
  logic [COUNT_UNTRACKED_W-1:0] untracked_q;

  // UPDATE STAGE SIGNALS
  logic upd_valid_q;
  logic [RowW-1:0] upd_row_q;
  entry_vec_t upd_hit_q;
  logic upd_full;
  logic upd_alloc;
  logic upd_untracked;
  entry_vec_t free_slot;

  assign upd_full = entry_valid_q[COUNT_ROWS-1];
  assign upd_alloc = upd_valid_q && (upd_hit_q == '0) && !upd_full;
  assign upd_untracked = upd_valid_q && (upd_hit_q == '0) && upd_full;
  assign free_slot = ~entry_valid_q & {entry_valid_q[COUNT_ROWS-2:0], 1'b1};

  // COMPARE STAGE
  // The row allocated in this cycle is not yet in the table, so a read of the same row right
  // behind it takes the new entry from the update stage.
  entry_vec_t lookup_hit;
  logic forward_alloc;

  assign forward_alloc = upd_alloc && (upd_row_q == in_row);

  always_comb begin
    for (int k = 0; k < int'(COUNT_ROWS); k++) begin
      lookup_hit[k] = entry_valid_q[k] && (entry_row_q[k] == in_row);
    end
    if (forward_alloc) lookup_hit = lookup_hit | free_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      upd_row_q   <= '0;
      upd_hit_q   <= '0;
    end else begin
      upd_valid_q <= in_valid && !clear;
      if (in_valid) begin
        upd_row_q <= in_row;
        upd_hit_q <= lookup_hit;
      end
    end
  end

  // UPDATE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_row_q <= '0;
      entry_count_q <= '0;
      tracked_q <= '0;
      overflow_q <= 1'b0;
      untracked_q <= '0;
    end else if (clear) begin
      entry_valid_q <= '0;
      tracked_q <= '0;
      overflow_q <= 1'b0;
      untracked_q <= '0;
    end else begin
      for (int k = 0; k < int'(COUNT_ROWS); k++) begin
        if (upd_valid_q && upd_hit_q[k] && (entry_count_q[k] != '1)) begin
          entry_count_q[k] <= entry_count_q[k] + 1'b1;
        end
        if (upd_alloc && free_slot[k]) begin
          entry_valid_q[k] <= 1'b1;
          entry_row_q[k]   <= upd_row_q;
          entry_count_q[k] <= count_t'(1);
        end
      end
      if (upd_alloc) tracked_q <= tracked_q + 1'b1;
      if (upd_untracked) begin
        overflow_q <= 1'b1;
        if (untracked_q != '1) untracked_q <= untracked_q + 1'b1;
      end
    end
  end

  // COUNT WINDOW
  // IO 4j + b sits in byte b of IO word j, and IOs past the shape's width read 0.
  logic [IoWords-1:0][31:0] io_word;

  assign io_word = (IoWords * 32)'(io_count_q);

  always_comb begin
    rd_data = '0;
    if (rd_index == CountIndexW'(0)) begin
      rd_data[TrackedW-1:0] = tracked_q;
      rd_data[StatusOverflow] = overflow_q;
      rd_data[31:StatusUntracked] = untracked_q;
    end
    for (int k = 0; k < int'(COUNT_ROWS); k++) begin
      if ((rd_index == CountIndexW'(COUNT_ROW_WORD + k)) && entry_valid_q[k]) begin
        rd_data[RowFieldW-1:0] = RowFieldW'(entry_row_q[k]);
        rd_data[31-:COUNT_W]   = entry_count_q[k];
      end
    end
    for (int j = 0; j < int'(IoWords); j++) begin
      if (rd_index == CountIndexW'(COUNT_IO_WORD + j)) rd_data = io_word[j];
    end
  end

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_tracked_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tracked_q) <= COUNT_ROWS);
  a_tracked_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid_q == entry_vec_t'((1 << tracked_q) - 1));
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_q |-> $onehot0(upd_hit_q));
  a_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid_q |-> (upd_hit_q & ~entry_valid_q) == '0);
  a_overflow_full :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_q |-> upd_full);
  a_untracked_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (untracked_q != '0) |-> overflow_q);
  a_untracked_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      (untracked_q == '1) && !clear |=> untracked_q == '1);

  for (genvar k = 0; k < COUNT_ROWS; k++) begin : g_row_assert
    a_row_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[k] |-> entry_count_q[k] != '0);
    a_row_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[k] && (entry_count_q[k] == '1) && !clear |=> entry_count_q[k] == '1);
    for (genvar l = k + 1; l < COUNT_ROWS; l++) begin : g_pair
      a_row_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid_q[l] |-> entry_row_q[k] != entry_row_q[l]);
    end
  end

  for (genvar i = 0; i < IoW; i++) begin : g_io_assert
    a_io_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        (io_count_q[i] == '1) && !clear |=> io_count_q[i] == '1);
    a_io_step :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (io_count_q[i] == $past(
        io_count_q[i]
    )) || (io_count_q[i] == $past(
        io_count_q[i]
    ) + 1'b1));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
