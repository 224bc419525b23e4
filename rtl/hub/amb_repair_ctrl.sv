// Repair chain and fuse controller: power-up load, FUSE_LOAD, FUSE_PROGRAM and REPAIR_APPLY.
module amb_repair_ctrl
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Accepted commands
    input  logic                               cmd_apply,
    input  logic                               cmd_program,
    input  logic                               cmd_load,
    // Status
    output logic                               busy,
    output logic                               load_done,
    output amb_fuse_state_e                    fuse_state,
    output amb_fuse_err_e                      fuse_err,
    output logic            [FUSE_ENTRY_W-1:0] fuse_records,
    output logic                               fuse_programmed,
    output logic            [            31:0] load_cycles,
    output logic                               evt_fuse_err,
    // Chain
    output logic                               chain_shift,
    output logic                               chain_in,
    input  logic                               chain_out_valid,
    input  logic                               chain_out,
    output logic                               chain_capture,
    output logic                               chain_apply,
    // Fuse array
    output logic                               fuse_req_valid,
    input  logic                               fuse_req_ready,
    output logic                               fuse_req_write,
    output logic            [ FUSE_ADDR_W-1:0] fuse_req_addr,
    output logic            [            31:0] fuse_req_wdata,
    input  logic                               fuse_rsp_valid,
    input  logic            [            31:0] fuse_rsp_rdata
);

  localparam int Entries = int'(cfg_entries(CFG));
  localparam int ChainW = int'(cfg_chain_w(CFG));
  localparam int EntrySlots = (Entries > 0) ? Entries : 1;
  localparam int MaxRecords = (Entries < int'(FUSE_WORDS) - 2) ? Entries : int'(FUSE_WORDS) - 2;
  localparam int unsigned FuseDepth = 4;  // fuse requests in flight
  localparam int unsigned BitDepth = 32;  // chain bits circulating while programming
  localparam int unsigned BitPtrW = clog2u(BitDepth);
  localparam int unsigned EntryCntW = FUSE_ENTRY_W + 1;
  localparam int unsigned ChainCntW = clog2u(int'(ChainW) + BitDepth + 1) + 1;
  localparam int unsigned WordCntW = FUSE_ADDR_W + 1;
  localparam int unsigned ValueIdxW = clog2u(FUSE_REC_VALUE_W);
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  // ENTRY WIDTH TABLE
  // Value width of every chain entry in stream order: collar N-1 first, then rows, columns and
  // words of each collar.
  typedef logic [EntrySlots-1:0][4:0] width_table_t;

  // Only the shape table of the configuration is read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic width_table_t entry_widths(input amb_cfg_t cfg);
    width_table_t widths;
    int e;
    widths = '0;
    e = 0;
    for (int c = int'(cfg.num_collars) - 1; c >= 0; c--) begin
      for (int k = 0; k < int'(cfg.shape[c].spare_rows); k++) begin
        widths[e] = 5'(shape_row_idx_w(cfg.shape[c]));
        e++;
      end
      for (int k = 0; k < int'(cfg.shape[c].spare_cols); k++) begin
        widths[e] = 5'(shape_io_idx_w(cfg.shape[c]));
        e++;
      end
      for (int k = 0; k < int'(cfg.shape[c].spare_words); k++) begin
        widths[e] = 5'(shape_addr_w(cfg.shape[c]));
        e++;
      end
    end
    return widths;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam width_table_t EntryWidth = entry_widths(CFG);

  function automatic logic [4:0] width_of(input logic [EntryCntW-1:0] index);
    logic [4:0] width;
    width = '0;
    for (int e = 0; e < Entries; e++) begin
      if (int'(index) == e) width = EntryWidth[e];
    end
    return width;
  endfunction

  // OPERATION STATE
  typedef enum logic [1:0] {
    OP_IDLE    = 2'd0,
    OP_LOAD    = 2'd1,
    OP_PROGRAM = 2'd2,
    OP_APPLY   = 2'd3
  } op_e;

  typedef enum logic [3:0] {
    PH_CAPTURE   = 4'd0,
    PH_ROTATE    = 4'd1,
    PH_CRC_CALC  = 4'd2,
    PH_CRC_WRITE = 4'd3,
    PH_FLUSH     = 4'd4,
    PH_VERIFY    = 4'd5,
    PH_HEAD_WR   = 4'd6,
    PH_HEAD_RD   = 4'd7,
    PH_FINISH    = 4'd8,
    PH_APPLY     = 4'd9
  } phase_e;

  op_e op_q;
  phase_e phase_q;
  logic start_load;
  logic start_program;
  logic start_apply;
  logic load_end;
  logic program_end;
  logic program_active;
  logic program_op_valid;

  assign start_load = (op_q == OP_IDLE) && cmd_load;
  assign start_program = (op_q == OP_IDLE) && cmd_program && !cmd_load;
  assign start_apply = (op_q == OP_IDLE) && cmd_apply && !cmd_load && !cmd_program;

  // FUSE PORT
  logic op_valid;
  logic op_ready;
  logic op_write;
  logic [FUSE_ADDR_W-1:0] op_addr;
  logic [31:0] op_wdata;
  logic rd_valid;
  logic rd_pop;
  logic [31:0] rd_data;
  logic fuse_idle;

  amb_fuse_ctrl #(
      .DEPTH(FuseDepth)
  ) u_fuse_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_write      (op_write),
      .op_addr       (op_addr),
      .op_wdata      (op_wdata),
      .rd_valid      (rd_valid),
      .rd_pop        (rd_pop),
      .rd_data       (rd_data),
      .idle          (fuse_idle),
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_write(fuse_req_write),
      .fuse_req_addr (fuse_req_addr),
      .fuse_req_wdata(fuse_req_wdata),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_rdata(fuse_rsp_rdata)
  );

  // CHAIN COUNTERS
  // Every pushed bit comes back out of collar N-1, so equal counts mean the chain has drained.
  logic push;
  logic push_bit;
  logic [ChainCntW-1:0] pushed_q;
  logic [ChainCntW-1:0] received_q;
  logic drained;
  logic chain_restart;

  assign drained = pushed_q == received_q;
  assign chain_restart = start_load || start_program;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      received_q <= '0;
      chain_shift <= 1'b0;
      chain_in <= 1'b0;
    end else begin
      chain_shift <= push;
      chain_in <= push && push_bit;
      if (chain_restart) begin
        pushed_q   <= '0;
        received_q <= '0;
      end else begin
        pushed_q   <= pushed_q + ChainCntW'(push);
        received_q <= received_q + ChainCntW'(chain_out_valid);
      end
    end
  end

  // ENTRY WALK
  // Shared by the load, which expands records into the stream, and by programming, which
  // compresses the stream into records. Bit 0 of an entry is its valid bit.
  logic [EntryCntW-1:0] entry_q;
  logic [4:0] bit_q;
  logic [4:0] width_q;
  logic entry_step;
  logic entry_last_bit;
  logic walk_done;

  assign entry_last_bit = bit_q == width_q;
  assign walk_done = int'(entry_q) >= Entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      bit_q   <= '0;
      width_q <= width_of('0);
    end else if (chain_restart) begin
      entry_q <= '0;
      bit_q   <= '0;
      width_q <= width_of('0);
    end else if (entry_step) begin
      if (entry_last_bit) begin
        entry_q <= entry_q + 1'b1;
        bit_q   <= '0;
        width_q <= width_of(entry_q + 1'b1);
      end else begin
        bit_q <= bit_q + 1'b1;
      end
    end
  end

  // CRC
  logic [31:0] crc_q;  // load: image CRC; programming: record part from zero
  logic [31:0] crc_data;
  logic [31:0] crc_next;
  logic [31:0] head_crc_q;  // programming: header part, then the image CRC
  logic [31:0] head_crc_next;

  amb_crc32 u_crc (
      .crc_in (crc_q),
      .data   (crc_data),
      .crc_out(crc_next)
  );

  amb_crc32 u_head_crc (
      .crc_in (head_crc_q),
      .data   ('0),
      .crc_out(head_crc_next)
  );

  // LOAD
  logic load_active;
  logic [WordCntW-1:0] load_rd_addr_q;  // next word to read
  logic [WordCntW-1:0] load_word_q;  // next word to take from the read buffer
  logic load_head_ok_q;
  logic load_stop_q;  // blank, corrupt or finished: take no more words
  logic load_crc_ok_q;
  logic load_applied_q;
  logic [WordCntW-1:0] load_count_q;  // record count of the header
  logic [WordCntW-1:0] load_taken_q;  // records taken so far
  logic [EntryCntW-1:0] load_prev_q;  // entry index of the last record
  logic load_rec_valid_q;
  logic [EntryCntW-1:0] load_rec_entry_q;
  logic [FUSE_REC_VALUE_W-1:0] load_rec_value_q;
  logic load_hit_q;
  logic load_blank_q;
  amb_fuse_err_e load_err_q;
  logic [WordCntW-1:0] load_limit;
  logic load_read;
  logic load_take;
  logic load_take_head;
  logic load_take_record;
  logic load_take_crc;
  logic load_expand;
  logic load_hit;
  logic load_bit;
  logic [EntryCntW-1:0] rec_entry;
  logic [FUSE_REC_VALUE_W-1:0] rec_value;
  logic [4:0] rec_width;
  logic rec_value_fits;
  amb_fuse_err_e head_err;
  amb_fuse_err_e rec_err;
  logic head_blank;

  assign load_active = op_q == OP_LOAD;

  // Reads run ahead of the records. Before the header is known they stop at the largest image.
  assign load_limit  = load_head_ok_q ? load_count_q + 1'b1 : WordCntW'(MaxRecords + 1);
  assign load_read   = load_active && !load_stop_q && (load_rd_addr_q <= load_limit);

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
  assign rec_width = width_of(rec_entry);
  assign rec_value_fits = (32'(rec_value) >> rec_width) == '0;

  always_comb begin
    rec_err = FUSE_ERR_NONE;
    if (rd_data[31:FUSE_REC_ENTRY+FUSE_ENTRY_W] != '0) rec_err = FUSE_ERR_RECORD;
    else if ((load_taken_q != '0) && (rec_entry <= load_prev_q)) rec_err = FUSE_ERR_ORDER;
    else if ((int'(rec_entry) >= Entries) || !rec_value_fits) rec_err = FUSE_ERR_RECORD;
  end

  // Words leave the buffer in order: header, records as the walk needs them, CRC, then any read
  // made past the image.
  assign load_take_head = !load_stop_q && (load_word_q == '0);
  assign load_take_record = !load_stop_q && load_head_ok_q && (load_word_q != '0) &&
      (load_word_q <= load_count_q) && !load_rec_valid_q;
  assign load_take_crc = !load_stop_q && load_head_ok_q && (load_word_q == load_count_q + 1'b1);
  assign load_take = load_active && rd_valid &&
      (load_stop_q || load_take_head || load_take_record || load_take_crc ||
       (load_word_q > load_count_q + 1'b1));

  // Expansion: the valid bit waits for the next record unless every record has been used.
  assign load_hit = load_rec_valid_q && (load_rec_entry_q == entry_q);
  assign load_expand = load_active && load_head_ok_q && !load_stop_q && !walk_done &&
      ((bit_q != '0) || load_rec_valid_q || (load_taken_q == load_count_q));
  assign load_bit = (bit_q == '0) ? load_hit : (load_hit_q && load_rec_value_q[ValueIdxW'(bit_q-1'b1)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rd_addr_q <= '0;
      load_word_q <= '0;
      load_head_ok_q <= 1'b0;
      load_stop_q <= 1'b0;
      load_crc_ok_q <= 1'b0;
      load_count_q <= '0;
      load_taken_q <= '0;
      load_prev_q <= '0;
      load_rec_valid_q <= 1'b0;
      load_rec_entry_q <= '0;
      load_rec_value_q <= '0;
      load_hit_q <= 1'b0;
      load_blank_q <= 1'b0;
      load_err_q <= FUSE_ERR_NONE;
    end else if (start_load) begin
      load_rd_addr_q <= '0;
      load_word_q <= '0;
      load_head_ok_q <= 1'b0;
      load_stop_q <= 1'b0;
      load_crc_ok_q <= 1'b0;
      load_count_q <= '0;
      load_taken_q <= '0;
      load_prev_q <= '0;
      load_rec_valid_q <= 1'b0;
      load_hit_q <= 1'b0;
      load_blank_q <= 1'b0;
      load_err_q <= FUSE_ERR_NONE;
    end else begin
      if (load_read && op_ready && !program_op_valid) load_rd_addr_q <= load_rd_addr_q + 1'b1;

      if (load_take) begin
        load_word_q <= load_word_q + 1'b1;
        if (load_take_head) begin
          if (head_blank) begin
            load_blank_q <= 1'b1;
            load_stop_q  <= 1'b1;
          end else if (head_err != FUSE_ERR_NONE) begin
            load_err_q  <= head_err;
            load_stop_q <= 1'b1;
          end else begin
            load_head_ok_q <= 1'b1;
            load_count_q   <= WordCntW'(rd_data[15:0]);
          end
        end else if (load_take_record) begin
          if (rec_err != FUSE_ERR_NONE) begin
            load_err_q  <= rec_err;
            load_stop_q <= 1'b1;
          end else begin
            load_taken_q <= load_taken_q + 1'b1;
            load_prev_q <= rec_entry;
            load_rec_valid_q <= 1'b1;
            load_rec_entry_q <= rec_entry;
            load_rec_value_q <= rec_value;
          end
        end else if (load_take_crc) begin
          if (rd_data == ~crc_q) begin
            load_crc_ok_q <= 1'b1;
          end else begin
            load_err_q  <= FUSE_ERR_CRC;
            load_stop_q <= 1'b1;
          end
        end
      end

      if (load_expand) begin
        if (bit_q == '0) load_hit_q <= load_hit;
        if (entry_last_bit && ((bit_q == '0) ? load_hit : load_hit_q)) load_rec_valid_q <= 1'b0;
      end

      if (load_end) load_stop_q <= 1'b1;
    end
  end

  // The apply waits for the CRC, every entry pushed and the chain drained.
  logic load_apply;
  assign load_apply = load_active && !load_stop_q && !load_applied_q && load_crc_ok_q &&
      walk_done && drained && !chain_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_applied_q <= 1'b0;
    else if (start_load) load_applied_q <= 1'b0;
    else if (load_apply) load_applied_q <= 1'b1;
  end

  assign load_end = load_active && fuse_idle && !load_take && !load_read && drained &&
      !chain_shift && (load_blank_q || (load_err_q != FUSE_ERR_NONE) || load_applied_q) &&
      !chain_apply;

  // PROGRAMMING
  logic [1:0] capture_count_q;
  logic [FUSE_ADDR_W:0] check_addr_q;  // next blank-check read
  logic [2:0] check_pending_q;  // blank-check reads not yet taken as flags
  logic [FUSE_ADDR_W:0] flag_addr_q;  // word of the next flag
  logic flag_valid_q;
  logic flag_set_q;  // the word was not blank
  logic [FUSE_ADDR_W:0] write_addr_q;
  logic [WordCntW-1:0] prog_count_q;  // records written
  logic rec_valid_q;
  logic [31:0] rec_word_q;
  logic [FUSE_REC_VALUE_W-1:0] value_acc_q;
  logic entry_valid_q;
  amb_fuse_err_e prog_err_q;
  logic [WordCntW-1:0] step_q;  // CRC steps, then verify reads and words
  logic [WordCntW-1:0] verify_word_q;
  logic [31:0] verify_crc_q;
  logic [31:0] crc_q_verify_next;
  logic head_read_q;

  assign program_active = op_q == OP_PROGRAM;

  // Circulation: bits leaving collar N-1 queue here and go back into collar 0. Until the first
  // one returns, up to BitDepth filler bits are pushed to get the ring moving. They come out
  // last and are dropped, so every segment ends as it started.
  logic [BitDepth-1:0] ring_q;
  logic [BitPtrW-1:0] ring_wr_q;
  logic [BitPtrW-1:0] ring_rd_q;
  logic [BitPtrW:0] ring_count_q;
  logic [BitPtrW:0] filler_q;
  logic [ChainCntW-1:0] fed_q;  // chain bits fed back
  logic ring_bit;
  logic ring_pop;
  logic feed;
  logic filler;
  logic rec_done;
  logic rec_stall;
  logic rotate_done;
  logic rotating;

  assign rotating = program_active && (phase_q == PH_ROTATE);
  assign ring_bit = ring_q[ring_rd_q];
  assign rec_done = entry_last_bit && ((bit_q == '0) ? ring_bit : entry_valid_q);
  assign rec_stall = rec_done && rec_valid_q;
  assign feed = rotating && (ring_count_q != '0) && (int'(fed_q) < ChainW) && !rec_stall;
  assign ring_pop = feed || (rotating && (ring_count_q != '0) && (int'(fed_q) >= ChainW));
  assign filler = rotating && (ring_count_q == '0) && (received_q == '0) &&
      (int'(filler_q) < int'(BitDepth)) && (ChainW > 0);
  assign rotate_done = (int'(fed_q) >= ChainW) && drained && !chain_shift && (ring_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      ring_count_q <= '0;
      filler_q <= '0;
      fed_q <= '0;
    end else if (start_program) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      ring_count_q <= '0;
      filler_q <= '0;
      fed_q <= '0;
    end else begin
      if (program_active && chain_out_valid) ring_wr_q <= ring_wr_q + 1'b1;
      if (ring_pop) ring_rd_q <= ring_rd_q + 1'b1;
      ring_count_q <= ring_count_q + (BitPtrW + 1)'(program_active && chain_out_valid) -
          (BitPtrW + 1)'(ring_pop);
      if (filler) filler_q <= filler_q + 1'b1;
      if (feed) fed_q <= fed_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (program_active && chain_out_valid) ring_q[ring_wr_q] <= chain_out;
  end

  // Compression: a valid entry becomes a record when its last bit passes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      value_acc_q   <= '0;
    end else if (feed) begin
      if (bit_q == '0) begin
        entry_valid_q <= ring_bit;
        value_acc_q   <= '0;
      end else begin
        value_acc_q[ValueIdxW'(bit_q-1'b1)] <= ring_bit;
      end
    end
  end

  logic [FUSE_REC_VALUE_W-1:0] rec_value_next;

  always_comb begin
    rec_value_next = value_acc_q;
    if (bit_q != '0) rec_value_next[ValueIdxW'(bit_q-1'b1)] = ring_bit;
    if (bit_q == '0) rec_value_next = '0;
  end

  // Blank check reads run up to three words ahead of the flags, which leaves a credit for the
  // write waiting on the oldest flag.
  logic check_read;
  logic write_record;
  logic write_crc;
  logic write_head;
  logic read_verify;
  logic read_head;
  logic flag_take;
  logic prog_take;
  logic prog_fire;
  logic [31:0] image_crc;

  assign image_crc = ~head_crc_q;
  assign check_read = program_active && (prog_err_q == FUSE_ERR_NONE) &&
      ((phase_q == PH_ROTATE) || (phase_q == PH_CRC_CALC) || (phase_q == PH_CRC_WRITE)) &&
      (check_pending_q < 3'(FuseDepth - 1)) && (int'(check_addr_q) < int'(FUSE_WORDS));
  assign write_record = program_active && (phase_q == PH_ROTATE) && rec_valid_q && flag_valid_q &&
      !flag_set_q && (prog_err_q == FUSE_ERR_NONE) && (flag_addr_q == write_addr_q);
  assign write_crc = program_active && (phase_q == PH_CRC_WRITE) && flag_valid_q && !flag_set_q &&
      (prog_err_q == FUSE_ERR_NONE) && (flag_addr_q == write_addr_q);
  assign write_head = program_active && (phase_q == PH_HEAD_WR);
  assign read_verify = program_active && (phase_q == PH_VERIFY) &&
      (step_q <= prog_count_q + 1'b1) && (step_q != '0);
  assign read_head = program_active && (phase_q == PH_HEAD_RD) && !head_read_q;

  always_comb begin
    program_op_valid = 1'b1;
    op_write = 1'b0;
    op_addr = '0;
    op_wdata = '0;
    if (write_record) begin
      op_write = 1'b1;
      op_addr  = FUSE_ADDR_W'(write_addr_q);
      op_wdata = rec_word_q;
    end else if (write_crc) begin
      op_write = 1'b1;
      op_addr  = FUSE_ADDR_W'(write_addr_q);
      op_wdata = image_crc;
    end else if (write_head) begin
      op_write = 1'b1;
      op_addr  = '0;
      op_wdata = {FUSE_MAGIC, 16'(prog_count_q)};
    end else if (read_verify) begin
      op_addr = FUSE_ADDR_W'(step_q);
    end else if (read_head) begin
      op_addr = '0;
    end else if (check_read) begin
      op_addr = FUSE_ADDR_W'(check_addr_q);
    end else begin
      program_op_valid = 1'b0;
      op_addr = FUSE_ADDR_W'(load_rd_addr_q);
    end
  end

  assign op_valid = program_op_valid || load_read;
  assign prog_fire = program_op_valid && op_ready;

  // Flags are taken one at a time while blank checks run, and every word is dropped in a flush.
  assign flag_take = program_active && rd_valid && !flag_valid_q &&
      ((phase_q == PH_ROTATE) || (phase_q == PH_CRC_CALC) || (phase_q == PH_CRC_WRITE));
  assign prog_take = program_active && rd_valid &&
      ((phase_q == PH_FLUSH) || (phase_q == PH_VERIFY) || (phase_q == PH_HEAD_RD) ||
       (phase_q == PH_FINISH));
  assign rd_pop = load_take || flag_take || prog_take;

  // Verify: the record part of the CRC read back must equal the one written, and the CRC word
  // must read back exactly.
  assign crc_data = load_active ? rd_data : rec_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (start_load) begin
      crc_q <= CrcInit;
    end else if (start_program) begin
      crc_q <= '0;
    end else if (load_take && (load_take_head || load_take_record)) begin
      crc_q <= crc_next;
    end else if (write_record && op_ready) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_crc_q <= '0;
    end else if (program_active && (phase_q == PH_FLUSH)) begin
      verify_crc_q <= '0;
    end else if (prog_take && (phase_q == PH_VERIFY) && (verify_word_q <= prog_count_q)) begin
      verify_crc_q <= crc_q_verify_next;
    end
  end

  amb_crc32 u_verify_crc (
      .crc_in (verify_crc_q),
      .data   (rd_data),
      .crc_out(crc_q_verify_next)
  );

  // Program sequence
  logic rec_next_valid;
  assign rec_next_valid = feed && rec_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_CAPTURE;
      capture_count_q <= '0;
      check_addr_q <= '0;
      check_pending_q <= '0;
      flag_addr_q <= '0;
      flag_valid_q <= 1'b0;
      flag_set_q <= 1'b0;
      write_addr_q <= '0;
      prog_count_q <= '0;
      rec_valid_q <= 1'b0;
      rec_word_q <= '0;
      prog_err_q <= FUSE_ERR_NONE;
      step_q <= '0;
      verify_word_q <= '0;
      head_crc_q <= '0;
      head_read_q <= 1'b0;
    end else if (start_program) begin
      phase_q <= PH_CAPTURE;
      capture_count_q <= '0;
      check_addr_q <= '0;
      check_pending_q <= '0;
      flag_addr_q <= '0;
      flag_valid_q <= 1'b0;
      flag_set_q <= 1'b0;
      write_addr_q <= (FUSE_ADDR_W + 1)'(1);
      prog_count_q <= '0;
      rec_valid_q <= 1'b0;
      prog_err_q <= FUSE_ERR_NONE;
      step_q <= '0;
      verify_word_q <= '0;
      head_read_q <= 1'b0;
    end else if (start_apply) begin
      phase_q <= PH_APPLY;
      capture_count_q <= '0;
    end else if (op_q == OP_APPLY) begin
      capture_count_q <= capture_count_q + 1'b1;
    end else if (program_active) begin
      // Blank checks
      if (check_read && prog_fire && !write_record && !write_crc) begin
        check_addr_q <= check_addr_q + 1'b1;
      end
      check_pending_q <= check_pending_q +
          3'(check_read && prog_fire && !write_record && !write_crc) - 3'(flag_take);

      if (flag_take) begin
        flag_valid_q <= 1'b1;
        flag_set_q   <= rd_data != '0;
      end else if (flag_valid_q && (flag_addr_q == '0)) begin
        // The header word is only checked here and written last.
        flag_valid_q <= 1'b0;
        flag_addr_q  <= flag_addr_q + 1'b1;
        if (flag_set_q && (prog_err_q == FUSE_ERR_NONE)) prog_err_q <= FUSE_ERR_NOT_BLANK;
      end else if (flag_valid_q && flag_set_q && (flag_addr_q == write_addr_q) &&
                   (rec_valid_q || (phase_q == PH_CRC_WRITE)) && (prog_err_q == FUSE_ERR_NONE)) begin
        flag_valid_q <= 1'b0;
        prog_err_q   <= FUSE_ERR_NOT_BLANK;
      end else if ((write_record || write_crc) && op_ready) begin
        flag_valid_q <= 1'b0;
        flag_addr_q  <= flag_addr_q + 1'b1;
      end

      // Records
      if (write_record && op_ready) begin
        rec_valid_q  <= 1'b0;
        write_addr_q <= write_addr_q + 1'b1;
        prog_count_q <= prog_count_q + 1'b1;
      end else if (rec_valid_q && (prog_err_q != FUSE_ERR_NONE)) begin
        rec_valid_q <= 1'b0;
      end
      if (rec_next_valid && (prog_err_q == FUSE_ERR_NONE)) begin
        if (int'(prog_count_q) + int'(rec_valid_q) >= MaxRecords) prog_err_q <= FUSE_ERR_COUNT;
        else rec_valid_q <= 1'b1;
        rec_word_q <= {6'b0, FUSE_ENTRY_W'(entry_q), rec_value_next};
      end

      case (phase_q)
        PH_CAPTURE: begin
          capture_count_q <= capture_count_q + 1'b1;
          if (capture_count_q == 2'd1) phase_q <= PH_ROTATE;
        end
        PH_ROTATE: begin
          if (rotate_done && !rec_valid_q && !rec_next_valid) begin
            if (prog_err_q != FUSE_ERR_NONE) begin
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
          if (write_crc && op_ready) phase_q <= PH_FLUSH;
          else if (prog_err_q != FUSE_ERR_NONE) phase_q <= PH_FLUSH;
        end
        PH_FLUSH: begin
          if (fuse_idle && !flag_valid_q) begin
            phase_q <= (prog_err_q != FUSE_ERR_NONE) ? PH_FINISH : PH_VERIFY;
            step_q <= WordCntW'(1);
            verify_word_q <= WordCntW'(1);
          end
          flag_valid_q <= 1'b0;
        end
        PH_VERIFY: begin
          if (read_verify && prog_fire) step_q <= step_q + 1'b1;
          if (prog_take) begin
            verify_word_q <= verify_word_q + 1'b1;
            if (verify_word_q == prog_count_q + 1'b1) begin
              if ((rd_data == image_crc) && (verify_crc_q == crc_q)) begin
                phase_q <= PH_HEAD_WR;
              end else begin
                prog_err_q <= FUSE_ERR_VERIFY;
                phase_q <= PH_FINISH;
              end
            end
          end
        end
        PH_HEAD_WR: begin
          if (prog_fire) begin
            phase_q <= PH_HEAD_RD;
          end
        end
        PH_HEAD_RD: begin
          if (read_head && prog_fire) head_read_q <= 1'b1;
          if (prog_take) begin
            if (rd_data != {FUSE_MAGIC, 16'(prog_count_q)}) prog_err_q <= FUSE_ERR_VERIFY;
            phase_q <= PH_FINISH;
          end
        end
        default: ;
      endcase
    end
  end

  assign program_end = program_active && (phase_q == PH_FINISH) && fuse_idle && !rd_valid;

  // OPERATION SEQUENCE
  logic apply_end;
  assign apply_end = (op_q == OP_APPLY) && (capture_count_q == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= OP_LOAD;
    end else if (start_load) begin
      op_q <= OP_LOAD;
    end else if (start_program) begin
      op_q <= OP_PROGRAM;
    end else if (start_apply) begin
      op_q <= OP_APPLY;
    end else if (load_end || program_end || apply_end) begin
      op_q <= OP_IDLE;
    end
  end

  // Chain strobes
  assign push = load_expand || feed || filler;
  assign push_bit = load_active ? load_bit : (feed && ring_bit);
  assign entry_step = load_expand || feed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_capture <= 1'b0;
      chain_apply   <= 1'b0;
    end else begin
      chain_capture <= start_apply ||
          (program_active && (phase_q == PH_CAPTURE) && (capture_count_q == 2'd0));
      chain_apply <= load_apply || ((op_q == OP_APPLY) && (capture_count_q == 2'd0));
    end
  end

  // STATUS
  logic [31:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_done <= 1'b0;
      fuse_state <= FUSE_LOADING;
      fuse_err <= FUSE_ERR_NONE;
      fuse_records <= '0;
      fuse_programmed <= 1'b0;
      load_cycles <= '0;
      evt_fuse_err <= 1'b0;
      cycle_q <= '0;
    end else begin
      evt_fuse_err <= 1'b0;
      if (start_load) begin
        load_done <= 1'b0;
        fuse_state <= FUSE_LOADING;
        cycle_q <= '0;
      end else if (load_active) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (load_end) begin
        load_done <= 1'b1;
        load_cycles <= cycle_q + 1'b1;
        fuse_err <= load_err_q;
        fuse_records <= FUSE_ENTRY_W'(load_taken_q);
        if (load_blank_q) begin
          fuse_state <= FUSE_BLANK;
        end else if (load_err_q != FUSE_ERR_NONE) begin
          fuse_state   <= FUSE_CORRUPT;
          evt_fuse_err <= 1'b1;
        end else begin
          fuse_state <= FUSE_APPLIED;
        end
      end
      if (program_end) begin
        fuse_err <= prog_err_q;
        fuse_records <= FUSE_ENTRY_W'(prog_count_q);
        if (prog_err_q != FUSE_ERR_NONE) evt_fuse_err <= 1'b1;
        else fuse_programmed <= 1'b1;
      end
    end
  end

  assign busy = op_q != OP_IDLE;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_apply_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_apply |-> drained && !chain_shift);
  a_strobes_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chain_apply && chain_capture) && !(chain_capture && chain_shift));
  a_out_was_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) chain_out_valid |-> pushed_q != received_q);
  a_push_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_expand, feed, filler}));
  a_commands_when_idle :
  assume property (@(posedge clk) disable iff (!rst_n)
      (cmd_apply || cmd_program || cmd_load) |-> !busy);
  a_one_command :
  assume property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cmd_apply, cmd_program, cmd_load}
  ));
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_count_q) <= int'(BitDepth));
  a_load_cycle_budget :
  assert property (@(posedge clk) disable iff (!rst_n) load_active |-> cycle_q < 32'd65536);
  a_fuse_idle_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) (load_end || program_end) |-> fuse_idle);
  a_programming_never_applies :
  assert property (@(posedge clk) disable iff (!rst_n) program_active |-> !chain_apply);
  /* verilator lint_on SYNCASYNCNET */

endmodule
