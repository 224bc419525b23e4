// Fuse load: header and record checks, record expansion into the chain stream, CRC and apply.
module amb_fuse_load
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT),
    localparam int unsigned EntryCntW = FUSE_ENTRY_W + 1,
    localparam int unsigned WordCntW = FUSE_ADDR_W + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             active,
    // Fuse reads
    output logic                             read,
    output logic          [ FUSE_ADDR_W-1:0] read_addr,
    input  logic                             read_ready,
    input  logic                             rd_valid,
    input  logic          [            31:0] rd_data,
    output logic                             pop,
    input  logic                             fuse_idle,
    // Entry walk
    input  logic          [   EntryCntW-1:0] entry,
    input  logic          [             4:0] bit_index,
    input  logic                             last_bit,
    input  logic                             walk_done,
    output logic          [   EntryCntW-1:0] rec_entry,
    input  logic          [             4:0] rec_width,
    // Chain
    output logic                             expand,
    output logic                             push_bit,
    input  logic                             drained,
    input  logic                             chain_shift,
    input  logic                             chain_apply,
    output logic                             apply,
    // Result
    output logic                             done,
    output logic                             blank,
    output amb_fuse_err_e                    err,
    output logic          [FUSE_ENTRY_W-1:0] records
);

  localparam int Entries = int'(cfg_entries(CFG));
  localparam int MaxRecords = (Entries < int'(FUSE_WORDS) - 2) ? Entries : int'(FUSE_WORDS) - 2;
  localparam int unsigned ValueIdxW = clog2u(FUSE_REC_VALUE_W);
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  // STATE
  logic [WordCntW-1:0] rd_addr_q;  // next word to read
  logic [WordCntW-1:0] word_q;  // next word to take from the read buffer
  logic head_ok_q;
  logic stop_q;  // blank, corrupt or finished: take no more words
  logic crc_ok_q;
  logic applied_q;
  logic [WordCntW-1:0] count_q;  // record count of the header
  logic [WordCntW-1:0] taken_q;  // records taken so far
  logic [EntryCntW-1:0] prev_q;  // entry index of the last record
  logic rec_valid_q;
  logic [EntryCntW-1:0] rec_entry_q;
  logic [FUSE_REC_VALUE_W-1:0] rec_value_q;
  logic hit_q;
  logic blank_q;
  amb_fuse_err_e err_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [WordCntW-1:0] limit;
  logic take_head;
  logic take_record;
  logic take_crc;
  logic hit;
  logic [FUSE_REC_VALUE_W-1:0] rec_value;
  logic rec_value_fits;
  amb_fuse_err_e head_err;
  amb_fuse_err_e rec_err;
  logic head_blank;

  // READS
  // Reads run ahead of the records. Before the header is known they stop at the largest image.
  assign limit = head_ok_q ? count_q + 1'b1 : WordCntW'(MaxRecords + 1);
  assign read = active && !stop_q && (rd_addr_q <= limit);
  assign read_addr = FUSE_ADDR_W'(rd_addr_q);

  // Header check
  always_comb begin
    head_blank = rd_data == '0;
    head_err   = FUSE_ERR_NONE;
    if (!head_blank && (rd_data[31:16] != FUSE_MAGIC)) head_err = FUSE_ERR_HEADER;
    else if (!head_blank && (int'(rd_data[15:0]) > MaxRecords)) head_err = FUSE_ERR_COUNT;
  end

  // Record check
  assign rec_entry = EntryCntW'(rd_data[FUSE_REC_ENTRY+:FUSE_ENTRY_W]);
  assign rec_value = rd_data[FUSE_REC_VALUE_W-1:0];
  assign rec_value_fits = (32'(rec_value) >> rec_width) == '0;

  always_comb begin
    rec_err = FUSE_ERR_NONE;
    if (rd_data[31:FUSE_REC_ENTRY+FUSE_ENTRY_W] != '0) rec_err = FUSE_ERR_RECORD;
    else if ((taken_q != '0) && (rec_entry <= prev_q)) rec_err = FUSE_ERR_ORDER;
    else if ((int'(rec_entry) >= Entries) || !rec_value_fits) rec_err = FUSE_ERR_RECORD;
  end

  // Words leave the buffer in order: header, records as the walk needs them, CRC, then any read
  // made past the image.
  assign take_head = !stop_q && (word_q == '0);
  assign take_record = !stop_q && head_ok_q && (word_q != '0) && (word_q <= count_q) &&
      !rec_valid_q;
  assign take_crc = !stop_q && head_ok_q && (word_q == count_q + 1'b1);
  assign pop = active && rd_valid &&
      (stop_q || take_head || take_record || take_crc || (word_q > count_q + 1'b1));

  // EXPANSION
  // The valid bit waits for the next record unless every record has been used.
  assign hit = rec_valid_q && (rec_entry_q == entry);
  assign expand = active && head_ok_q && !stop_q && !walk_done &&
      ((bit_index != '0) || rec_valid_q || (taken_q == count_q));
  assign push_bit = (bit_index == '0) ? hit : (hit_q && rec_value_q[ValueIdxW'(bit_index-1'b1)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q <= '0;
      word_q <= '0;
      head_ok_q <= 1'b0;
      stop_q <= 1'b0;
      crc_ok_q <= 1'b0;
      count_q <= '0;
      taken_q <= '0;
      prev_q <= '0;
      rec_valid_q <= 1'b0;
      rec_entry_q <= '0;
      rec_value_q <= '0;
      hit_q <= 1'b0;
      blank_q <= 1'b0;
      err_q <= FUSE_ERR_NONE;
    end else if (start) begin
      rd_addr_q <= '0;
      word_q <= '0;
      head_ok_q <= 1'b0;
      stop_q <= 1'b0;
      crc_ok_q <= 1'b0;
      count_q <= '0;
      taken_q <= '0;
      prev_q <= '0;
      rec_valid_q <= 1'b0;
      hit_q <= 1'b0;
      blank_q <= 1'b0;
      err_q <= FUSE_ERR_NONE;
    end else begin
      if (read && read_ready) rd_addr_q <= rd_addr_q + 1'b1;

      if (pop) begin
        word_q <= word_q + 1'b1;
        if (take_head) begin
          if (head_blank) begin
            blank_q <= 1'b1;
            stop_q  <= 1'b1;
          end else if (head_err != FUSE_ERR_NONE) begin
            err_q  <= head_err;
            stop_q <= 1'b1;
          end else begin
            head_ok_q <= 1'b1;
            count_q   <= WordCntW'(rd_data[15:0]);
          end
        end else if (take_record) begin
          if (rec_err != FUSE_ERR_NONE) begin
            err_q  <= rec_err;
            stop_q <= 1'b1;
          end else begin
            taken_q <= taken_q + 1'b1;
            prev_q <= rec_entry;
            rec_valid_q <= 1'b1;
            rec_entry_q <= rec_entry;
            rec_value_q <= rec_value;
          end
        end else if (take_crc) begin
          if (rd_data == ~crc_q) begin
            crc_ok_q <= 1'b1;
          end else begin
            err_q  <= FUSE_ERR_CRC;
            stop_q <= 1'b1;
          end
        end
      end

      if (expand) begin
        if (bit_index == '0) hit_q <= hit;
        if (last_bit && ((bit_index == '0) ? hit : hit_q)) rec_valid_q <= 1'b0;
      end

      if (done) stop_q <= 1'b1;
    end
  end

  // CRC
  amb_crc32 u_crc (
      .crc_in (crc_q),
      .data   (rd_data),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (start) begin
      crc_q <= CrcInit;
    end else if (pop && (take_head || take_record)) begin
      crc_q <= crc_next;
    end
  end

  // APPLY AND END
  // The apply waits for the CRC, every entry pushed and the chain drained.
  assign apply = active && !stop_q && !applied_q && crc_ok_q && walk_done && drained &&
      !chain_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) applied_q <= 1'b0;
    else if (start) applied_q <= 1'b0;
    else if (apply) applied_q <= 1'b1;
  end

  assign done = active && fuse_idle && !pop && !read && drained && !chain_shift &&
      (blank_q || (err_q != FUSE_ERR_NONE) || applied_q) && !chain_apply;

  assign blank = blank_q;
  assign err = err_q;
  assign records = FUSE_ENTRY_W'(taken_q);

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_error_stops :
  assert property (@(posedge clk) disable iff (!rst_n) (err_q != FUSE_ERR_NONE) |-> stop_q);
  a_apply_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> (err_q == FUSE_ERR_NONE) && !blank_q && (taken_q == count_q));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> rd_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
