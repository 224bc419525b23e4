// ECC error records, counts and snapshots of one collar, and its injection arm register.
module amb_ecc_report
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = with_ecc(
        make_shape(64, 22, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0), ECC_D16
    )
) (
    input logic clk,
    input logic rst_n,
    // Hub commands
    input logic capture,
    input logic online_enable,
    input logic online_scrub,  // scrub mode, taken at the enable's rise
    input logic arm,
    input amb_ecc_inject_t arm_inject,
    input logic [ECC_COUNT_W-1:0] ce_threshold,
    // Decoded reads with an error
    input amb_ecc_event_t ecc_event,
    // Injection to the write path
    output amb_ecc_inject_t inject,
    output logic inject_armed,
    input logic inject_taken,
    // Response
    output logic ecc_ue,
    output logic ecc_ce,
    output logic ecc_valid,
    output logic online_ecc_err,  // online ECC error since the enable rose
    // Window words
    input logic [COLLAR_REG_W-1:0] rd_addr,
    output logic [31:0] rd_data
);

  typedef struct packed {
    logic valid;
    logic ue;
    logic overflow;
    logic [MAX_WORD_ADDR_W-1:0] addr;
    logic [ECC_LANE_W-1:0] lane;
    logic [ECC_SYN_W-1:0] syndrome;
  } record_t;

  typedef struct packed {
    logic [ECC_COUNT_W-1:0] ue;
    logic [ECC_COUNT_W-1:0] ce;
  } counts_t;

  // RECORD RULES
  // An empty record takes the error. A UE replaces a held CE and keeps its overflow bit. Any
  // other error only sets overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t record_next(input record_t held, input amb_ecc_event_t err);
    record_t next;
    next = held;
    if (!held.valid || (err.ue && !held.ue)) begin
      next.valid = 1'b1;
      next.ue = err.ue;
      next.overflow = held.valid && held.overflow;
      next.addr = err.addr;
      next.lane = err.lane;
      next.syndrome = err.syndrome;
    end else begin
      next.overflow = 1'b1;
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic counts_t counts_next(input counts_t held, input logic ue);
    counts_t next;
    next = held;
    if (ue && (held.ue != '1)) next.ue = held.ue + 1'b1;
    if (!ue && (held.ce != '1)) next.ce = held.ce + 1'b1;
    return next;
  endfunction

  // ONLINE START
  // The enable rises at ONLINE_START, in the same cycle in which the online engine clears its
  // own status.
  logic enable_q;
  logic online_start;
  logic scrub_q;
  logic scrub_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      scrub_q  <= 1'b0;
    end else begin
      enable_q <= online_enable;
      if (online_start) scrub_q <= online_scrub;
    end
  end

  assign online_start = online_enable && !enable_q;
  assign scrub_now = online_start ? online_scrub : scrub_q;

  // LIVE RECORDS AND COUNTS
  // A capture or start clears the live state first, so an error of that same cycle is the first
  // of the new live record and counts.
  logic func_hit;
  logic online_hit;
  logic online_clear;
  record_t func_rec_q;
  record_t func_rec_base;
  record_t func_rec_d;
  record_t online_rec_q;
  record_t online_rec_base;
  record_t online_rec_d;
  counts_t func_count_q;
  counts_t func_count_base;
  counts_t func_count_d;
  counts_t online_count_q;
  counts_t online_count_base;
  counts_t online_count_d;

  assign func_hit = ecc_event.valid && !ecc_event.online;
  assign online_hit = ecc_event.valid && ecc_event.online;
  assign online_clear = capture || online_start;

  always_comb begin
    func_rec_base = capture ? '0 : func_rec_q;
    func_count_base = capture ? '0 : func_count_q;
    online_rec_base = online_clear ? '0 : online_rec_q;
    online_count_base = online_clear ? '0 : online_count_q;

    func_rec_d = func_hit ? record_next(func_rec_base, ecc_event) : func_rec_base;
    func_count_d = func_hit ? counts_next(func_count_base, ecc_event.ue) : func_count_base;
    online_rec_d = online_hit ? record_next(online_rec_base, ecc_event) : online_rec_base;
    online_count_d = online_hit ? counts_next(online_count_base, ecc_event.ue) : online_count_base;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_rec_q <= '0;
      func_count_q <= '0;
      online_rec_q <= '0;
      online_count_q <= '0;
    end else begin
      func_rec_q <= func_rec_d;
      func_count_q <= func_count_d;
      online_rec_q <= online_rec_d;
      online_count_q <= online_count_d;
    end
  end

  // SNAPSHOTS
  record_t func_snap_q;
  record_t func_snap_d;
  record_t online_snap_q;
  record_t online_snap_d;
  counts_t func_snap_count_q;
  counts_t func_snap_count_d;
  counts_t online_snap_count_q;
  counts_t online_snap_count_d;

  assign func_snap_d = capture ? func_rec_q : func_snap_q;
  assign func_snap_count_d = capture ? func_count_q : func_snap_count_q;
  assign online_snap_d = capture ? online_rec_q : online_snap_q;
  assign online_snap_count_d = capture ? online_count_q : online_snap_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_snap_q <= '0;
      func_snap_count_q <= '0;
      online_snap_q <= '0;
      online_snap_count_q <= '0;
    end else begin
      func_snap_q <= func_snap_d;
      func_snap_count_q <= func_snap_count_d;
      online_snap_q <= online_snap_d;
      online_snap_count_q <= online_snap_count_d;
    end
  end

  // EVENTS
  // ECC_CE fires on the increment that reaches the threshold, so a count that passes it by a
  // threshold change never fires until a capture clears it. A scrub expects corrected lanes,
  // so in scrub mode only an uncorrectable online event raises the online error.
  logic ce_reached;
  logic ue_q;
  logic ce_q;
  logic online_err_q;
  logic online_err_d;

  assign ce_reached = func_hit && !ecc_event.ue && (func_count_d.ce != func_count_base.ce) &&
      (ce_threshold != '0) && (func_count_d.ce == ce_threshold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_q <= 1'b0;
      ce_q <= 1'b0;
      online_err_q <= 1'b0;
    end else begin
      ue_q <= func_hit && ecc_event.ue;
      ce_q <= ce_reached;
      online_err_q <= online_err_d;
    end
  end

  assign online_err_d = (online_err_q && !online_start) ||
      (online_hit && (ecc_event.ue || !scrub_now));

  assign ecc_ue = ue_q;
  assign ecc_ce = ce_q;
  assign ecc_valid = func_rec_q.valid;
  assign online_ecc_err = online_err_q;

  // INJECTION
  // Every ECC_INJECT write clears taken, a disarming one included. A write in the cycle in which
  // the port takes the old injection replaces it.
  amb_ecc_inject_t inject_q;
  logic armed_q;
  logic taken_q;
  logic arm_set;

  assign arm_set = arm && (arm_inject.pos_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
      armed_q  <= 1'b0;
      taken_q  <= 1'b0;
    end else begin
      if (arm_set) inject_q <= arm_inject;
      if (arm) armed_q <= arm_set;
      else if (inject_taken) armed_q <= 1'b0;
      if (arm) taken_q <= 1'b0;
      else if (inject_taken) taken_q <= 1'b1;
    end
  end

  assign inject = inject_q;
  assign inject_armed = armed_q;

  // WINDOW
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] record_word(input record_t rec);
    logic [31:0] word;
    word = '0;
    word[31] = rec.valid;
    word[30] = rec.ue;
    word[29] = rec.overflow;
    word[16+:ECC_LANE_W] = rec.lane;
    word[ECC_SYN_W-1:0] = rec.syndrome;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rd_data = '0;
    case (rd_addr)
      COLLAR_REG_W'(WIN_ECC_STATE): begin
        rd_data[0]   = func_rec_q.valid;
        rd_data[1]   = online_rec_q.valid;
        rd_data[2]   = armed_q;
        rd_data[3]   = taken_q;
        rd_data[6:4] = SHAPE.ecc;
      end
      COLLAR_REG_W'(WIN_ECC_FUNC_REC): rd_data = record_word(func_snap_q);
      COLLAR_REG_W'(WIN_ECC_FUNC_ADDR): rd_data = 32'(func_snap_q.addr);
      COLLAR_REG_W'(WIN_ECC_FUNC_COUNT): rd_data = func_snap_count_q;
      COLLAR_REG_W'(WIN_ECC_ONLINE_REC): rd_data = record_word(online_snap_q);
      COLLAR_REG_W'(WIN_ECC_ONLINE_ADDR): rd_data = 32'(online_snap_q.addr);
      COLLAR_REG_W'(WIN_ECC_ONLINE_COUNT): rd_data = online_snap_count_q;
      default: rd_data = '0;
    endcase
  end

  // ASSERTIONS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_error(input record_t a, input record_t b);
    return (a.valid == b.valid) && (a.ue == b.ue) && (a.addr == b.addr) && (a.lane == b.lane) &&
        (a.syndrome == b.syndrome);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Single-expression forms first, on the next state, for reuse in a formal wrapper.
  // Checked at the clock edge, so a random state before the first reset is never judged.
  always @(posedge clk) begin
    if (rst_n) begin
      // Counts never fall outside a capture or start
      assert (capture || (func_count_d.ce >= func_count_q.ce));
      assert (capture || (func_count_d.ue >= func_count_q.ue));
      assert (online_clear || (online_count_d.ce >= online_count_q.ce));
      assert (online_clear || (online_count_d.ue >= online_count_q.ue));
      // A held UE is never replaced
      assert (capture || !(func_rec_q.valid && func_rec_q.ue) || same_error(
          func_rec_d, func_rec_q
      ));
      assert (online_clear || !(online_rec_q.valid && online_rec_q.ue) || same_error(
          online_rec_d, online_rec_q
      ));
      // Overflow is set only on a valid record and cleared only with it
      assert (capture || !func_rec_q.overflow || func_rec_d.overflow);
      assert (online_clear || !online_rec_q.overflow || online_rec_d.overflow);
      assert (!func_rec_q.overflow || func_rec_q.valid);
      assert (!online_rec_q.overflow || online_rec_q.valid);
      // Snapshots change only at a capture
      assert (capture || (func_snap_d == func_snap_q));
      assert (capture || (func_snap_count_d == func_snap_count_q));
      assert (capture || (online_snap_d == online_snap_q));
      assert (capture || (online_snap_count_d == online_snap_count_q));
      // Each source sees only its own errors
      assert (func_hit || (func_count_d == func_count_base));
      assert (online_hit || (online_count_d == online_count_base));
      // The port takes only an armed injection
      assert (!inject_taken || armed_q);
      // In scrub mode only an uncorrectable online event raises the online error
      assert (!(scrub_now && online_err_d && !online_err_q && !(online_hit && ecc_event.ue)));
    end
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_func_count_rises :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> (func_count_q.ce >= $past(
      func_count_q.ce
  )) && (func_count_q.ue >= $past(
      func_count_q.ue
  )));
  a_online_count_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      !online_clear |=> (online_count_q.ce >= $past(
      online_count_q.ce
  )) && (online_count_q.ue >= $past(
      online_count_q.ue
  )));
  a_func_ue_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture && func_rec_q.valid && func_rec_q.ue |=>
      func_rec_q.valid && func_rec_q.ue && $stable(
      func_rec_q.addr
  ) && $stable(
      func_rec_q.lane
  ) && $stable(
      func_rec_q.syndrome
  ));
  a_online_ue_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !online_clear && online_rec_q.valid && online_rec_q.ue |=>
      online_rec_q.valid && online_rec_q.ue && $stable(
      online_rec_q.addr
  ) && $stable(
      online_rec_q.lane
  ) && $stable(
      online_rec_q.syndrome
  ));
  a_func_snap_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> $stable(
      func_snap_q
  ) && $stable(
      func_snap_count_q
  ));
  a_online_snap_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> $stable(
      online_snap_q
  ) && $stable(
      online_snap_count_q
  ));
  a_capture_takes_live :
  assert property (@(posedge clk) disable iff (!rst_n) capture |=> (func_snap_q == $past(
      func_rec_q
  )) && (online_snap_q == $past(
      online_rec_q
  )));
  a_func_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !capture && func_rec_q.valid |=>
                   func_rec_q.valid);
  a_count_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> (func_count_q.ce - $past(
      func_count_q.ce
  )) <= ECC_COUNT_W'(1));
  a_ce_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ce_reached |-> ce_threshold != '0);
  a_taken_armed :
  assert property (@(posedge clk) disable iff (!rst_n) inject_taken |-> armed_q);
  a_scrub_ce_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !online_err_q && scrub_now && !(online_hit && ecc_event.ue) |=> !online_err_q);
  a_online_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) online_err_q && !online_start |=>
                   online_err_q);
  /* verilator lint_on SYNCASYNCNET */

endmodule
