// Collar test engine that expands March element descriptors into one test access per cycle.
module amb_collar_engine
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned COLLAR_ID = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  amb_mode_e             mode,
    input  logic                  diag,
    input  logic                  start,
    input  logic                  abort_run,
    input  logic                  elem_valid,
    input  logic                  elem_last,
    input  amb_elem_t             elem,
    input  amb_run_param_t        param,
    output logic                  elem_taken,
    output logic                  done,
    output logic                  busy,
    output logic                  stalled,
    output logic                  rerun,
    output logic           [31:0] op_count,
    output logic           [31:0] elem_count,
    output logic                  test_valid,
    output amb_test_op_t          test_op,
    input  logic           [ 7:0] queue_free,
    input  logic                  cmp_resolved,
    output logic                  capture_en
);

  // SHAPE CONSTANTS
  localparam int unsigned RawWords = shape_raw_words(SHAPE);
  localparam int unsigned TakeW = clog2u(PROG_ELEMS * RawWords + 1);
  localparam int unsigned ReadW = 4;  // compared reads per address, 0 to 8
  localparam int unsigned OwedW = 8;
  localparam int unsigned RoomW = OwedW + 2;

  // DECODED DESCRIPTOR
  typedef struct packed {
    amb_elem_t elem;
    logic last;
    logic pause;
    logic [ELEM_OPS-1:0] rd;
    logic [ELEM_OPS-1:0] wr;
    logic [ELEM_OPS-1:0] hammer;
    logic [ELEM_OPS-1:0] pol;  // effective polarity, inverse writes resolved
    logic [ReadW-1:0] reads;
  } desc_t;

  // An inverse write takes the complement of what the latest earlier read of the element
  // expected, or of the background when no read precedes it.
  function automatic desc_t decode(input amb_elem_t e, input logic last);
    desc_t d;
    logic read_pol;
    logic in_range;
    amb_opkind_e kind;
    d = '0;
    d.elem = e;
    d.last = last;
    d.pause = e.ops[0].kind == OP_PAUSE;
    read_pol = 1'b0;
    for (int k = 0; k < int'(ELEM_OPS); k++) begin
      in_range = k <= int'(e.last_op);
      kind = e.ops[k].kind;
      d.rd[k] = in_range && !d.pause && (kind == OP_READ || kind == OP_HAMMER_READ);
      d.wr[k] = in_range && !d.pause &&
          (kind == OP_WRITE || kind == OP_INV_WRITE || kind == OP_HAMMER_WRITE);
      d.hammer[k] = kind == OP_HAMMER_READ || kind == OP_HAMMER_WRITE;
      d.pol[k] = (kind == OP_INV_WRITE) ? !read_pol : e.ops[k].pol;
      if (d.rd[k]) begin
        read_pol = e.ops[k].pol;
        d.reads  = d.reads + 1'b1;
      end
    end
    return d;
  endfunction

  // RUN STATE
  logic busy_q;
  logic done_q;
  logic ended_q;  // last element finished or abort stopped
  logic aborting_q;
  logic raw_q;
  logic diag_q;
  logic hammer_single_q;
  logic [HAMMER_W-1:0] hammer_penult_q;

  // DESCRIPTORS
  logic next_valid_q;
  logic next_loaded_q;  // the address generator holds it
  desc_t next_q;
  logic cur_valid_q;
  desc_t cur_q;
  logic cur_addrs_done_q;  // the element's last address has been taken
  logic [ELEM_IDX_W-1:0] cur_elem_q;
  logic [ELEM_IDX_W-1:0] switch_count_q;
  logic [PAUSE_W-1:0] pause_left_q;
  logic pause_zero_q;

  // OPERATION STAGE
  logic addr_valid_q;
  logic [MAX_RAW_ADDR_W-1:0] addr_q;
  logic addr_last_q;
  logic addr_replay_q;
  logic row_odd_q;
  logic mux_odd_q;
  logic pair_odd_q;
  logic [OP_IDX_W-1:0] op_idx_q;
  logic [HAMMER_W-1:0] repeat_q;
  logic repeat_last_q;

  // CREDITS, STALL AND REPLAY
  logic [OwedW-1:0] owed_q;  // committed compared reads not yet resolved
  logic [ReadW-1:0] unissued_q;  // committed reads of the current address not yet issued
  logic signed [RoomW-1:0] room_q;
  logic stall_q;
  logic [TakeW-1:0] take_count_q;
  logic [TakeW-1:0] stop_count_q;
  logic [ReadW-1:0] stop_reads_q;
  logic replay_q;
  logic [TakeW-1:0] replay_left_q;
  logic resumed_q;  // past the stop point, so finished elements count

  // OUTPUT REGISTERS
  logic test_valid_q;
  amb_test_op_t test_op_q;
  logic capture_en_q;
  logic elem_taken_q;
  logic rerun_q;
  logic [31:0] op_count_q;
  logic [31:0] elem_count_q;

  // ADDRESS GENERATOR
  logic gen_flush;
  logic gen_load;
  logic gen_load_ready;
  logic gen_valid;
  logic gen_ready;
  logic [MAX_RAW_ADDR_W-1:0] gen_addr;
  logic gen_last;
  logic gen_pair;

  amb_addr_gen #(
      .SHAPE(SHAPE)
  ) u_addr_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (gen_flush),
      .load          (gen_load),
      .load_raw      (raw_q),
      .load_order    (next_q.elem.order),
      .load_amode    (next_q.elem.amode),
      .load_col_fast (next_q.elem.col_fast),
      .load_walk_base(param.walk_base),
      .load_ready    (gen_load_ready),
      .out_valid     (gen_valid),
      .out_ready     (gen_ready),
      .out_addr      (gen_addr),
      .out_last      (gen_last),
      .out_pair      (gen_pair)
  );

  // PHYSICAL ROW AND COLUMN
  // Only the parities select the background, because the port scrambles the address itself.
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_spare;
  logic [MAX_ROW_W-1:0] head_row;
  logic [2:0] head_col;
  logic [MAX_WORD_ADDR_W-1:0] head_phys;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_addr_scramble #(
      .SHAPE(SHAPE)
  ) u_scramble (
      .log_addr (gen_addr),
      .spare    (head_spare),
      .row      (head_row),
      .col      (head_col),
      .phys_addr(head_phys)
  );

  // OPERATION CONTROL
  logic op_rd;
  logic op_wr;
  logic op_is_last;
  logic issue;
  logic access_last;
  logic need_addr;
  logic cur_end;
  logic next_ready;
  logic switch_elem;
  logic want_same;
  logic want_switch;
  logic want;
  logic [ReadW-1:0] want_reads;
  logic credit_ok;
  logic take;
  logic stall_enter;
  logic rerun_go;
  logic abort_stop;
  logic [OP_IDX_W-1:0] next_op;
  logic [ReadW-1:0] commit;
  logic signed [RoomW-1:0] want_room;
  logic room_for_cur;
  logic room_for_next;
  logic [OwedW-1:0] owed_base;
  logic signed [RoomW-1:0] room_base;
  logic signed [RoomW-1:0] stop_room;
  logic first_hammer;

  assign op_rd = cur_q.rd[op_idx_q];
  assign op_wr = cur_q.wr[op_idx_q];
  assign op_is_last = op_idx_q == cur_q.elem.last_op;
  assign issue = addr_valid_q && (op_rd || op_wr);
  assign access_last = addr_valid_q && op_is_last && repeat_last_q;
  assign need_addr = !addr_valid_q || access_last;
  assign cur_end = cur_valid_q && (cur_q.pause ? pause_zero_q : (access_last && addr_last_q));
  assign next_ready = next_valid_q && (next_loaded_q || next_q.pause);
  assign switch_elem = busy_q && !ended_q && !aborting_q && next_ready && (!cur_valid_q || cur_end);

  // The queue head belongs to the current element until its last address is taken
  assign want_same = cur_valid_q && !cur_addrs_done_q && need_addr && gen_valid;
  assign want_switch = switch_elem && !next_q.pause && gen_valid;
  assign want = (want_same || want_switch) && busy_q && !aborting_q && !stall_q;
  assign want_reads = want_switch ? next_q.reads : cur_q.reads;
  assign first_hammer = want_switch ? next_q.hammer[0] : cur_q.hammer[0];

  // A diagnostic run starts an address only with room for all of its records
  assign want_room = RoomW'(want_reads);
  assign stop_room = RoomW'(stop_reads_q);
  // Both candidates are compared before the choice, to keep the compare off the take path
  assign room_for_cur = room_q >= $signed(RoomW'(cur_q.reads));
  assign room_for_next = room_q >= $signed(RoomW'(next_q.reads));
  assign credit_ok = !diag_q || replay_q || (want_switch ? room_for_next : room_for_cur);
  assign take = want && credit_ok;
  assign stall_enter = want && !credit_ok;
  assign gen_ready = take;
  assign commit = (take && !replay_q) ? want_reads : '0;

  // A rerun restarts the program, so it waits until no descriptor can be on its way
  assign rerun_go = stall_q && !aborting_q && (next_valid_q || (cur_valid_q && cur_q.last)) &&
      (room_q >= stop_room);

  assign abort_stop = aborting_q && !addr_valid_q;
  assign gen_flush = start || rerun_go || abort_stop;
  assign gen_load = busy_q && next_valid_q && !next_loaded_q && !next_q.pause && gen_load_ready &&
      !gen_flush;
  assign next_op = op_idx_q + 1'b1;

  // RUN CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      ended_q <= 1'b0;
      aborting_q <= 1'b0;
      raw_q <= 1'b0;
      diag_q <= 1'b0;
      hammer_single_q <= 1'b1;
      hammer_penult_q <= '0;
    end else if (start) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      ended_q <= 1'b0;
      aborting_q <= 1'b0;
      raw_q <= mode == MODE_RAW;
      diag_q <= diag;
      hammer_single_q <= param.hammer_count <= HAMMER_W'(1);
      hammer_penult_q <= param.hammer_count - HAMMER_W'(2);
    end else begin
      if (abort_run && !ended_q) aborting_q <= 1'b1;
      if (abort_stop || (cur_end && cur_q.last)) begin
        ended_q <= 1'b1;
        aborting_q <= 1'b0;
      end
      if (ended_q && owed_q == '0) begin
        done_q <= 1'b1;
        busy_q <= 1'b0;
      end
    end
  end

  // DESCRIPTOR REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_loaded_q <= 1'b0;
      next_q <= '0;
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      cur_addrs_done_q <= 1'b0;
      cur_elem_q <= '0;
      switch_count_q <= '0;
      pause_left_q <= '0;
      pause_zero_q <= 1'b0;
      elem_taken_q <= 1'b0;
    end else begin
      elem_taken_q <= switch_elem && !start && !rerun_go;
      if (start || rerun_go || abort_stop) begin
        next_valid_q <= 1'b0;
        next_loaded_q <= 1'b0;
        cur_valid_q <= 1'b0;
        cur_addrs_done_q <= 1'b0;
        switch_count_q <= '0;
        pause_zero_q <= 1'b0;
      end else begin
        if (gen_load) next_loaded_q <= 1'b1;
        if (switch_elem) begin
          next_valid_q <= 1'b0;
          next_loaded_q <= 1'b0;
          cur_valid_q <= 1'b1;
          cur_q <= next_q;
          cur_elem_q <= switch_count_q;
          switch_count_q <= switch_count_q + 1'b1;
          cur_addrs_done_q <= next_q.pause || (take && gen_last);
          pause_left_q <= param.pause_cycles - 1'b1;
          pause_zero_q <= param.pause_cycles <= PAUSE_W'(1);
        end else begin
          if (cur_end) cur_valid_q <= 1'b0;
          if (take && gen_last) cur_addrs_done_q <= 1'b1;
          if (cur_valid_q && cur_q.pause && !pause_zero_q) begin
            pause_left_q <= pause_left_q - 1'b1;
            pause_zero_q <= pause_left_q == PAUSE_W'(1);
          end
        end
      end
      // The hub sends a descriptor only with a credit, so the register is free here
      if (elem_valid && (start || (busy_q && !ended_q && !aborting_q))) begin
        next_valid_q <= 1'b1;
        next_loaded_q <= 1'b0;
        next_q <= decode(elem, elem_last);
      end
    end
  end

  // OPERATION STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
      addr_q <= '0;
      addr_last_q <= 1'b0;
      addr_replay_q <= 1'b0;
      row_odd_q <= 1'b0;
      mux_odd_q <= 1'b0;
      pair_odd_q <= 1'b0;
      op_idx_q <= '0;
      repeat_q <= '0;
      repeat_last_q <= 1'b0;
    end else if (start || rerun_go) begin
      addr_valid_q <= 1'b0;
    end else if (take) begin
      addr_valid_q <= 1'b1;
      addr_q <= gen_addr;
      addr_last_q <= gen_last;
      addr_replay_q <= replay_q;
      row_odd_q <= head_row[0];
      mux_odd_q <= head_col[0];
      pair_odd_q <= gen_pair;
      op_idx_q <= '0;
      repeat_q <= '0;
      repeat_last_q <= !first_hammer || hammer_single_q;
    end else if (access_last || (aborting_q && repeat_last_q)) begin
      // Abort stops at an operation boundary
      addr_valid_q <= 1'b0;
    end else if (addr_valid_q) begin
      if (repeat_last_q) begin
        op_idx_q <= next_op;
        repeat_q <= '0;
        repeat_last_q <= !cur_q.hammer[next_op] || hammer_single_q;
      end else begin
        repeat_q <= repeat_q + 1'b1;
        repeat_last_q <= repeat_q == hammer_penult_q;
      end
    end
  end

  // CREDITS
  // An abort drops the reads of the address it leaves, which will never resolve
  assign owed_base = owed_q - OwedW'(cmp_resolved) - (abort_stop ? OwedW'(unissued_q) : '0);
  assign room_base = $signed({2'b00, queue_free}) - $signed({2'b00, owed_q});

  // The room is registered one cycle late and counts this cycle's commitment, and a record
  // pushed with its resolve pulse leaves the queue one entry fuller a cycle later, so the
  // registered room never exceeds the room there really is.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      unissued_q <= '0;
      room_q <= '0;
    end else begin
      if (take && !replay_q) begin
        owed_q <= owed_base + OwedW'(want_switch ? next_q.reads : cur_q.reads);
        room_q <= room_base - $signed(RoomW'(want_switch ? next_q.reads : cur_q.reads));
      end else begin
        owed_q <= owed_base;
        room_q <= room_base;
      end
      if (take) unissued_q <= commit;
      else if (issue && op_rd && repeat_last_q && !addr_replay_q) unissued_q <= unissued_q - 1'b1;
    end
  end

  // STALL AND REPLAY
  // A stall leaves a gap before the next access, and replaying only the last write would repair
  // a write-recovery fault. The program therefore reruns at speed from element 0, with compares
  // off, and the stop point is the count of addresses started before the stall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      take_count_q <= '0;
      stop_count_q <= '0;
      stop_reads_q <= '0;
      replay_q <= 1'b0;
      replay_left_q <= '0;
      resumed_q <= 1'b1;
      rerun_q <= 1'b0;
    end else begin
      rerun_q <= rerun_go;
      if (start || abort_stop) begin
        stall_q <= 1'b0;
        take_count_q <= '0;
        replay_q <= 1'b0;
        resumed_q <= 1'b1;
      end else if (rerun_go) begin
        stall_q <= 1'b0;
        take_count_q <= '0;
        replay_q <= stop_count_q != '0;
        replay_left_q <= stop_count_q;
        resumed_q <= 1'b0;
      end else begin
        if (take && !replay_q) resumed_q <= 1'b1;
        if (stall_enter) begin
          stall_q <= 1'b1;
          stop_count_q <= take_count_q;
          stop_reads_q <= want_reads;
        end
        if (take) begin
          take_count_q <= take_count_q + 1'b1;
          if (replay_q) begin
            replay_left_q <= replay_left_q - 1'b1;
            if (replay_left_q == TakeW'(1)) replay_q <= 1'b0;
          end
        end
      end
    end
  end

  // DATA
  logic [MAX_IO_W-1:0] op_data;

  amb_data_gen #(
      .SHAPE(SHAPE)
  ) u_data_gen (
      .bg      (cur_q.elem.bg),
      .row_odd (row_odd_q),
      .mux_odd (mux_odd_q),
      .pair_odd(pair_odd_q),
      .pol     (cur_q.pol[op_idx_q]),
      .raw     (raw_q),
      .data    (op_data)
  );

  // TEST ACCESS REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid_q <= 1'b0;
      test_op_q <= '0;
      capture_en_q <= 1'b1;
      op_count_q <= '0;
      elem_count_q <= '0;
    end else begin
      test_valid_q <= issue && !start && !rerun_go;
      if (issue) begin
        test_op_q.rd <= op_rd;
        test_op_q.wr <= op_wr;
        test_op_q.cmp <= op_rd && !addr_replay_q;
        test_op_q.wr_data <= op_data;
        test_op_q.exp_data <= op_data;
        test_op_q.tag.elem <= cur_elem_q;
        test_op_q.tag.op <= op_idx_q;
        test_op_q.tag.addr <= addr_q;
        test_op_q.tag.repeat_idx <= repeat_q;
        test_op_q.tag.op_last <= repeat_last_q;
        capture_en_q <= !addr_replay_q;
      end else begin
        capture_en_q <= !replay_q;
      end
      if (start) begin
        op_count_q   <= '0;
        elem_count_q <= '0;
      end else begin
        if (issue) op_count_q <= op_count_q + 1'b1;
        if (cur_end && resumed_q) elem_count_q <= elem_count_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign elem_taken = elem_taken_q;
  assign done = done_q;
  assign busy = busy_q;
  // Replayed accesses leave with capture_en low, which keeps stalled high until the last of them
  assign stalled = stall_q || replay_q || !capture_en_q;
  assign rerun = rerun_q;
  assign op_count = op_count_q;
  assign elem_count = elem_count_q;
  assign test_valid = test_valid_q;
  assign test_op = test_op_q;
  assign capture_en = capture_en_q;

  // ASSERTIONS
  initial begin
    assert (shape_ok(SHAPE))
    else $fatal(1, "amb_collar_engine: shape out of range");
    assert (COLLAR_ID < MAX_COLLARS)
    else $fatal(1, "amb_collar_engine: collar index out of range");
  end

  logic [ELEM_IDX_W-1:0] last_elem_q;
  logic run_issued_q;
  logic [MAX_RAW_ADDR_W-1:0] space_words;

  assign space_words = MAX_RAW_ADDR_W'(raw_q ? RawWords : int'(SHAPE.words));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_elem_q  <= '0;
      run_issued_q <= 1'b0;
    end else if (start || rerun_q) begin
      run_issued_q <= 1'b0;
    end else if (test_valid_q) begin
      last_elem_q  <= test_op_q.tag.elem;
      run_issued_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) test_valid |-> (test_op.rd != test_op.wr))
  else $error("amb_collar_engine: access is not exactly one read or one write");
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !test_valid)
  else $error("amb_collar_engine: access while done");
  assert property (@(posedge clk) disable iff (!rst_n) !(done && busy))
  else $error("amb_collar_engine: done and busy together");
  assert property (@(posedge clk) disable iff (!rst_n)
                   test_valid && run_issued_q |-> test_op.tag.elem >= last_elem_q)
  else $error("amb_collar_engine: element index went back within a run");
  assert property (@(posedge clk) disable iff (!rst_n)
                   test_valid |-> test_op.tag.addr < space_words)
  else $error("amb_collar_engine: address out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && diag_q && !replay_q |-> room_q >= want_room)
  else $error("amb_collar_engine: diagnostic address started without credit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy_q && diag_q |-> owed_q <= OwedW'(queue_free))
  else $error("amb_collar_engine: more reads owed than the fail queue can take");
  assert property (@(posedge clk) disable iff (!rst_n) cmp_resolved |-> owed_q != '0)
  else $error("amb_collar_engine: read resolved that was never committed");
  assert property (@(posedge clk) disable iff (!rst_n)
                   elem_valid && !start |-> !next_valid_q || switch_elem)
  else $error("amb_collar_engine: descriptor sent without a credit");
  assert property (@(posedge clk) disable iff (!rst_n) stalled |-> diag_q)
  else $error("amb_collar_engine: stall outside diagnostic mode");
  assert property (@(posedge clk) disable iff (!rst_n) test_valid && !capture_en |-> !test_op.cmp)
  else $error("amb_collar_engine: replayed read marked for compare");
  assert property (@(posedge clk) disable iff (!rst_n) rerun_go |-> !addr_valid_q)
  else $error("amb_collar_engine: rerun away from an address boundary");

endmodule
