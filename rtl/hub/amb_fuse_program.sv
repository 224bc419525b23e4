// Fuse programming: chain circulation, record compression, blank checks, writes and read-back.
module amb_fuse_program
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT),
    parameter int unsigned FUSE_DEPTH = 4,  // fuse requests in flight
    parameter int unsigned RING_DEPTH = 32,  // chain bits circulating
    localparam int unsigned WordCntW = FUSE_ADDR_W + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             active,
    // Fuse operations
    output logic                             op_valid,
    input  logic                             op_ready,
    output logic                             op_write,
    output logic          [ FUSE_ADDR_W-1:0] op_addr,
    output logic          [            31:0] op_wdata,
    input  logic                             rd_valid,
    input  logic          [            31:0] rd_data,
    output logic                             pop,
    input  logic                             fuse_idle,
    // Entry walk
    input  logic          [FUSE_ENTRY_W-1:0] entry,
    input  logic          [             4:0] bit_index,
    input  logic                             last_bit,
    // Chain
    output logic                             capture,
    output logic                             feed,
    output logic                             filler,
    output logic                             push_bit,
    input  logic                             chain_out_valid,
    input  logic                             chain_out,
    input  logic                             chain_shift,
    input  logic                             drained,
    input  logic                             nothing_back,     // no bit has left the chain yet
    // Result
    output logic                             done,
    output amb_fuse_err_e                    err,
    output logic          [FUSE_ENTRY_W-1:0] records,
    output logic                             verify_valid,
    output logic          [ FUSE_ADDR_W-1:0] verify_addr
);

  localparam int Entries = int'(cfg_entries(CFG));
  localparam int ChainW = int'(cfg_chain_w(CFG));
  localparam int MaxRecords = (Entries < int'(FUSE_WORDS) - 2) ? Entries : int'(FUSE_WORDS) - 2;
  localparam int unsigned RingPtrW = clog2u(RING_DEPTH);
  localparam int unsigned FedW = clog2u(int'(ChainW) + RING_DEPTH + 1) + 1;
  localparam int unsigned ValueIdxW = clog2u(FUSE_REC_VALUE_W);
  localparam int unsigned FlagDepth = FUSE_DEPTH - 1;  // blank checks ahead of the writes
  localparam int unsigned FlagCntW = clog2u(FlagDepth + 1);
  localparam int unsigned KindCntW = clog2u(FUSE_DEPTH + 1);
  localparam int unsigned KindPtrW = (FUSE_DEPTH > 1) ? clog2u(FUSE_DEPTH) : 1;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    PH_CAPTURE   = 3'd0,
    PH_ROTATE    = 3'd1,
    PH_CRC_CALC  = 3'd2,
    PH_CRC_WRITE = 3'd3,
    PH_FLUSH     = 3'd4,
    PH_HEAD      = 3'd5,
    PH_FINISH    = 3'd6
  } phase_e;

  phase_e phase_q;
  logic [1:0] capture_count_q;
  logic [WordCntW-1:0] prog_count_q;  // records written
  logic rec_valid_q;
  logic [31:0] rec_word_q;
  amb_fuse_err_e err_q;
  logic [WordCntW-1:0] step_q;  // CRC steps
  logic head_written_q;
  logic checking;

  assign checking = active && (err_q == FUSE_ERR_NONE) &&
      ((phase_q == PH_ROTATE) || (phase_q == PH_CRC_CALC) || (phase_q == PH_CRC_WRITE));

  // CIRCULATION
  // Bits leaving collar N-1 queue here and go back into collar 0. Until the first one returns, up
  // to RING_DEPTH filler bits are pushed to get the ring moving. They come out last and are
  // dropped, so every segment ends as it started.
  logic [RING_DEPTH-1:0] ring_q;
  logic [RingPtrW-1:0] ring_wr_q;
  logic [RingPtrW-1:0] ring_rd_q;
  logic [RingPtrW:0] ring_count_q;
  logic [RingPtrW:0] filler_q;
  logic [FedW-1:0] fed_q;  // chain bits fed back
  logic ring_bit;
  logic ring_pop;
  logic rec_done;
  logic rec_stall;
  logic rotate_done;
  logic rotating;
  logic entry_valid_q;

  assign rotating = active && (phase_q == PH_ROTATE);
  assign ring_bit = ring_q[ring_rd_q];
  assign rec_done = last_bit && ((bit_index == '0) ? ring_bit : entry_valid_q);
  assign rec_stall = rec_done && rec_valid_q;
  assign feed = rotating && (ring_count_q != '0) && (int'(fed_q) < ChainW) && !rec_stall;
  assign ring_pop = feed || (rotating && (ring_count_q != '0) && (int'(fed_q) >= ChainW));
  assign filler = rotating && (ring_count_q == '0) && nothing_back &&
      (int'(filler_q) < int'(RING_DEPTH)) && (ChainW > 0);
  assign rotate_done = (int'(fed_q) >= ChainW) && drained && !chain_shift && (ring_count_q == '0);
  assign push_bit = feed && ring_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      ring_count_q <= '0;
      filler_q <= '0;
      fed_q <= '0;
    end else if (start) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      ring_count_q <= '0;
      filler_q <= '0;
      fed_q <= '0;
    end else begin
      if (active && chain_out_valid) ring_wr_q <= ring_wr_q + 1'b1;
      if (ring_pop) ring_rd_q <= ring_rd_q + 1'b1;
      ring_count_q <= ring_count_q + (RingPtrW + 1)'(active && chain_out_valid) -
          (RingPtrW + 1)'(ring_pop);
      if (filler) filler_q <= filler_q + 1'b1;
      if (feed) fed_q <= fed_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (active && chain_out_valid) ring_q[ring_wr_q] <= chain_out;
  end

  // COMPRESSION
  // A valid entry becomes a record when its last bit passes.
  logic [FUSE_REC_VALUE_W-1:0] value_acc_q;
  logic [FUSE_REC_VALUE_W-1:0] rec_value_next;
  logic rec_next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      value_acc_q   <= '0;
    end else if (feed) begin
      if (bit_index == '0) begin
        entry_valid_q <= ring_bit;
        value_acc_q   <= '0;
      end else begin
        value_acc_q[ValueIdxW'(bit_index-1'b1)] <= ring_bit;
      end
    end
  end

  always_comb begin
    rec_value_next = value_acc_q;
    if (bit_index != '0) rec_value_next[ValueIdxW'(bit_index-1'b1)] = ring_bit;
    if (bit_index == '0) rec_value_next = '0;
  end

  assign rec_next_valid = feed && rec_done;

  // FUSE OPERATIONS
  // Every word written is read back before the next write. Blank checks run up to FlagDepth
  // words ahead, which leaves a credit of the fuse port for the write and its read-back.
  logic [FUSE_ADDR_W:0] check_addr_q;  // next blank check
  logic [FUSE_ADDR_W:0] flag_addr_q;  // word of the oldest flag
  logic [FUSE_ADDR_W:0] checks_ahead;  // checks in flight and flags held
  logic [FlagDepth-1:0] flag_set_q;  // flags in word order, set for a word that is not blank
  logic [FlagCntW-1:0] flag_count_q;
  logic [FUSE_ADDR_W:0] write_addr_q;
  logic verify_wait_q;  // a word written and not yet compared
  logic verify_read_q;  // its read-back is in flight
  logic [FUSE_ADDR_W-1:0] verify_at_q;
  logic [31:0] verify_word_q;
  logic [FUSE_DEPTH-1:0] kind_q;  // reads in request order, 1 for a read-back, oldest in bit 0
  logic [KindCntW-1:0] kind_count_q;
  logic flag_ready;
  logic flag_blank;
  logic check_read;
  logic write_record;
  logic write_crc;
  logic write_head;
  logic read_back;
  logic write_fire;
  logic read_fire;
  logic check_fire;
  logic flag_push;
  logic flag_pop;
  logic header_flag;
  logic slot_set;
  logic compare;
  logic mismatch;
  logic [31:0] image_crc;
  logic [31:0] head_crc_q;  // header part, then the image CRC
  logic [31:0] head_crc_next;
  logic [31:0] crc_q;  // record part, from zero
  logic [31:0] crc_next;

  assign image_crc = ~head_crc_q;
  assign flag_ready = (flag_count_q != '0) && (flag_addr_q == write_addr_q);
  assign flag_blank = flag_ready && !flag_set_q[0];
  assign checks_ahead = check_addr_q - flag_addr_q;
  assign check_read = checking && (int'(checks_ahead) < int'(FlagDepth)) &&
      (int'(check_addr_q) < int'(FUSE_WORDS));
  assign write_record = active && (phase_q == PH_ROTATE) && rec_valid_q && flag_blank &&
      (err_q == FUSE_ERR_NONE) && !verify_wait_q;
  assign write_crc = active && (phase_q == PH_CRC_WRITE) && flag_blank &&
      (err_q == FUSE_ERR_NONE) && !verify_wait_q;
  assign write_head = active && (phase_q == PH_HEAD) && !head_written_q;
  assign read_back = active && verify_wait_q && !verify_read_q;

  // Read-back first, then the write of the phase, then blank checks
  always_comb begin
    op_valid = 1'b1;
    op_write = 1'b0;
    op_addr  = '0;
    op_wdata = '0;
    if (read_back) begin
      op_addr = verify_at_q;
    end else if (write_record) begin
      op_write = 1'b1;
      op_addr  = FUSE_ADDR_W'(write_addr_q);
      op_wdata = rec_word_q;
    end else if (write_crc) begin
      op_write = 1'b1;
      op_addr  = FUSE_ADDR_W'(write_addr_q);
      op_wdata = image_crc;
    end else if (write_head) begin
      op_write = 1'b1;
      op_wdata = {FUSE_MAGIC, 16'(prog_count_q)};
    end else if (check_read) begin
      op_addr = FUSE_ADDR_W'(check_addr_q);
    end else begin
      op_valid = 1'b0;
    end
  end

  assign write_fire = op_valid && op_ready && op_write;
  assign read_fire = read_back && op_ready;
  assign check_fire = check_read && !read_back && !write_record && !write_crc && !write_head &&
      op_ready;

  // Every read is taken as it returns: a blank check into the flags, a read-back into the compare.
  assign pop = active && rd_valid;
  assign compare = pop && kind_q[0];
  assign mismatch = rd_data != verify_word_q;
  assign flag_push = pop && !kind_q[0] && checking;
  assign header_flag = (flag_count_q != '0) && (flag_addr_q == '0);
  assign flag_pop = header_flag || ((write_record || write_crc) && op_ready);

  // A set word stops the programming when a record or the CRC needs it, after the read-back of
  // the word before it.
  assign slot_set = flag_ready && flag_set_q[0] && !verify_wait_q &&
      (rec_valid_q || (phase_q == PH_CRC_WRITE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= '0;
      kind_count_q <= '0;
    end else if (start) begin
      kind_q <= '0;
      kind_count_q <= '0;
    end else begin
      case ({
        read_fire || check_fire, pop
      })
        2'b10: begin
          kind_q[KindPtrW'(kind_count_q)] <= read_fire;
          kind_count_q <= kind_count_q + 1'b1;
        end
        2'b01: begin
          kind_q <= kind_q >> 1;
          kind_count_q <= kind_count_q - 1'b1;
        end
        2'b11: begin
          kind_q <= kind_q >> 1;
          kind_q[KindPtrW'(kind_count_q-1'b1)] <= read_fire;
        end
        default: ;
      endcase
    end
  end

  // Flags
  logic [FlagDepth-1:0] flag_set_next;
  logic [ FlagCntW-1:0] flag_count_next;

  always_comb begin
    flag_set_next   = flag_set_q;
    flag_count_next = flag_count_q;
    if (flag_pop) begin
      flag_set_next   = flag_set_next >> 1;
      flag_count_next = flag_count_next - 1'b1;
    end
    if (flag_push) begin
      flag_set_next[flag_count_next] = rd_data != '0;
      flag_count_next = flag_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_addr_q <= '0;
      flag_addr_q  <= '0;
      flag_set_q   <= '0;
      flag_count_q <= '0;
    end else if (start) begin
      check_addr_q <= '0;
      flag_addr_q  <= '0;
      flag_set_q   <= '0;
      flag_count_q <= '0;
    end else if (active) begin
      if (check_fire) check_addr_q <= check_addr_q + 1'b1;
      if (flag_pop) flag_addr_q <= flag_addr_q + 1'b1;
      if (phase_q == PH_FLUSH) begin
        flag_count_q <= '0;
      end else begin
        flag_set_q   <= flag_set_next;
        flag_count_q <= flag_count_next;
      end
    end
  end

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_wait_q <= 1'b0;
      verify_read_q <= 1'b0;
      verify_at_q   <= '0;
      verify_word_q <= '0;
      verify_valid  <= 1'b0;
      verify_addr   <= '0;
    end else if (start) begin
      verify_wait_q <= 1'b0;
      verify_read_q <= 1'b0;
      verify_valid  <= 1'b0;
      verify_addr   <= '0;
    end else begin
      if (write_fire) begin
        verify_wait_q <= 1'b1;
        verify_at_q   <= op_addr;
        verify_word_q <= op_wdata;
      end
      if (read_fire) verify_read_q <= 1'b1;
      if (compare) begin
        verify_wait_q <= 1'b0;
        verify_read_q <= 1'b0;
        if (mismatch && (err_q == FUSE_ERR_NONE)) begin
          verify_valid <= 1'b1;
          verify_addr  <= verify_at_q;
        end
      end
    end
  end

  // CRC
  amb_crc32 u_crc (
      .crc_in (crc_q),
      .data   (rec_word_q),
      .crc_out(crc_next)
  );

  amb_crc32 u_head_crc (
      .crc_in (head_crc_q),
      .data   ('0),
      .crc_out(head_crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
    end else if (start) begin
      crc_q <= '0;
    end else if (write_record && op_ready) begin
      crc_q <= crc_next;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_CAPTURE;
      capture_count_q <= '0;
      write_addr_q <= '0;
      prog_count_q <= '0;
      rec_valid_q <= 1'b0;
      rec_word_q <= '0;
      err_q <= FUSE_ERR_NONE;
      step_q <= '0;
      head_crc_q <= '0;
      head_written_q <= 1'b0;
    end else if (start) begin
      phase_q <= PH_CAPTURE;
      capture_count_q <= '0;
      write_addr_q <= (FUSE_ADDR_W + 1)'(1);
      prog_count_q <= '0;
      rec_valid_q <= 1'b0;
      err_q <= FUSE_ERR_NONE;
      step_q <= '0;
      head_written_q <= 1'b0;
    end else if (active) begin
      // Errors
      if (err_q == FUSE_ERR_NONE) begin
        if (header_flag && flag_set_q[0]) err_q <= FUSE_ERR_NOT_BLANK;
        else if (slot_set) err_q <= FUSE_ERR_NOT_BLANK;
        else if (compare && mismatch) err_q <= FUSE_ERR_VERIFY;
        else if (rec_next_valid && (int'(prog_count_q) + int'(rec_valid_q) >= MaxRecords))
          err_q <= FUSE_ERR_COUNT;
      end

      // Records
      if ((write_record || write_crc) && op_ready) write_addr_q <= write_addr_q + 1'b1;
      if (write_record && op_ready) begin
        rec_valid_q  <= 1'b0;
        prog_count_q <= prog_count_q + 1'b1;
      end else if (rec_valid_q && (err_q != FUSE_ERR_NONE)) begin
        rec_valid_q <= 1'b0;
      end
      if (rec_next_valid && (err_q == FUSE_ERR_NONE)) begin
        if (int'(prog_count_q) + int'(rec_valid_q) < MaxRecords) rec_valid_q <= 1'b1;
        rec_word_q <= {6'b0, entry, rec_value_next};
      end

      case (phase_q)
        PH_CAPTURE: begin
          capture_count_q <= capture_count_q + 1'b1;
          if (capture_count_q == 2'd1) phase_q <= PH_ROTATE;
        end
        PH_ROTATE: begin
          if (rotate_done && !rec_valid_q && !rec_next_valid) begin
            if (err_q != FUSE_ERR_NONE) begin
              phase_q <= PH_FLUSH;
            end else begin
              phase_q <= PH_CRC_CALC;
              step_q <= '0;
              head_crc_q <= CrcInit ^ {FUSE_MAGIC, 16'(prog_count_q)};
            end
          end
        end
        PH_CRC_CALC: begin
          // The header went in first, so its part of the CRC steps once for every later word.
          if (step_q == prog_count_q + 1'b1) begin
            head_crc_q <= head_crc_q ^ crc_q;
            phase_q <= PH_CRC_WRITE;
          end else begin
            head_crc_q <= head_crc_next;
            step_q <= step_q + 1'b1;
          end
        end
        PH_CRC_WRITE: begin
          if ((write_crc && op_ready) || (err_q != FUSE_ERR_NONE)) phase_q <= PH_FLUSH;
        end
        PH_FLUSH: begin
          // The header waits for the read-back of the CRC word and every blank check.
          if (fuse_idle && !verify_wait_q) begin
            if (err_q != FUSE_ERR_NONE) phase_q <= PH_FINISH;
            else phase_q <= PH_HEAD;
          end
        end
        PH_HEAD: begin
          if (write_fire) head_written_q <= 1'b1;
          if (head_written_q && !verify_wait_q) phase_q <= PH_FINISH;
        end
        default: ;
      endcase
    end
  end

  assign capture = active && (phase_q == PH_CAPTURE) && (capture_count_q == 2'd0);
  assign done = active && (phase_q == PH_FINISH) && fuse_idle && !rd_valid;
  assign err = err_q;
  assign records = FUSE_ENTRY_W'(prog_count_q);

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_count_q) <= int'(RING_DEPTH));
  a_flag_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(checks_ahead) <= int'(FlagDepth));
  a_read_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> kind_count_q != '0);
  a_write_after_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_write |-> !verify_wait_q);
  a_header_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_write && (op_addr == '0) |-> (phase_q == PH_HEAD) &&
      (err_q == FUSE_ERR_NONE));
  a_verify_names_error :
  assert property (@(posedge clk) disable iff (!rst_n) verify_valid |-> (err_q == FUSE_ERR_VERIFY));
  /* verilator lint_on SYNCASYNCNET */

endmodule
