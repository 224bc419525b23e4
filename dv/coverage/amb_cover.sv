// Cover points of the verification plan, bound into the hub and collar modules.
//
// Every covergroup takes its values through sample() arguments. A covergroup that reads module
// signals directly sees the signals of one instance only when its module is bound into several
// instances, and Verilator keys bins by covergroup name, so the bins of every instance add up.

// COMMANDS, COLLISIONS AND POPS
module amb_cover_access
  import amb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_decode,     // a command write is decoded
    input logic       from_tap,
    input logic [3:0] command,
    input logic       rejected,
    input logic       apb_collision,  // APB command lost to a TAP one
    input logic       apb_arrive,     // APB command write in its setup cycle
    input logic       tap_command,    // TAP command write request waiting for its grant
    input logic       pop_perform
);

  // Command bins are written once and crossed with the master and the outcome. ABORT is never
  // rejected, so it has its own point per master.
  covergroup amb_command_cg with function sample (
      logic [3:0] cmd, bit tap, bit refused
  );
    command_cp: coverpoint cmd {
      bins run = {CMD_RUN};
      bins keyon = {CMD_KEYON};
      bins fifo_clear = {CMD_FIFO_CLEAR};
      bins repair_apply = {CMD_REPAIR_APPLY};
      bins fuse_program = {CMD_FUSE_PROGRAM};
      bins fuse_load = {CMD_FUSE_LOAD};
      bins online_start = {CMD_ONLINE_START};
      bins online_stop = {CMD_ONLINE_STOP};
    }
    master_cp: coverpoint tap {bins apb = {1'b0}; bins tap = {1'b1};}
    outcome_cp: coverpoint refused {bins accepted = {1'b0}; bins rejected = {1'b1};}
    command_cross: cross command_cp, master_cp, outcome_cp;
  endgroup

  covergroup amb_abort_cg with function sample (
      bit tap
  );
    abort_cp: coverpoint tap {bins apb = {1'b0}; bins tap = {1'b1};}
  endgroup

  // APB command arrival minus TAP command arrival, in core cycles
  covergroup amb_collision_cg with function sample (
      int offset
  );
    offset_cp: coverpoint offset {
      bins apb_2_before = {-2};
      bins apb_1_before = {-1};
      bins same_cycle = {0};
      bins apb_1_after = {1};
      bins apb_2_after = {2};
    }
  endgroup

  covergroup amb_lost_cg with function sample (
      bit lost
  );
    apb_lost_cp: coverpoint lost {bins hit = {1'b1};}
  endgroup

  covergroup amb_pop_cg with function sample (
      bit tap
  );
    pop_cp: coverpoint tap {bins apb = {1'b0}; bins tap = {1'b1};}
  endgroup

  amb_command_cg command_cover = new;
  amb_abort_cg abort_cover = new;
  amb_collision_cg collision_cover = new;
  amb_lost_cg lost_cover = new;
  amb_pop_cg pop_cover = new;

  // Cycles since the last arrival of each master, saturating at 3
  logic [1:0] since_apb;
  logic [1:0] since_tap;
  logic tap_command_q;
  logic tap_arrive;

  assign tap_arrive = tap_command && !tap_command_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_apb <= 2'd3;
      since_tap <= 2'd3;
    end else begin
      if (cmd_decode && command == CMD_ABORT) abort_cover.sample(from_tap);
      else if (cmd_decode) command_cover.sample(command, from_tap, rejected);
      if (apb_collision) lost_cover.sample(1'b1);
      if (pop_perform) pop_cover.sample(from_tap);
      if (apb_arrive && tap_arrive) collision_cover.sample(0);
      else if (apb_arrive && since_tap < 2'd3) collision_cover.sample(int'(since_tap) + 1);
      else if (tap_arrive && since_apb < 2'd3) collision_cover.sample(-(int'(since_apb) + 1));
      since_apb <= apb_arrive ? 2'd0 : (since_apb == 2'd3) ? 2'd3 : since_apb + 2'd1;
      since_tap <= tap_arrive ? 2'd0 : (since_tap == 2'd3) ? 2'd3 : since_tap + 2'd1;
    end
    tap_command_q <= rst_n && tap_command;
  end

endmodule

// INTERRUPT AND ERROR BITS
module amb_cover_status
  import amb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [INT_W-1:0] int_set,
    input logic [INT_W-1:0] int_clear,
    input logic [INT_W-1:0] int_status,
    input logic [ERR_W-1:0] err_set,
    input logic [ERR_W-1:0] err_clear,
    input logic [ERR_W-1:0] err_status
);

  covergroup amb_int_bit_cg with function sample (
      int index, bit cleared
  );
    int_bit_cp: coverpoint index {
      bins done = {INT_DONE};
      bins fail = {INT_FAIL};
      bins timeout = {INT_TIMEOUT};
      bins online_err = {INT_ONLINE_ERR};
      bins fuse_err = {INT_FUSE_ERR};
      bins overflow = {INT_OVERFLOW};
      bins ecc_ue = {INT_ECC_UE};
      bins ecc_ce = {INT_ECC_CE};
    }
    action_cp: coverpoint cleared {bins set = {1'b0}; bins cleared = {1'b1};}
    int_cross: cross int_bit_cp, action_cp;
  endgroup

  covergroup amb_err_bit_cg with function sample (
      int index, bit cleared
  );
    err_bit_cp: coverpoint index {
      bins apb_cmd_rejected = {ERR_APB_CMD_REJECTED};
      bins tap_cmd_rejected = {ERR_TAP_CMD_REJECTED};
      bins over_budget = {ERR_OVER_BUDGET};
      bins illegal_write = {ERR_ILLEGAL_WRITE};
    }
    action_cp: coverpoint cleared {bins set = {1'b0}; bins cleared = {1'b1};}
    err_cross: cross err_bit_cp, action_cp;
  endgroup

  covergroup amb_w1c_cg with function sample (
      bit meet
  );
    w1c_set_cp: coverpoint meet {bins same_cycle = {1'b1};}
  endgroup

  amb_int_bit_cg int_cover = new;
  amb_err_bit_cg err_cover = new;
  amb_w1c_cg w1c_cover = new;

  // The set events are pulses, so the set point counts a bit that was clear before
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < int'(INT_W); b++) begin
        if (int_set[b] && !int_status[b]) int_cover.sample(b, 1'b0);
        if (int_clear[b] && int_status[b] && !int_set[b]) int_cover.sample(b, 1'b1);
      end
      for (int b = 0; b < int'(ERR_W); b++) begin
        if (err_set[b] && !err_status[b]) err_cover.sample(b, 1'b0);
        if (err_clear[b] && err_status[b] && !err_set[b]) err_cover.sample(b, 1'b1);
      end
      if ((int_clear & int_set) != '0 || (err_clear & err_set) != '0) w1c_cover.sample(1'b1);
    end
  end

endmodule

// TAP STATES AND INSTRUCTIONS
module amb_cover_tap
  import amb_pkg::*;
(
    input logic            tck,
    input logic            trst_n,
    input logic [     3:0] state,
    input logic            update_ir,
    input logic [IR_W-1:0] ir_shift
);

  // Encoding of amb_tap's state register
  covergroup amb_tap_state_cg with function sample (
      logic [3:0] value
  );
    state_cp: coverpoint value {
      bins test_logic_reset = {4'd0};
      bins run_test_idle = {4'd1};
      bins select_dr = {4'd2};
      bins capture_dr = {4'd3};
      bins shift_dr = {4'd4};
      bins exit1_dr = {4'd5};
      bins pause_dr = {4'd6};
      bins exit2_dr = {4'd7};
      bins update_dr = {4'd8};
      bins select_ir = {4'd9};
      bins capture_ir = {4'd10};
      bins shift_ir = {4'd11};
      bins exit1_ir = {4'd12};
      bins pause_ir = {4'd13};
      bins exit2_ir = {4'd14};
      bins update_ir = {4'd15};
    }
  endgroup

  covergroup amb_tap_instruction_cg with function sample (
      logic [IR_W-1:0] value
  );
    instruction_cp: coverpoint value {
      bins idcode = {IR_IDCODE};
      bins network = {IR_NETWORK};
      bins bypass = {IR_BYPASS};
      bins freed = {4'b1000, 4'b1001};  // the flat REG_ACCESS and STATUS codes, now BYPASS
      bins unused = {[4'd0 : 4'd1], [4'd3 : 4'd7], [4'd11 : 4'd14]};
    }
  endgroup

  amb_tap_state_cg state_cover = new;
  amb_tap_instruction_cg instruction_cover = new;

  always @(posedge tck) begin
    if (trst_n) begin
      state_cover.sample(state);
      if (update_ir) instruction_cover.sample(ir_shift);
    end
  end

endmodule

// TAP REGISTER ACCESS CAPTURES
module amb_cover_tap_access (
    input logic       tck,
    input logic       trst_n,
    input logic       capture,
    input logic [3:0] flags,              // ready, error, rejected, lost
    input logic       start,
    input logic       outstanding,
    input logic       tap_reset,
    input logic       core_reset
);

  covergroup amb_tap_capture_cg with function sample (
      bit ready, bit error, bit rejected, bit lost, bit not_ready
  );
    ready_cp: coverpoint ready {bins hit = {1'b1};}
    error_cp: coverpoint error {bins hit = {1'b1};}
    rejected_cp: coverpoint rejected {bins hit = {1'b1};}
    lost_cp: coverpoint lost {bins hit = {1'b1};}
    not_ready_cp: coverpoint not_ready {bins hit = {1'b1};}
  endgroup

  covergroup amb_tap_outstanding_cg with function sample (
      bit start_rejected, bit tap_reset_hit, bit core_reset_hit
  );
    start_rejected_cp: coverpoint start_rejected {bins hit = {1'b1};}
    tap_reset_cp: coverpoint tap_reset_hit {bins hit = {1'b1};}
    core_reset_cp: coverpoint core_reset_hit {bins hit = {1'b1};}
  endgroup

  amb_tap_capture_cg capture_cover = new;
  amb_tap_outstanding_cg outstanding_cover = new;

  logic start_rejected;
  logic tap_reset_hit;
  logic core_reset_hit;
  assign start_rejected = start && outstanding;
  assign tap_reset_hit  = tap_reset && outstanding;
  assign core_reset_hit = core_reset && outstanding;

  always @(posedge tck) begin
    if (trst_n) begin
      if (capture) begin
        capture_cover.sample(flags[0] && !flags[1], flags[0] && flags[1] && !flags[2], flags[2],
                             flags[3], flags == 4'b0000);
      end
      if (start_rejected || tap_reset_hit || core_reset_hit) begin
        outstanding_cover.sample(start_rejected, tap_reset_hit, core_reset_hit);
      end
    end
  end

endmodule

// SCHEDULER
module amb_cover_sched
  import amb_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input amb_gstate_e [MAX_GROUPS-1:0]                 group_state,
    input logic                                         scheduling,     // placing groups
    input logic        [MAX_GROUPS-1:0][  BUDGET_W-1:0] width,
    input logic        [  BUDGET_W-1:0]                 budget,
    input logic        [  BUDGET_W-1:0]                 budget_free,
    input logic                                         choose,         // a first-fit choice
    input logic        [GROUP_ID_W-1:0]                 fit_group,
    input logic                                         timeout,
    input logic        [ MAX_SLOTS-1:0]                 slot_stalled,   // running and stalled
    input logic        [ MAX_SLOTS-1:0][ TIMEOUT_W-1:0] slot_timeout,
    input logic                                         abort_cmd
);

  covergroup amb_group_end_cg with function sample (
      amb_gstate_e value
  );
    end_state_cp: coverpoint value {
      bins pass = {GSTATE_PASS};
      bins fail = {GSTATE_FAIL};
      bins timeout = {GSTATE_TIMEOUT};
      bins skipped = {GSTATE_SKIPPED};
      bins aborted = {GSTATE_ABORTED};
    }
  endgroup

  covergroup amb_sched_cg with function sample (
      bit past, bit wait_budget, bit expire, bit hold, bit abort_mix
  );
    first_fit_cp: coverpoint past {bins past_wider = {1'b1};}
    budget_wait_cp: coverpoint wait_budget {bins hit = {1'b1};}
    timeout_cp: coverpoint expire {bins hit = {1'b1};}
    stall_hold_cp: coverpoint hold {bins hit = {1'b1};}
    abort_cp: coverpoint abort_mix {bins pending_and_running = {1'b1};}
  endgroup

  amb_group_end_cg group_end_cover = new;
  amb_sched_cg sched_cover = new;
  amb_gstate_e [MAX_GROUPS-1:0] previous;

  logic past_wider;  // a pending group below the chosen one does not fit
  logic budget_wait;  // a pending group within the budget waits for running ones
  logic abort_both;
  logic running;
  logic stall_hold;  // a slot with a timeout stalls, so its timer holds

  always_comb begin
    past_wider = 1'b0;
    budget_wait = 1'b0;
    running = 1'b0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (choose && g < int'(fit_group) && group_state[g] == GSTATE_PENDING) past_wider = 1'b1;
      if (scheduling && group_state[g] == GSTATE_PENDING && width[g] <= budget
          && width[g] > budget_free) begin
        budget_wait = 1'b1;
      end
      if (group_state[g] == GSTATE_RUNNING) running = 1'b1;
    end
    stall_hold = 1'b0;
    for (int k = 0; k < MAX_SLOTS; k++) begin
      if (slot_stalled[k] && slot_timeout[k] != '0) stall_hold = 1'b1;
    end
    abort_both = 1'b0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (abort_cmd && running && group_state[g] == GSTATE_PENDING) abort_both = 1'b1;
    end
  end

  // A group end is its first cycle in an end state
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (group_state[g] != previous[g] && group_state[g] > GSTATE_RUNNING) begin
          group_end_cover.sample(group_state[g]);
        end
      end
      if (past_wider || budget_wait || timeout || stall_hold || abort_both) begin
        sched_cover.sample(past_wider, budget_wait, timeout, stall_hold, abort_both);
      end
    end
    previous <= group_state;
  end

endmodule

// ENGINE ELEMENTS AND OPERATIONS
module amb_cover_engine
  import amb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     switch_elem,   // the element below starts
    input amb_elem_t                elem,
    input logic                     pause,
    input logic      [ELEM_OPS-1:0] pol,           // effective polarity per operation
    input logic                     raw,
    input logic      [HAMMER_W-1:0] hammer_count,
    input logic      [ PAUSE_W-1:0] pause_cycles
);

  covergroup amb_order_cg with function sample (
      amb_amode_e amode, amb_order_e order, bit raw_mode
  );
    amode_cp: coverpoint amode {
      bins binary = {AMODE_BINARY};
      bins gray = {AMODE_GRAY};
      bins complement = {AMODE_COMPLEMENT};
      bins lfsr = {AMODE_LFSR};
      bins walking = {AMODE_WALKING};
    }
    // Either runs up; it has its own bin and stays out of the cross
    direction_cp: coverpoint order {bins up = {ORDER_UP}; bins down = {ORDER_DOWN};}
    order_cp: coverpoint order {bins either = {ORDER_EITHER};}
    mode_cp: coverpoint raw_mode {bins repaired = {1'b0}; bins raw = {1'b1};}
    order_cross: cross amode_cp, direction_cp, mode_cp;
  endgroup

  // Row-fast and column-fast matter to the binary and complement orders only
  covergroup amb_cursor_cg with function sample (
      int cursor
  );
    cursor_cp: coverpoint cursor {
      bins binary_row_fast = {0};
      bins binary_col_fast = {1};
      bins complement_row_fast = {2};
      bins complement_col_fast = {3};
    }
  endgroup

  covergroup amb_background_cg with function sample (
      amb_bg_e bg
  );
    background_cp: coverpoint bg {
      bins solid = {BG_SOLID};
      bins checkerboard = {BG_CHECKER};
      bins row_stripe = {BG_ROW_STRIPE};
      bins col_stripe = {BG_COL_STRIPE};
      bins pair_55aa = {BG_PAIR_55AA};
    }
  endgroup

  covergroup amb_operation_cg with function sample (
      amb_opkind_e kind, bit inverted
  );
    kind_cp: coverpoint kind {
      bins read = {OP_READ};
      bins write = {OP_WRITE};
      bins inv_write = {OP_INV_WRITE};
      bins hammer_read = {OP_HAMMER_READ};
      bins hammer_write = {OP_HAMMER_WRITE};
    }
    polarity_cp: coverpoint inverted {bins true_bg = {1'b0}; bins inverse_bg = {1'b1};}
    operation_cross: cross kind_cp, polarity_cp;
  endgroup

  covergroup amb_hammer_cg with function sample (
      int unsigned count
  );
    hammer_count_cp: coverpoint count {bins zero = {0}; bins one = {1}; bins more = {[2 : $]};}
  endgroup

  covergroup amb_pause_cg with function sample (
      int unsigned cycles
  );
    pause_cycles_cp: coverpoint cycles {bins zero = {0}; bins more = {[1 : $]};}
  endgroup

  amb_order_cg order_cover = new;
  amb_cursor_cg cursor_cover = new;
  amb_background_cg background_cover = new;
  amb_operation_cg operation_cover = new;
  amb_hammer_cg hammer_cover = new;
  amb_pause_cg pause_cover = new;
  logic hammered;

  always @(posedge clk) begin
    if (rst_n && switch_elem) begin
      if (pause) begin
        pause_cover.sample(int'(pause_cycles));
      end else begin
        order_cover.sample(elem.amode, elem.order, raw);
        if (elem.amode == AMODE_BINARY) cursor_cover.sample(int'(elem.col_fast));
        if (elem.amode == AMODE_COMPLEMENT) cursor_cover.sample(2 + int'(elem.col_fast));
        background_cover.sample(elem.bg);
        for (int k = 0; k < int'(ELEM_OPS); k++) begin
          if (k <= int'(elem.last_op)) operation_cover.sample(elem.ops[k].kind, pol[k]);
        end
        hammered = 1'b0;
        for (int k = 0; k < int'(ELEM_OPS); k++) begin
          if (k <= int'(elem.last_op) && (elem.ops[k].kind == OP_HAMMER_READ
              || elem.ops[k].kind == OP_HAMMER_WRITE)) begin
            hammered = 1'b1;
          end
        end
        if (hammered) hammer_cover.sample(int'(hammer_count));
      end
    end
  end

endmodule

// FAILURE FIFO FULL, DROPS AND WAITS
module amb_cover_fifo (
    input logic clk,
    input logic rst_n,
    input logic root_drop,   // production record dropped at the full FIFO
    input logic diag_wait,   // diagnostic record held at the full FIFO
    input logic local_drop,  // a collar's local queue dropped a record
    input logic pop_arrive   // a pop in the cycle a record is stored
);

  covergroup amb_fifo_cg with function sample (
      bit production, bit diagnostic, bit local_queue, bit both, bit pop
  );
    production_drop_cp: coverpoint production {bins hit = {1'b1};}
    diagnostic_wait_cp: coverpoint diagnostic {bins hit = {1'b1};}
    local_drop_cp: coverpoint local_queue {bins hit = {1'b1};}
    both_cp: coverpoint both {bins hit = {1'b1};}
    pop_arrive_cp: coverpoint pop {bins hit = {1'b1};}
  endgroup

  amb_fifo_cg fifo_cover = new;

  always @(posedge clk) begin
    if (rst_n && (root_drop || diag_wait || local_drop || pop_arrive)) begin
      fifo_cover.sample(root_drop, diag_wait, local_drop, diag_wait && (root_drop || local_drop),
                        pop_arrive);
    end
  end

endmodule

// ANALYSIS OUTCOMES
module amb_cover_bira
  import amb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input amb_bira_e         scheme,
    input logic              result_valid,
    input logic              repairable,
    input logic              overflow
);

  covergroup amb_analysis_cg with function sample (
      amb_bira_e kind, logic [1:0] outcome
  );
    scheme_cp: coverpoint kind {
      bins esp = {BIRA_ESP};
      bins rm = {BIRA_RM};
      bins word = {BIRA_WORD};
    }
    outcome_cp: coverpoint outcome {
      bins repairable = {2'd0};
      bins not_repairable = {2'd1};
      bins overflow = {2'd2};
    }
    analysis_cross: cross scheme_cp, outcome_cp;
  endgroup

  amb_analysis_cg analysis_cover = new;
  logic valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      if (result_valid && !valid_q) begin
        analysis_cover.sample(scheme, overflow ? 2'd2 : repairable ? 2'd0 : 2'd1);
      end
      valid_q <= result_valid;
    end
  end

endmodule

// FUSE LOAD OUTCOMES
module amb_cover_fuse
  import amb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          loading,
    input logic          load_end,
    input logic          blank,
    input logic          applied,
    input amb_fuse_err_e err
);

  covergroup amb_fuse_load_cg with function sample (
      int outcome
  );
    load_cp: coverpoint outcome {
      bins blank = {0};
      bins applied = {1};
      bins crc_error = {2};
      bins bad_header = {3};
      bins bad_count = {4};
      bins bad_order = {5};
      bins bad_record = {6};
      bins reset_mid_load = {7};
    }
  endgroup

  amb_fuse_load_cg fuse_cover = new;
  logic loading_q;

  always @(posedge clk) begin
    if (!rst_n && loading_q) fuse_cover.sample(7);
    if (rst_n && load_end) begin
      if (blank) fuse_cover.sample(0);
      else if (applied) fuse_cover.sample(1);
      else begin
        case (err)
          FUSE_ERR_CRC: fuse_cover.sample(2);
          FUSE_ERR_HEADER: fuse_cover.sample(3);
          FUSE_ERR_COUNT: fuse_cover.sample(4);
          FUSE_ERR_ORDER: fuse_cover.sample(5);
          FUSE_ERR_RECORD: fuse_cover.sample(6);
          default: ;
        endcase
      end
    end
    loading_q <= rst_n && loading;
  end

endmodule

// ONLINE OUTCOMES
module amb_cover_online_ctrl (
    input logic clk,
    input logic rst_n,
    input logic pass,     // a collar ended a pass
    input logic error,    // a collar's first error
    input logic stopped   // drain over after a stop
);

  covergroup amb_online_outcome_cg with function sample (
      bit passed, bit failed, bit halted
  );
    pass_cp: coverpoint passed {bins hit = {1'b1};}
    error_cp: coverpoint failed {bins hit = {1'b1};}
    stop_cp: coverpoint halted {bins hit = {1'b1};}
  endgroup

  amb_online_outcome_cg outcome_cover = new;

  always @(posedge clk) begin
    if (rst_n && (pass || error || stopped)) outcome_cover.sample(pass, error, stopped);
  end

endmodule

// ONLINE STEALS AND HELD WORD HITS
module amb_cover_online (
    input logic       clk,
    input logic       rst_n,
    input logic       steal,
    input logic [1:0] run,          // consecutive steal cycles, this one included
    input logic       waiting,      // a functional access waits
    input logic       wr_held_hit,
    input logic       rd_held_hit
);

  covergroup amb_steal_cg with function sample (
      logic [1:0] length, bit blocked
  );
    run_cp: coverpoint length {bins first = {2'd1}; bins second = {2'd2};}
    waiting_cp: coverpoint blocked {bins idle = {1'b0}; bins blocked = {1'b1};}
    run_waiting_cross: cross run_cp, waiting_cp;
  endgroup

  covergroup amb_held_cg with function sample (
      bit write_hit, bit read_hit
  );
    write_cp: coverpoint write_hit {bins merged = {1'b1};}
    read_cp: coverpoint read_hit {bins answered = {1'b1};}
  endgroup

  amb_steal_cg steal_cover = new;
  amb_held_cg held_cover = new;

  always @(posedge clk) begin
    if (rst_n && steal) steal_cover.sample(run, waiting);
    if (rst_n && (wr_held_hit || rd_held_hit)) held_cover.sample(wr_held_hit, rd_held_hit);
  end

endmodule

// FUNCTIONAL PORT
module amb_cover_port
  import amb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input amb_port_e       port,
    input logic      [1:0] read_lat,
    input logic            online,       // online test enabled
    input logic            rd_valid,
    input logic            wr_valid,
    input logic            rd_want,      // read presented to an open port
    input logic            wr_want,
    input logic            rd_go,
    input logic            wr_go,
    input logic            same_word,    // read and write addresses equal
    input logic            test_hold
);

  covergroup amb_port_wait_cg with function sample (
      bit write, int unsigned cycles
  );
    access_cp: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    wait_cp: coverpoint cycles {bins zero = {0}; bins one = {1}; bins two = {2};}
    wait_cross: cross access_cp, wait_cp;
  endgroup

  covergroup amb_port_read_cg with function sample (
      amb_port_e kind, logic [1:0] latency
  );
    port_cp: coverpoint kind {bins sp = {PORT_SP}; bins dual = {PORT_1R1W};}
    latency_cp: coverpoint latency {bins one = {2'd1}; bins two = {2'd2};}
    read_cross: cross port_cp, latency_cp;
  endgroup

  covergroup amb_port_event_cg with function sample (
      bit same_cycle_word, bit across_test
  );
    same_word_cp: coverpoint same_cycle_word {bins hit = {1'b1};}
    across_test_cp: coverpoint across_test {bins hit = {1'b1};}
  endgroup

  amb_port_wait_cg wait_cover = new;
  amb_port_read_cg read_cover = new;
  amb_port_event_cg event_cover = new;

  int unsigned rd_wait;
  int unsigned wr_wait;
  logic hold_q;
  logic rd_across;  // the read waited from before a test started
  logic wr_across;
  logic dual_same;

  assign dual_same = (port == PORT_1R1W) && rd_go && wr_go && same_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait <= 0;
      wr_wait <= 0;
      hold_q <= 1'b0;
      rd_across <= 1'b0;
      wr_across <= 1'b0;
    end else begin
      if (online && rd_go) wait_cover.sample(1'b0, rd_wait);
      if (online && wr_go) wait_cover.sample(1'b1, wr_wait);
      if (rd_go) read_cover.sample(port, read_lat);
      if (dual_same || (rd_go && rd_across) || (wr_go && wr_across)) begin
        event_cover.sample(dual_same, (rd_go && rd_across) || (wr_go && wr_across));
      end

      rd_wait <= (rd_want && !rd_go) ? rd_wait + 1 : 0;
      wr_wait <= (wr_want && !wr_go) ? wr_wait + 1 : 0;
      hold_q <= test_hold;
      if (rd_go || !rd_valid) rd_across <= 1'b0;
      else if (test_hold && !hold_q) rd_across <= 1'b1;
      if (wr_go || !wr_valid) wr_across <= 1'b0;
      else if (test_hold && !hold_q) wr_across <= 1'b1;
    end
  end

endmodule

// ECC READ FLAGS
module amb_cover_ecc_read (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic corrected,
    input logic uncorrectable
);

  // Both flags need two lanes that differ, which only collars with two or more lanes have.
  covergroup amb_ecc_read_cg with function sample (
      logic [1:0] flags
  );
    flags_cp: coverpoint flags {
      bins corrected = {2'b01};
      bins uncorrectable = {2'b10};
      bins both = {2'b11};
    }
  endgroup

  amb_ecc_read_cg read_cover = new;

  // Sampled on every read, a clean one falling in no bin. On a collar without ECC both flags are
  // constant 0, and a sample call that Verilator folds away leaves the group's counters
  // uninitialized, which then read as random counts.
  always @(posedge clk) begin
    if (rst_n && rd_valid) begin
      read_cover.sample({uncorrectable, corrected});
    end
  end

endmodule

// ECC RECORDS, CAPTURE, INJECTION AND THRESHOLD
module amb_cover_ecc (
    input logic clk,
    input logic rst_n,
    input logic error,       // a decoded read with an error reaches the records
    input logic online,      // from an online first read
    input logic ue,
    input logic held_valid,  // live record of the error's source, after a capture or start
    input logic held_ue,
    input logic capture,
    input logic armed,       // an ECC_INJECT write armed a position
    input logic taken,
    input logic ce_reached
);

  localparam logic [1:0] RecFill = 2'd0;
  localparam logic [1:0] RecOverwrite = 2'd1;
  localparam logic [1:0] RecOverflow = 2'd2;

  covergroup amb_ecc_record_cg with function sample (
      bit is_ue, bit is_online, logic [1:0] outcome
  );
    class_cp: coverpoint is_ue {bins corrected = {1'b0}; bins uncorrectable = {1'b1};}
    source_cp: coverpoint is_online {bins functional = {1'b0}; bins online = {1'b1};}
    outcome_cp: coverpoint outcome {
      bins fill = {RecFill};
      bins overwrite = {RecOverwrite};
      bins overflow = {RecOverflow};
    }
    record_cross: cross class_cp, source_cp;
  endgroup

  covergroup amb_ecc_capture_cg with function sample (
      bit with_error
  );
    capture_cp: coverpoint with_error {bins quiet = {1'b0}; bins with_error = {1'b1};}
  endgroup

  covergroup amb_ecc_inject_cg with function sample (
      bit is_taken
  );
    inject_cp: coverpoint is_taken {bins armed = {1'b0}; bins taken = {1'b1};}
  endgroup

  covergroup amb_ecc_threshold_cg with function sample (
      bit reached
  );
    threshold_cp: coverpoint reached {bins reached = {1'b1};}
  endgroup

  amb_ecc_record_cg record_cover = new;
  amb_ecc_capture_cg capture_cover = new;
  amb_ecc_inject_cg inject_cover = new;
  amb_ecc_threshold_cg threshold_cover = new;

  logic [1:0] outcome;

  assign outcome = !held_valid ? RecFill : (ue && !held_ue) ? RecOverwrite : RecOverflow;

  always @(posedge clk) begin
    if (rst_n) begin
      if (error) record_cover.sample(ue, online, outcome);
      if (capture) capture_cover.sample(error);
      if (armed) inject_cover.sample(1'b0);
      if (taken) inject_cover.sample(1'b1);
      if (ce_reached) threshold_cover.sample(1'b1);
    end
  end

endmodule

// SCRUB MODE, WRITE-BACKS AND DEMAND QUEUE
module amb_cover_scrub (
    input logic clk,
    input logic rst_n,
    input logic whole,          // whole-word shape
    input logic start,          // online enable rise
    input logic scrub,          // scrub mode selected
    input logic read_ret,       // scrub read data at the save register
    input logic corrected,      // some lane of it corrected
    input logic uncorrectable,
    input logic kept,           // a corrected lane not written since the read
    input logic written,        // a lane written since the read
    input logic wb_go,
    input logic wb_pending,
    input logic wb_emptied,     // no write-back lane left after this cycle's functional write
    input logic take,           // corrected response in scrub mode
    input logic queued,         // its address already in the queue
    input logic scrubbing,      // its address is the word being scrubbed
    input logic full,
    input logic choose,
    input logic demand_ready,   // an address queued or arriving for the choice
    input logic last_demand     // the previous word came from the queue
);

  localparam logic [2:0] WbWritten = 3'd0;
  localparam logic [2:0] WbDropped = 3'd1;
  localparam logic [2:0] WbNone = 3'd2;
  localparam logic [2:0] WbRefusedUe = 3'd3;
  localparam logic [2:0] WbRefusedWrite = 3'd4;
  localparam logic [2:0] WbPending = 3'd7;

  localparam logic [1:0] DemandInserted = 2'd0;
  localparam logic [1:0] DemandQueued = 2'd1;
  localparam logic [1:0] DemandScrubbing = 2'd2;
  localparam logic [1:0] DemandDropped = 2'd3;

  covergroup amb_scrub_start_cg with function sample (
      bit is_scrub
  );
    mode_cp: coverpoint is_scrub {bins transparent = {1'b0}; bins scrub = {1'b1};}
  endgroup

  covergroup amb_scrub_wb_cg with function sample (
      logic [2:0] kind
  );
    kind_cp: coverpoint kind {
      bins written = {WbWritten};
      bins dropped = {WbDropped};
      bins none = {WbNone};
      bins refused_ue = {WbRefusedUe};
      bins refused_write = {WbRefusedWrite};
    }
  endgroup

  covergroup amb_scrub_demand_cg with function sample (
      logic [1:0] outcome
  );
    outcome_cp: coverpoint outcome {
      bins inserted = {DemandInserted};
      bins queued = {DemandQueued};
      bins scrubbing = {DemandScrubbing};
      bins dropped = {DemandDropped};
    }
  endgroup

  covergroup amb_scrub_choice_cg with function sample (
      bit after_demand
  );
    choice_cp: coverpoint after_demand {
      bins demand_after_patrol = {1'b0};
      bins patrol_after_demand = {1'b1};
    }
  endgroup

  amb_scrub_start_cg start_cover = new;
  amb_scrub_wb_cg wb_cover = new;
  amb_scrub_demand_cg demand_cover = new;
  amb_scrub_choice_cg choice_cover = new;

  // How a word scrub that reached its write-back decision ended, or WbPending while it waits
  logic [2:0] wb_kind;
  logic [1:0] demand_outcome;

  always_comb begin
    wb_kind = WbPending;
    if (wb_go) begin
      wb_kind = WbWritten;
    end else if (read_ret) begin
      if (!corrected) wb_kind = WbNone;
      else if (whole && uncorrectable) wb_kind = WbRefusedUe;
      else if (whole && written) wb_kind = WbRefusedWrite;
      else if (!whole && !kept) wb_kind = WbDropped;
    end else if (wb_pending && wb_emptied) begin
      wb_kind = whole ? WbRefusedWrite : WbDropped;
    end
  end

  assign demand_outcome = queued ? DemandQueued : scrubbing ? DemandScrubbing :
      full ? DemandDropped : DemandInserted;

  // A choice with an address queued takes the head after a patrol word, else the patrol.
  always @(posedge clk) begin
    if (rst_n) begin
      if (start) start_cover.sample(scrub);
      if (wb_kind != WbPending) wb_cover.sample(wb_kind);
      if (take) demand_cover.sample(demand_outcome);
      if (choose && demand_ready) choice_cover.sample(last_demand);
    end
  end

endmodule

// BINDINGS
bind amb_apb_regs amb_cover_access u_cover_access (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_decode((access_state == ACCESS_DECODE) && !width_wait && access_write
        && (region == REGION_CMD) && (command != CMD_NONE) && (int'(command) <= 9)),
    .from_tap(access_from_tap),
    .command(command),
    .rejected(command_rejected),
    .apb_collision(apb_collision),
    .apb_arrive(u_access.apb_pending && !penable && pwrite && (paddr[APB_ADDR_W-1:2] == REG_CMD[15:2])),
    .tap_command(u_access.tap_pending && tap_write && (tap_addr[APB_ADDR_W-1:2] == REG_CMD[15:2])),
    .pop_perform(perform && (region == REGION_FIFO_POP))
);

bind amb_status amb_cover_status u_cover_status (
    .clk(clk),
    .rst_n(rst_n),
    .int_set(int_set),
    .int_clear(int_clear),
    .int_status(int_status),
    .err_set(err_set | err_event),
    .err_clear(err_clear),
    .err_status(err_status)
);

bind amb_tap amb_cover_tap u_cover_tap (
    .tck(tck),
    .trst_n(trst_n),
    .state(state),
    .update_ir(state == TAP_UPDATE_IR),
    .ir_shift(ir_shift)
);

bind amb_tap_bridge amb_cover_tap_access u_cover_tap_access (
    .tck(tck),
    .trst_n(trst_n),
    .capture(access_capture && !tap_reset),
    .flags(access_capture_value[3:0]),
    .start(start && !tap_reset),
    .outstanding(outstanding),
    .tap_reset(tap_reset),
    .core_reset(!tck_core_rst_n)
);

bind amb_sched_start amb_cover_sched u_cover_sched (
    .clk(clk),
    .rst_n(rst_n),
    .group_state(group_state),
    .scheduling(sched_phase),
    .width(group_width),
    .budget(budget),
    .budget_free(budget_free_q),
    .choose(choose_now),
    .fit_group(fit_group),
    .timeout(|expire),
    .slot_stalled(slot_busy_q & seq_running & seq_stalled),
    .slot_timeout(slot_timeout_q),
    .abort_cmd(cmd_abort && sched_phase)
);

bind amb_collar_engine amb_cover_engine u_cover_engine (
    .clk(clk),
    .rst_n(rst_n),
    .switch_elem(switch_elem),
    .elem(next_q.elem),
    .pause(next_q.pause),
    .pol(next_q.pol),
    .raw(raw_q),
    .hammer_count(param.hammer_count),
    .pause_cycles(param.pause_cycles)
);

bind amb_fail_fifo amb_cover_fifo u_cover_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .root_drop(root_drop),
    .diag_wait(link_valid[0] && link_data[0].diag && full && !fifo_clear),
    .local_drop(|local_drop),
    .pop_arrive(pop_taken && root_store)
);

bind amb_bira amb_cover_bira u_cover_bira (
    .clk(clk),
    .rst_n(rst_n),
    .scheme(SHAPE.bira),
    .result_valid(result_valid),
    .repairable(repairable),
    .overflow(overflow)
);

bind amb_repair_ctrl amb_cover_fuse u_cover_fuse (
    .clk(clk),
    .rst_n(rst_n),
    .loading(op_q == OP_LOAD),
    .load_end(load_end),
    .blank(load_blank),
    .applied(!load_blank && (load_err == FUSE_ERR_NONE)),
    .err(load_err)
);

bind amb_online amb_cover_online_ctrl u_cover_online_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .pass((state_q != ST_IDLE) && ((collar_pass & mask_q) != '0)),
    .error((state_q != ST_IDLE) && (err_rise != '0)),
    .stopped((state_q == ST_DRAIN) && released)
);

bind amb_transparent amb_cover_online u_cover_online (
    .clk(clk),
    .rst_n(rst_n),
    .steal(steal_q),
    .run(burst_d),
    .waiting(waiting),
    .wr_held_hit(wr_held_hit),
    .rd_held_hit(rd_held_hit)
);

bind amb_collar_port amb_cover_port u_cover_port (
    .clk(clk),
    .rst_n(rst_n),
    .port(SHAPE.port),
    .read_lat(SHAPE.read_lat),
    .online(online.enable),
    .rd_valid(func_req.rd_valid),
    .wr_valid(func_req.wr_valid),
    .rd_want(rd_want),
    .wr_want(wr_want),
    .rd_go(func_rd_go),
    .wr_go(func_wr_go),
    .same_word(func_req.rd_addr == func_req.wr_addr),
    .test_hold(test_hold)
);

bind amb_collar_port amb_cover_ecc_read u_cover_ecc_read (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(func_rsp.rd_valid),
    .corrected(func_rsp.rd_corrected),
    .uncorrectable(func_rsp.rd_uncorrectable)
);

bind amb_ecc_report amb_cover_ecc u_cover_ecc (
    .clk(clk),
    .rst_n(rst_n),
    .error(ecc_event.valid),
    .online(ecc_event.online),
    .ue(ecc_event.ue),
    .held_valid(ecc_event.online ? online_rec_base.valid : func_rec_base.valid),
    .held_ue(ecc_event.online ? online_rec_base.ue : func_rec_base.ue),
    .capture(capture),
    .armed(arm_set),
    .taken(inject_taken),
    .ce_reached(ce_reached)
);

bind amb_scrub amb_cover_scrub u_cover_scrub (
    .clk(clk),
    .rst_n(rst_n),
    .whole(Whole),
    .start(start),
    .scrub(active),
    .read_ret(read_ret),
    .corrected(ret_ce != '0),
    .uncorrectable(ret_ue != '0),
    .kept((ret_ce & ~written_d) != '0),
    .written(written_d != '0),
    .wb_go(wb_go),
    .wb_pending(wb_pending),
    .wb_emptied(wb_left == '0),
    .take(take),
    .queued(match != '0),
    .scrubbing(scrubbing && (rsp_addr == word_addr)),
    .full(valid_q[Entries-1]),
    .choose(choose),
    .demand_ready(head_kept || head_new),
    .last_demand(demand_q)
);
