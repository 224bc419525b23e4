// Online engine of one collar: transparent word test or scrub, port sharing and signatures.
module amb_transparent
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned GRAN_W = shape_gran_w(SHAPE),  // merge granule in stored bits
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned Grans = (DataW + GRAN_W - 1) / GRAN_W,
    localparam int unsigned AddrW = shape_addr_w(SHAPE)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Control
    input  amb_online_ctl_t                      online,
    input  logic                                 usable,         // no test access or repair apply
    // Functional requests the port would take, and what it took
    input  logic                                 rd_want,
    input  logic            [         AddrW-1:0] rd_addr,
    input  logic                                 rd_accept,
    input  logic                                 wr_want,
    input  logic            [         AddrW-1:0] wr_addr,
    input  logic            [         DataW-1:0] wr_data,
    input  logic            [         Grans-1:0] wr_gran,        // byte or lane enables
    input  logic                                 wr_accept,
    output logic                                 steal,          // both functional readies low
    output logic                                 rd_order_hold,  // read waits for an older write
    // Held word
    output logic                                 wr_held_hit,    // write merged, kept off the macro
    output logic                                 rd_held_hit,
    output logic            [         Grans-1:0] rd_snap_mask,
    output logic            [         DataW-1:0] rd_snap_data,
    // Engine accesses
    output logic                                 eng_rd_go,
    output logic                                 eng_rd_first,
    output logic                                 eng_wr_go,
    output logic            [         AddrW-1:0] eng_addr,
    output logic            [         DataW-1:0] eng_wr_data,
    output logic            [         Grans-1:0] eng_wr_gran,
    // Read returns, repaired stored bits
    input  logic                                 first_ret,
    input  logic                                 second_ret,
    input  logic            [         DataW-1:0] first_data,     // correctable lanes corrected
    input  logic            [         DataW-1:0] ret_data,
    input  logic            [         Grans-1:0] first_ce,       // lane flags, ECC
    input  logic            [         Grans-1:0] first_ue,
    // Functional read responses, ECC shapes
    input  logic                                 rsp_corrected,
    input  logic            [         AddrW-1:0] rsp_addr,
    // Status
    output logic                                 busy,
    output logic                                 err,
    output logic                                 pass,
    output logic            [              15:0] passes,
    output logic                                 err_valid,
    output logic            [MAX_RAW_ADDR_W-1:0] err_addr,
    output logic            [              31:0] misr_exp,
    output logic            [              31:0] misr_obs,
    // Scrub counts
    output logic            [              15:0] wb_count,
    output logic            [              15:0] demand_count,
    output logic            [              15:0] drop_count
);

  localparam int unsigned Depth = int'(SHAPE.words);
  localparam int unsigned Lat = int'(SHAPE.read_lat);
  localparam bit Dual = (SHAPE.port == PORT_1R1W);
  localparam bit Ecc = shape_has_ecc(SHAPE);
  localparam int unsigned Slices = (DataW + 31) / 32;
  localparam logic [31:0] MisrPoly = 32'h0040_0007;  // x^32 + x^22 + x^2 + x + 1
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  // Longest window with the port usable: fetch, then three accesses that each wait out the
  // largest threshold and a two-cycle steal gap
  localparam int unsigned WindowMax = Lat + 3 * (255 + 4) + 2;
  localparam int unsigned WindowW = clog2u(WindowMax + 1);

  // A word scrub takes ST_READ1 and ST_FETCH, then its write-back slot
  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_GAP     = 3'd1,
    ST_READ1   = 3'd2,
    ST_FETCH   = 3'd3,
    ST_INVERT  = 3'd4,
    ST_READ2   = 3'd5,
    ST_RESTORE = 3'd6,
    ST_SLOT    = 3'd7
  } state_e;

  function automatic logic [DataW-1:0] gran_bits(input logic [Grans-1:0] gran);
    logic [DataW-1:0] bits;
    for (int i = 0; i < int'(DataW); i++) bits[i] = gran[i/GRAN_W];
    return bits;
  endfunction

  function automatic logic [DataW-1:0] merge(
      input logic [DataW-1:0] base, input logic [DataW-1:0] data, input logic [Grans-1:0] gran);
    return (base & ~gran_bits(gran)) | (data & gran_bits(gran));
  endfunction

  function automatic logic [31:0] fold(input logic [DataW-1:0] word);
    logic [Slices*32-1:0] wide;
    logic [31:0] value;
    wide  = (Slices * 32)'(word);
    value = '0;
    for (int k = 0; k < int'(Slices); k++) value ^= wide[32*k+:32];
    return value;
  endfunction

  function automatic logic [31:0] misr_step(input logic [31:0] state, input logic [31:0] data);
    return {state[30:0], 1'b0} ^ (state[31] ? MisrPoly : 32'h0) ^ data;
  endfunction

  state_e state_q;
  state_e state_d;
  logic en_q;
  logic [15:0] gap_q;
  logic [7:0] wait_q;
  logic [7:0] wait_d;
  logic [7:0] wait_next;
  logic steal_q;
  logic steal_d;
  logic [1:0] burst_q;
  logic [1:0] burst_d;
  logic held_q;
  logic held_d;
  logic [AddrW-1:0] addr_q;
  logic [DataW-1:0] save_q;
  logic [DataW-1:0] save_d;
  logic [Grans-1:0] mask_q;
  logic [Grans-1:0] mask_d;
  logic full_q;
  logic full_d;
  logic [DataW-1:0] inv_q;
  logic [AddrW-1:0] second_addr_q;
  logic second_last_q;
  logic second_wait_q;
  logic [WindowW-1:0] window_q;

  logic rd_pend;
  logic wr_pend;
  logic pend_d;
  logic rd_idle;
  logic wr_idle;
  logic first_go;
  logic second_go;
  logic invert_go;
  logic restore_go;
  logic wr_merge;
  logic waiting;
  logic permit;
  logic pipe_busy;
  logic wb_end;  // write-back made or dropped

  logic check_valid_q;
  logic [DataW-1:0] check_data_q;
  logic [DataW-1:0] check_exp_q;
  logic [AddrW-1:0] check_addr_q;
  logic check_last_q;
  logic [31:0] acc_exp_q;
  logic [31:0] acc_obs_q;
  logic [31:0] acc_exp_d;
  logic [31:0] acc_obs_d;
  logic end_valid_q;
  logic [31:0] end_exp_q;
  logic [31:0] end_obs_q;
  logic word_fail;
  logic misr_fail;
  logic rise;
  logic walk_start;

  logic scrub;
  logic choose;
  logic pick_demand;
  logic [AddrW-1:0] head_addr;
  logic demand_word;
  logic [Grans-1:0] wb_lanes;
  logic wb_pending;
  logic wb_next;
  logic wb_done;
  logic word_end;
  logic scrub_pass;
  logic [AddrW-1:0] patrol_q;
  logic [AddrW-1:0] patrol_next;

  // ISSUE
  // A pending access takes an idle slot at once, or the port when the steal flop says so.
  // On an SP port a slot is idle only when neither functional request is presented.
  assign rd_pend = (state_q == ST_READ1) || (state_q == ST_READ2);
  assign wr_pend = (state_q == ST_INVERT) || (state_q == ST_RESTORE) ||
      ((state_q == ST_SLOT) && wb_pending);

  if (Dual) begin : g_dual_idle
    assign rd_idle = !rd_want;
    assign wr_idle = !wr_want;
  end else begin : g_sp_idle
    assign rd_idle = !rd_want && !wr_want;
    assign wr_idle = !rd_want && !wr_want;
  end

  assign eng_rd_go = rd_pend && usable && (steal_q || rd_idle);
  assign eng_wr_go = wr_pend && usable && (steal_q || wr_idle);
  assign eng_rd_first = (state_q == ST_READ1);
  assign first_go = eng_rd_go && (state_q == ST_READ1);
  assign second_go = eng_rd_go && (state_q == ST_READ2);
  assign invert_go = eng_wr_go && (state_q == ST_INVERT);
  assign restore_go = eng_wr_go && (state_q == ST_RESTORE);
  assign eng_addr = addr_q;
  assign eng_wr_data = (state_q == ST_INVERT) ? ~save_q : save_q;
  assign eng_wr_gran = scrub ? wb_lanes : '1;
  assign pipe_busy = second_wait_q || check_valid_q || end_valid_q;

  // WORD TEST SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (online.enable && !pipe_busy) state_d = (online.rate == '0) ? ST_READ1 : ST_GAP;
      end
      ST_GAP: begin
        if (!online.enable) state_d = ST_IDLE;
        else if (gap_q <= 16'd1) state_d = ST_READ1;
      end
      ST_READ1: begin
        if (first_go) state_d = ST_FETCH;
        else if (!online.enable) state_d = ST_IDLE;
      end
      ST_FETCH: begin
        if (first_ret) state_d = scrub ? ST_SLOT : ST_INVERT;
      end
      ST_INVERT: begin
        if (invert_go) state_d = ST_READ2;
      end
      ST_READ2: begin
        if (second_go) state_d = ST_RESTORE;
      end
      ST_RESTORE: begin
        if (restore_go) begin
          if (!online.enable) state_d = ST_IDLE;
          else state_d = (online.rate == '0) ? ST_READ1 : ST_GAP;
        end
      end
      // Idle when there is nothing to write back, else until the write-back or its drop
      ST_SLOT: begin
        if (wb_done) begin
          if (!online.enable) state_d = ST_IDLE;
          else state_d = (online.rate == '0) ? ST_READ1 : ST_GAP;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      en_q <= 1'b0;
      gap_q <= '0;
      addr_q <= '0;
      held_q <= 1'b0;
      inv_q <= '0;
      second_addr_q <= '0;
      second_last_q <= 1'b0;
      second_wait_q <= 1'b0;
    end else begin
      state_q <= state_d;
      en_q <= online.enable;
      held_q <= held_d;
      if (state_d == ST_GAP && state_q != ST_GAP) gap_q <= online.rate;
      else if (state_q == ST_GAP) gap_q <= gap_q - 16'd1;
      if (choose) addr_q <= pick_demand ? head_addr : patrol_next;
      else if (state_q == ST_IDLE) addr_q <= '0;
      else if (restore_go) addr_q <= (addr_q == LastAddr) ? '0 : addr_q + 1'b1;
      if (invert_go) inv_q <= ~save_q;
      if (second_go) begin
        second_addr_q <= addr_q;
        second_last_q <= (addr_q == LastAddr);
      end
      if (second_go) second_wait_q <= 1'b1;
      else if (second_ret) second_wait_q <= 1'b0;
    end
  end

  // The hold runs from the cycle of the first read through the cycle of the restore.
  always_comb begin
    held_d = held_q;
    if (first_go && !scrub) held_d = 1'b1;
    if (restore_go) held_d = 1'b0;
  end

  // PORT SHARING
  // A steal closes both functional ports for one cycle. A burst is at most two cycles, and a new
  // one starts only when no functional access was left waiting, so every wait ends within two
  // cycles. The decision is a flop, so ready never depends on a request in the same cycle.
  assign steal = steal_q;
  assign waiting = (rd_want && !rd_accept) || (wr_want && !wr_accept);
  assign burst_d = steal_q ? ((burst_q == 2'd2) ? 2'd2 : burst_q + 2'd1) : 2'd0;
  assign permit = (burst_d == 2'd1) || ((burst_d == 2'd0) && !waiting);
  assign pend_d = (state_d == ST_READ1) || (state_d == ST_READ2) || (state_d == ST_INVERT) ||
      (state_d == ST_RESTORE) || ((state_d == ST_SLOT) && wb_next);

  always_comb begin
    wait_next = wait_q;
    if (eng_rd_go || eng_wr_go || !(rd_pend || wr_pend)) wait_next = '0;
    else if (usable && (wait_q != '1)) wait_next = wait_q + 8'd1;
  end

  // A functional write that drops a waiting write-back ends that access without a go, so the
  // next scrub read starts its wait at 0. The drop selects after the threshold compare, as late
  // as pend_d.
  assign wb_end = (state_q == ST_SLOT) && wb_pending && wb_done;
  assign wait_d = wb_end ? '0 : wait_next;
  assign steal_d = pend_d && permit &&
      (wb_end ? (online.steal_threshold == '0) : (wait_next >= online.steal_threshold));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      steal_q <= 1'b0;
      burst_q <= '0;
    end else begin
      wait_q  <= wait_d;
      steal_q <= steal_d;
      burst_q <= burst_d;
    end
  end

  // 1R1W ORDER
  // A read presented after a write that is still waiting is held until that write is taken, so a
  // same-word pair is never taken against the presented order. A pair presented together goes
  // together (read first at the macro). Only a steal leaves a write waiting, so the hold never
  // acts while the online test is off, and it still covers the cycle after a final steal.
  if (Dual) begin : g_order
    logic rd_wait_q;
    logic wr_wait_q;
    logic wr_first_q;

    assign rd_order_hold = wr_wait_q && (!rd_wait_q || wr_first_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_wait_q  <= 1'b0;
        wr_wait_q  <= 1'b0;
        wr_first_q <= 1'b0;
      end else begin
        rd_wait_q <= rd_want && !rd_accept;
        wr_wait_q <= wr_want && !wr_accept;
        wr_first_q <= (wr_want && !wr_accept) && (rd_want && !rd_accept) && wr_wait_q &&
            (!rd_wait_q || wr_first_q);
      end
    end
  end else begin : g_no_order
    assign rd_order_hold = 1'b0;
  end

  // SAVE REGISTER
  // Functional writes to the held word merge here in the order taken. The first read's data
  // fills only the granules no write has touched since the window opened.
  // Scrub mode holds no word, so every functional write goes to the macro.
  assign wr_held_hit = !scrub && (held_q || first_go) && (wr_addr == addr_q);
  assign wr_merge = wr_accept && wr_held_hit;
  assign rd_held_hit = !scrub && held_q && (rd_addr == addr_q);
  assign rd_snap_mask = full_q ? '1 : mask_q;
  assign rd_snap_data = save_q;

  always_comb begin
    logic [DataW-1:0] data;
    logic [Grans-1:0] mask;
    logic full;
    data = first_go ? '0 : save_q;
    mask = first_go ? '0 : mask_q;
    full = first_go ? 1'b0 : full_q;
    if (first_ret) begin
      data = merge(first_data, data, mask);
      full = 1'b1;
    end
    if (wr_merge) begin
      data = merge(data, wr_data, wr_gran);
      mask = mask | wr_gran;
    end
    save_d = data;
    mask_d = mask;
    full_d = full;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_q <= '0;
      mask_q <= '0;
      full_q <= 1'b0;
    end else begin
      save_q <= save_d;
      mask_q <= mask_d;
      full_q <= full_d;
    end
  end

  // CHECK
  // The second read is registered, then compared with the inverse that was written and folded
  // into the two signatures. The pass ends one stage later with the signature compare.

  assign rise = online.enable && !en_q;
  // A walk starts only once the last check has left the pipeline, so the pass that a stop
  // completes keeps its signatures.
  assign walk_start = (state_q == ST_IDLE) && (state_d != ST_IDLE);
  assign acc_exp_d = misr_step(acc_exp_q, fold(check_exp_q));
  assign acc_obs_d = misr_step(acc_obs_q, fold(check_data_q));
  assign word_fail = check_valid_q && (check_data_q != check_exp_q);
  assign misr_fail = end_valid_q && (end_exp_q != end_obs_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_data_q <= '0;
      check_exp_q <= '0;
      check_addr_q <= '0;
      check_last_q <= 1'b0;
      acc_exp_q <= '0;
      acc_obs_q <= '0;
      end_valid_q <= 1'b0;
      end_exp_q <= '0;
      end_obs_q <= '0;
    end else begin
      check_valid_q <= second_ret;
      if (second_ret) begin
        check_data_q <= ret_data;
        check_exp_q  <= inv_q;
        check_addr_q <= second_addr_q;
        check_last_q <= second_last_q;
      end
      end_valid_q <= check_valid_q && check_last_q;
      if (walk_start) begin
        acc_exp_q <= '0;
        acc_obs_q <= '0;
      end else if (check_valid_q) begin
        acc_exp_q <= check_last_q ? '0 : acc_exp_d;
        acc_obs_q <= check_last_q ? '0 : acc_obs_d;
      end
      if (check_valid_q && check_last_q) begin
        end_exp_q <= acc_exp_d;
        end_obs_q <= acc_obs_d;
      end
    end
  end

  // SCRUB
  // The next word is chosen in the cycle before its scrub read is first wanted. Demand words
  // leave the patrol where it is. A pass ends with the scrub of the last patrol word.
  assign scrub = Ecc && online.scrub;
  assign choose = scrub && (state_d == ST_READ1) && (state_q != ST_READ1);
  assign patrol_next = (state_q == ST_IDLE) ? '0 : patrol_q;
  assign scrub_pass = scrub && word_end && !demand_word && (addr_q == LastAddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) patrol_q <= '0;
    else if (state_q == ST_IDLE) patrol_q <= '0;
    else if (scrub && first_go && !demand_word)
      patrol_q <= (addr_q == LastAddr) ? '0 : addr_q + 1'b1;
  end

  if (Ecc) begin : g_scrub
    amb_scrub #(
        .SHAPE(SHAPE)
    ) u_scrub (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (rise),
        .active       (online.enable && scrub),
        .clear        ((state_q == ST_IDLE) && !online.enable),
        .choose       (choose),
        .read_go      (scrub && first_go),
        .read_ret     (scrub && first_ret),
        .wb_go        (scrub && eng_wr_go),
        .word_addr    (addr_q),
        .ret_ce       (first_ce),
        .ret_ue       (first_ue),
        .wr_accept    (wr_accept),
        .wr_addr      (wr_addr),
        .wr_lanes     (wr_gran),
        .rsp_corrected(rsp_corrected),
        .rsp_addr     (rsp_addr),
        .pick_demand  (pick_demand),
        .head_addr    (head_addr),
        .demand_word  (demand_word),
        .wb_lanes     (wb_lanes),
        .wb_pending   (wb_pending),
        .wb_next      (wb_next),
        .wb_done      (wb_done),
        .word_end     (word_end),
        .writebacks   (wb_count),
        .demands      (demand_count),
        .drops        (drop_count)
    );
  end else begin : g_no_scrub
    // Without ECC there is no scrub mode, and the lane flags and responses have no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{first_ce, first_ue, rsp_corrected, rsp_addr, online.scrub};
    /* verilator lint_on UNUSEDSIGNAL */
    assign pick_demand = 1'b0;
    assign head_addr = '0;
    assign demand_word = 1'b0;
    assign wb_lanes = '0;
    assign wb_pending = 1'b0;
    assign wb_next = 1'b0;
    assign wb_done = 1'b1;
    assign word_end = 1'b0;
    assign wb_count = '0;
    assign demand_count = '0;
    assign drop_count = '0;
  end

  // STATUS
  // Counts, flags and signatures clear when the enable rises and hold after it falls.
  logic err_q;
  logic err_valid_q;
  logic [MAX_RAW_ADDR_W-1:0] err_addr_q;
  logic pass_q;
  logic [15:0] passes_q;
  logic [31:0] misr_exp_q;
  logic [31:0] misr_obs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_addr_q <= '0;
      pass_q <= 1'b0;
      passes_q <= '0;
      misr_exp_q <= '0;
      misr_obs_q <= '0;
    end else if (rise) begin
      err_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_addr_q <= '0;
      pass_q <= 1'b0;
      passes_q <= '0;
      misr_exp_q <= '0;
      misr_obs_q <= '0;
    end else begin
      pass_q <= end_valid_q || scrub_pass;
      if (end_valid_q) begin
        misr_exp_q <= end_exp_q;
        misr_obs_q <= end_obs_q;
      end
      if ((end_valid_q || scrub_pass) && (passes_q != '1)) passes_q <= passes_q + 16'd1;
      if ((word_fail || misr_fail) && !err_valid_q) begin
        err_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_addr_q <= word_fail ? MAX_RAW_ADDR_W'(check_addr_q) : MAX_RAW_ADDR_W'(Depth);
      end
    end
  end

  assign busy = (state_q != ST_IDLE) || pipe_busy;
  assign err = err_q;
  assign pass = pass_q;
  assign passes = passes_q;
  assign err_valid = err_valid_q;
  assign err_addr = err_addr_q;
  assign misr_exp = misr_exp_q;
  assign misr_obs = misr_obs_q;

  // WINDOW LENGTH
  // Cycles of the hold with the port usable, for the bounded restore check below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_q <= '0;
    else if (!held_d) window_q <= '0;
    else if (usable && (window_q != '1)) window_q <= window_q + 1'b1;
  end

  // ASSERTIONS
  logic merge_exact;

  assign merge_exact = (save_d == merge(
      save_q, wr_data, wr_gran
  )) && (mask_d == (mask_q | wr_gran));

  // Each property is a single expression, so the formal wrapper can reuse it as it stands.
  // Checked at the clock edge, so a random state before the first reset is never judged.
  always @(posedge clk) begin
    if (rst_n) begin
      // The hold ends only through its restore write
      assert (!(held_q && !held_d) || restore_go);
      // The restore and the inverse write carry the completed save register
      assert (!(invert_go || restore_go) || full_q);
      // A write merged outside the first read's return lands exactly on its enabled granules
      assert (!(wr_merge && !first_go && !first_ret) || merge_exact);
      // A functional access never shares its port with an engine access
      assert (!(eng_rd_go && rd_accept));
      assert (!(eng_wr_go && wr_accept));
      assert (Dual || !((eng_rd_go || eng_wr_go) && (rd_accept || wr_accept)));
      assert (!(eng_rd_go && eng_wr_go));
      // Scrub mode keeps no functional access off the macro and holds no word
      assert (!(scrub && (wr_held_hit || rd_held_hit || held_q)));
      // Scrub mode writes only in its slot, and never inverts
      assert (!(scrub && eng_wr_go && (state_q != ST_SLOT)));
      assert (!(scrub && ((state_q == ST_INVERT) || (state_q == ST_READ2) ||
                          (state_q == ST_RESTORE))));
      assert (scrub || (state_q != ST_SLOT));
    end
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) !(steal_q && !(rd_pend || wr_pend)));
  assert property (@(posedge clk) disable iff (!rst_n) burst_q <= 2'd2);
  // A steal past a zero threshold serves an access that already waited in the cycle before
  assert property (@(posedge clk) disable iff (!rst_n)
      steal_q && (online.steal_threshold != '0) |->
      $past(
      (rd_pend || wr_pend) && !eng_rd_go && !eng_wr_go && (state_d == state_q)
  ));
  assert property (@(posedge clk) disable iff (!rst_n) window_q <= WindowW'(WindowMax));
  assert property (@(posedge clk) disable iff (!rst_n) !(second_go && second_wait_q));
  assert property (@(posedge clk) disable iff (!rst_n) !(first_ret && state_q != ST_FETCH));
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_go |-> (eng_wr_data == save_q) && held_q);
  assert property (@(posedge clk) disable iff (!rst_n) held_q && !held_d |-> restore_go);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_merge && !first_go && !first_ret |-> merge_exact);
  assert property (@(posedge clk) disable iff (!rst_n) scrub |-> !wr_held_hit && !rd_held_hit);
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub && eng_wr_go |-> (state_q == ST_SLOT) && (eng_wr_data == save_q));
  assert property (@(posedge clk) disable iff (!rst_n) !scrub |-> eng_wr_gran == '1);
  /* verilator lint_on SYNCASYNCNET */

endmodule
