// Unit testbench of the TAP, the access network, the TCK-to-core bridge and the APB register file.
`timescale 1ps / 1ps

// The reference model's network and TAP classes, without the rest of the model
package tb_access_net_pkg;
  import amb_pkg::*;
  `include "amb_network_model.svh"
endpackage

module tb_access
  import amb_pkg::*;
  import tb_access_net_pkg::*;
#(
    parameter int unsigned BUILD = 0
);

  localparam amb_cfg_t CFG = amb_build(BUILD);
  localparam int unsigned NumCollars = int'(CFG.num_collars);
  localparam int unsigned NumGroups = int'(CFG.num_groups);
  localparam time ClkHalf = 1111;  // 450 MHz
  localparam time TckHalf = 10000;  // 50 MHz
  localparam logic [31:0] IdValue = 32'h414D_4201;
`ifdef AMB_ACCESS_NETWORK
  localparam string Cases = "network";
`else
  localparam string Cases = "register";
`endif

  // Register offsets and fields from the register map
  localparam logic [15:0] RegGroupCfg1 = REG_GROUP_CFG + 16'd8;
  localparam logic [15:0] RegUnmapped = 16'h001C;

  // Capture bits of the register access data register
  localparam int unsigned CapReady = 0;
  localparam int unsigned CapError = 1;
  localparam int unsigned CapRejected = 2;
  localparam int unsigned CapLost = 3;
  localparam int unsigned CapRdata = 26;

  // Access network
  localparam int unsigned NumBanks = net_banks(NumCollars);
  localparam int unsigned ScanMax = 1024;

  // DUT PINS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic core_rst_n;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Internal links
  logic tap_reset;
  logic dr_capture;
  logic dr_shift;
  logic dr_update;
  logic network_tdo;
  logic access_capture;
  logic access_start;
  logic access_key_error;
  logic [NET_ACCESS_W-1:0] access_shift;
  logic [NET_ACCESS_W-1:0] access_capture_value;
  logic [NET_STATUS_W-1:0] status_capture_value;
  logic [NET_STATUS_W-1:0] status_word;
  logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result;
  logic [NET_ROOT_SIBS+NET_MAX_BANKS+MAX_COLLARS-1:0] sib_open;
  logic tap_req;
  logic tap_write;
  logic [15:0] tap_addr;
  logic [31:0] tap_wdata;
  logic tap_done;
  logic [31:0] tap_rdata;
  logic tap_error;

  // Scheduler, FIFO and collar side
  amb_run_cfg_t run_cfg;
  logic cmd_run;
  logic cmd_abort;
  logic cmd_keyon;
  logic [USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base;
  logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] prog_last;
  logic prog_wr_en;
  logic [STORE_IDX_W-1:0] prog_wr_idx;
  logic prog_wr_hi;
  logic [31:0] prog_wr_data;
  logic [STORE_IDX_W-1:0] prog_rd_idx;
  logic [31:0] prog_rd_lo;
  logic [31:0] prog_rd_hi;
  logic sched_busy;
  logic run_start;
  logic keyon_start;
  amb_gstate_e [MAX_GROUPS-1:0] group_state;
  logic [MAX_GROUPS-1:0][31:0] group_cycles;
  logic run_done;
  logic run_pass;
  logic [MAX_COLLARS-1:0] collar_done;
  logic [MAX_COLLARS-1:0] collar_fail;
  logic keyon_active = 1'b0;
  logic keyon_done = 1'b0;
  logic keyon_pass = 1'b0;
  logic [31:0] run_cycles;
  logic [31:0] keyon_cycles = 32'h0000_4321;
  logic evt_timeout = 1'b0;
  logic evt_over_budget = 1'b0;
  amb_fail_t fifo_head;
  logic fifo_head_valid;
  logic [7:0] fifo_count;
  logic [31:0] fifo_overflow = 32'd3;
  logic evt_overflow = 1'b0;
  logic fifo_pop;
  logic fifo_clear;
  logic coll_rd_req;
  logic [COLLAR_ID_W-1:0] coll_rd_collar;
  logic [COLLAR_REG_W-1:0] coll_rd_addr;
  logic coll_rd_ack;
  logic [31:0] coll_rd_data;
  logic [MAX_GROUPS-1:0][BUDGET_W-1:0] group_width;
  logic group_width_busy;

  // Repair controller and online controller side
  logic [MAX_COLLARS-1:0] collar_repair_needed = analysis_pattern(0);
  logic [MAX_COLLARS-1:0] collar_not_repairable = analysis_pattern(1);
  logic cmd_repair_apply;
  logic cmd_fuse_program;
  logic cmd_fuse_load;
  amb_fuse_state_e fuse_state;
  logic fuse_busy;
  amb_fuse_err_e fuse_err = FUSE_ERR_NONE;
  logic [FUSE_ENTRY_W-1:0] fuse_records = '0;
  logic fuse_programmed = 1'b0;
  logic [31:0] fuse_cycles = 32'd0;
  logic evt_fuse_err = 1'b0;
  logic fuse_verify_valid = 1'b0;
  logic [FUSE_ADDR_W-1:0] fuse_verify_addr = '0;
  logic cmd_online_start;
  logic cmd_online_stop;
  logic [15:0] online_rate;
  logic [7:0] online_threshold;
  logic online_scrub;
  logic [MAX_COLLARS-1:0] online_mask;
  logic online_active;
  logic online_error = 1'b0;
  logic [COLLAR_ID_W-1:0] online_first_collar = '0;
  logic [15:0] online_passes = '0;
  logic evt_online_err = 1'b0;

  // ECC side
  logic [ECC_COUNT_W-1:0] ecc_ce_threshold;
  logic [MAX_COLLARS-1:0] ecc_capture;
  logic [MAX_COLLARS-1:0] ecc_inject_arm;
  amb_ecc_inject_t ecc_inject;
  logic [MAX_COLLARS-1:0] ecc_valid = '0;
  logic evt_ecc_ue = 1'b0;
  logic evt_ecc_ce = 1'b0;

  int errors = 0;
  int checks = 0;

  // Analysis results of the collars: repair needed on c mod 4 = 0 or 2, not repairable on 1
  function automatic logic [MAX_COLLARS-1:0] analysis_pattern(input int kind);
    logic [MAX_COLLARS-1:0] v;
    for (int c = 0; c < int'(MAX_COLLARS); c++) begin
      v[c] = (c < int'(NumCollars)) && ((kind == 0) ? (c % 2 == 0) : (c % 4 == 1));
    end
    return v;
  endfunction

  function automatic logic [MAX_COLLARS-1:0] build_collars();
    logic [MAX_COLLARS-1:0] v;
    for (int c = 0; c < int'(MAX_COLLARS); c++) v[c] = c < int'(NumCollars);
    return v;
  endfunction

  // CLOCK AND RESETS
  always #(ClkHalf) clk = ~clk;

  // Both resets fall at 1 ps, so that run.sh can start every flop from a random value. The core
  // reset reaches the units through a synchronizer, as in the hub, whose output can start low
  // without a falling edge.
  initial begin
    #1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  amb_rst_sync u_core_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // DUT
  amb_tap #(
      .IDCODE(CFG.idcode)
  ) u_tap (
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .tap_reset  (tap_reset),
      .dr_capture (dr_capture),
      .dr_shift   (dr_shift),
      .dr_update  (dr_update),
      .network_tdo(network_tdo)
  );

  amb_tap_network #(
      .NUM_COLLARS(NumCollars)
  ) u_network (
      .tck                 (tck),
      .trst_n              (trst_n),
      .tap_reset           (tap_reset),
      .dr_capture          (dr_capture),
      .dr_shift            (dr_shift),
      .dr_update           (dr_update),
      .tdi                 (tdi),
      .tdo                 (network_tdo),
      .access_capture      (access_capture),
      .access_start        (access_start),
      .access_key_error    (access_key_error),
      .access_shift        (access_shift),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value),
      .collar_result       (collar_result),
      .sib_open            (sib_open)
  );

  always_comb begin
    for (int c = 0; c < int'(MAX_COLLARS); c++) begin
      collar_result[c] = {
        collar_not_repairable[c], collar_repair_needed[c], collar_fail[c], collar_done[c]
      };
    end
  end

  amb_tap_bridge u_bridge (
      .tck                 (tck),
      .trst_n              (trst_n),
      .tap_reset           (tap_reset),
      .access_capture      (access_capture),
      .access_start        (access_start),
      .access_key_error    (access_key_error),
      .access_shift        (access_shift),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value),
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .tap_req             (tap_req),
      .tap_write           (tap_write),
      .tap_addr            (tap_addr),
      .tap_wdata           (tap_wdata),
      .tap_done            (tap_done),
      .tap_rdata           (tap_rdata),
      .tap_error           (tap_error),
      .status_word         (status_word)
  );

  amb_apb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq),
      .tap_req              (tap_req),
      .tap_write            (tap_write),
      .tap_addr             (tap_addr),
      .tap_wdata            (tap_wdata),
      .tap_done             (tap_done),
      .tap_rdata            (tap_rdata),
      .tap_error            (tap_error),
      .status_word          (status_word),
      .run_cfg              (run_cfg),
      .cmd_run              (cmd_run),
      .cmd_abort            (cmd_abort),
      .cmd_keyon            (cmd_keyon),
      .prog_base            (prog_base),
      .prog_last            (prog_last),
      .prog_wr_en           (prog_wr_en),
      .prog_wr_idx          (prog_wr_idx),
      .prog_wr_hi           (prog_wr_hi),
      .prog_wr_data         (prog_wr_data),
      .prog_rd_idx          (prog_rd_idx),
      .prog_rd_lo           (prog_rd_lo),
      .prog_rd_hi           (prog_rd_hi),
      .sched_busy           (sched_busy),
      .run_start            (run_start),
      .keyon_start          (keyon_start),
      .group_state          (group_state),
      .group_cycles         (group_cycles),
      .run_done             (run_done),
      .run_pass             (run_pass),
      .collar_done          (collar_done),
      .collar_fail          (collar_fail),
      .keyon_active         (keyon_active),
      .keyon_done           (keyon_done),
      .keyon_pass           (keyon_pass),
      .run_cycles           (run_cycles),
      .keyon_cycles         (keyon_cycles),
      .evt_timeout          (evt_timeout),
      .evt_over_budget      (evt_over_budget),
      .group_width          (group_width),
      .group_width_busy     (group_width_busy),
      .fifo_head            (fifo_head),
      .fifo_head_valid      (fifo_head_valid),
      .fifo_count           (fifo_count),
      .fifo_overflow        (fifo_overflow),
      .evt_overflow         (evt_overflow),
      .fifo_pop             (fifo_pop),
      .fifo_clear           (fifo_clear),
      .coll_rd_req          (coll_rd_req),
      .coll_rd_collar       (coll_rd_collar),
      .coll_rd_addr         (coll_rd_addr),
      .coll_rd_ack          (coll_rd_ack),
      .coll_rd_data         (coll_rd_data),
      .collar_repair_needed (collar_repair_needed),
      .collar_not_repairable(collar_not_repairable),
      .cmd_repair_apply     (cmd_repair_apply),
      .cmd_fuse_program     (cmd_fuse_program),
      .cmd_fuse_load        (cmd_fuse_load),
      .fuse_state           (fuse_state),
      .fuse_busy            (fuse_busy),
      .fuse_err             (fuse_err),
      .fuse_records         (fuse_records),
      .fuse_programmed      (fuse_programmed),
      .fuse_cycles          (fuse_cycles),
      .evt_fuse_err         (evt_fuse_err),
      .fuse_verify_valid    (fuse_verify_valid),
      .fuse_verify_addr     (fuse_verify_addr),
      .cmd_online_start     (cmd_online_start),
      .cmd_online_stop      (cmd_online_stop),
      .online_rate          (online_rate),
      .online_threshold     (online_threshold),
      .online_scrub         (online_scrub),
      .online_mask          (online_mask),
      .online_active        (online_active),
      .online_error         (online_error),
      .online_first_collar  (online_first_collar),
      .online_passes        (online_passes),
      .evt_online_err       (evt_online_err),
      .ecc_ce_threshold     (ecc_ce_threshold),
      .ecc_capture          (ecc_capture),
      .ecc_inject_arm       (ecc_inject_arm),
      .ecc_inject           (ecc_inject),
      .ecc_valid            (ecc_valid),
      .evt_ecc_ue           (evt_ecc_ue),
      .evt_ecc_ce           (evt_ecc_ce)
  );

  // SCHEDULER STUB
  int run_length = 40;
  logic stub_pass = 1'b1;
  int busy_left;
  int runs_seen = 0;
  int aborts_seen = 0;
  int keyons_seen = 0;
  amb_run_cfg_t cfg_at_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_busy <= 1'b0;
      run_done   <= 1'b0;
      run_pass   <= 1'b0;
      busy_left  <= 0;
      run_cycles <= '0;
    end else begin
      run_done <= 1'b0;
      if (cmd_run || cmd_keyon) begin
        if (cmd_run) begin
          runs_seen++;
          cfg_at_run = run_cfg;
        end
        if (cmd_keyon) keyons_seen++;
        sched_busy <= 1'b1;
        busy_left  <= run_length;
      end else if (cmd_abort) begin
        aborts_seen++;
        if (sched_busy) begin
          sched_busy <= 1'b0;
          run_done   <= 1'b1;
          run_pass   <= 1'b0;
        end
      end else if (sched_busy) begin
        run_cycles <= run_cycles + 1;
        if (busy_left == 0) begin
          sched_busy <= 1'b0;
          run_done   <= 1'b1;
          run_pass   <= stub_pass;
        end else begin
          busy_left <= busy_left - 1;
        end
      end
    end
  end

  // The scheduler starts in the cycle of the command pulse, which the command path gives only
  // while it is idle
  assign run_start   = cmd_run || cmd_keyon;
  assign keyon_start = cmd_keyon;

  always_comb begin
    for (int g = 0; g < int'(MAX_GROUPS); g++) begin
      group_state[g]  = (g % 2 == 0) ? GSTATE_PASS : GSTATE_FAIL;
      group_cycles[g] = 32'h100 + 32'(g);
    end
    for (int c = 0; c < int'(MAX_COLLARS); c++) begin
      collar_done[c] = 1'b1;
      collar_fail[c] = c % 3 == 1;
    end
  end

  // Group widths as the scheduler sums them: partial for width_delay cycles after a start
  int   width_delay = 8;
  int   width_left;
  logic width_summing;
  logic width_for_keyon;

  function automatic logic [MAX_GROUPS-1:0][BUDGET_W-1:0] widths_of(input logic use_cfg,
                                                                    input amb_run_cfg_t cfg);
    logic [MAX_GROUPS-1:0][BUDGET_W-1:0] w;
    for (int g = 0; g < int'(MAX_GROUPS); g++) w[g] = expected_width(g, use_cfg, cfg);
    return w;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_width <= widths_of(1'b0, run_cfg);
      width_summing <= 1'b0;
      width_for_keyon <= 1'b0;
      width_left <= 0;
    end else if (cmd_run || cmd_keyon) begin
      group_width <= '0;
      width_summing <= 1'b1;
      width_for_keyon <= cmd_keyon;
      width_left <= width_delay;
    end else if (width_summing) begin
      if (width_left == 0) begin
        group_width   <= widths_of(!width_for_keyon, run_cfg);
        width_summing <= 1'b0;
      end else begin
        width_left <= width_left - 1;
      end
    end
  end

  assign group_width_busy = cmd_run || cmd_keyon || width_summing;

  // REPAIR CONTROLLER STUB
  // A power-up load follows every core reset. Accepted commands keep the controller busy for
  // fuse_op_length cycles, a load with the state at LOADING.
  int powerup_length = 12;
  int fuse_op_length = 30;
  int fuse_left;
  int applies_seen = 0;
  int programs_seen = 0;
  int loads_seen = 0;
  amb_fuse_state_e load_result = FUSE_BLANK;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fuse_state <= FUSE_LOADING;
      fuse_busy  <= 1'b1;
      fuse_left  <= powerup_length;
    end else begin
      if (cmd_repair_apply || cmd_fuse_program || cmd_fuse_load) begin
        if (fuse_busy) begin
          $display("%0t ERROR repair command while the controller is busy", $time);
          errors++;
`ifdef AMB_FAIL_FAST
          $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
        end
        if (cmd_repair_apply) applies_seen++;
        if (cmd_fuse_program) programs_seen++;
        if (cmd_fuse_load) begin
          loads_seen++;
          fuse_state <= FUSE_LOADING;
        end
        fuse_busy <= 1'b1;
        fuse_left <= fuse_op_length;
      end else if (fuse_busy) begin
        if (fuse_left == 0) begin
          fuse_busy <= 1'b0;
          if (fuse_state == FUSE_LOADING) fuse_state <= load_result;
        end else begin
          fuse_left <= fuse_left - 1;
        end
      end
    end
  end

  // ONLINE CONTROLLER STUB
  // Enabled from a start until online_release cycles after a stop, as collars finish their word.
  int online_release = 20;
  int online_left;
  int starts_seen = 0;
  int stops_seen = 0;
  logic online_stopping;
  logic [15:0] rate_at_start;
  logic [7:0] threshold_at_start;
  logic scrub_at_start;
  logic [MAX_COLLARS-1:0] mask_at_start;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      online_active <= 1'b0;
      online_stopping <= 1'b0;
      online_left <= 0;
    end else begin
      if (cmd_online_start) begin
        starts_seen++;
        rate_at_start = online_rate;
        threshold_at_start = online_threshold;
        scrub_at_start = online_scrub;
        mask_at_start = online_mask;
        online_active   <= 1'b1;
        online_stopping <= 1'b0;
      end
      if (cmd_online_stop) begin
        stops_seen++;
        online_stopping <= 1'b1;
        online_left <= online_release;
      end else if (online_stopping) begin
        if (online_left == 0) begin
          online_active   <= 1'b0;
          online_stopping <= 1'b0;
        end else begin
          online_left <= online_left - 1;
        end
      end
    end
  end

  // PROGRAM STORE STUB
  logic [STORE_ELEMS-1:0][31:0] store_lo;
  logic [STORE_ELEMS-1:0][31:0] store_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < int'(STORE_ELEMS); e++) begin
        store_lo[e] <= 32'hA000_0000 | 32'(e);
        store_hi[e] <= 32'h0000_0100 | 32'(e);
      end
    end else if (prog_wr_en) begin
      if (prog_wr_hi) store_hi[prog_wr_idx] <= prog_wr_data;
      else store_lo[prog_wr_idx] <= prog_wr_data;
    end
  end

  assign prog_rd_lo = store_lo[prog_rd_idx];
  assign prog_rd_hi = store_hi[prog_rd_idx];

  // FAILURE FIFO STUB
  amb_fail_t fifo_queue[$];
  int pops_seen = 0;
  int clears_seen = 0;

  // The FIFO ignores the register file's outputs while in reset, as the hub's does
  always @(posedge clk) begin
    if (core_rst_n && fifo_pop) begin
      pops_seen++;
      if (fifo_queue.size() > 0) void'(fifo_queue.pop_front());
    end
    if (core_rst_n && fifo_clear) begin
      clears_seen++;
      fifo_queue.delete();
    end
  end

  always_comb begin
    fifo_head_valid = fifo_queue.size() > 0;
    fifo_head = fifo_head_valid ? fifo_queue[0] : make_record(9);
    fifo_count = 8'(fifo_queue.size());
  end

  // COLLAR WINDOW STUB
  int collar_delay = 12;
  int collar_requests = 0;
  int collar_wait;
  logic collar_busy;
  logic [COLLAR_ID_W-1:0] collar_id;
  logic [COLLAR_REG_W-1:0] collar_reg;

  function automatic logic [31:0] collar_value(input int collar, input int index);
    return 32'hC000_005A | (32'(collar) << 16) | (32'(index) << 8);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collar_busy <= 1'b0;
      coll_rd_ack <= 1'b0;
      coll_rd_data <= '0;
      collar_wait <= 0;
      collar_id <= '0;
      collar_reg <= '0;
    end else begin
      coll_rd_ack <= 1'b0;
      if (coll_rd_req) begin
        collar_requests++;
        collar_busy <= 1'b1;
        collar_wait <= collar_delay;
        collar_id   <= coll_rd_collar;
        collar_reg  <= coll_rd_addr;
      end else if (collar_busy) begin
        if (collar_wait == 0) begin
          collar_busy  <= 1'b0;
          coll_rd_ack  <= 1'b1;
          coll_rd_data <= collar_value(int'(collar_id), int'(collar_reg));
        end else begin
          collar_wait <= collar_wait - 1;
        end
      end
    end
  end

  // ECC COMMAND MONITOR
  // Cycles count rising edges. Every capture and arm pulse of the register file is logged with
  // its cycle, sampled at the falling edge.
  typedef struct packed {
    logic inject;
    logic [MAX_COLLARS-1:0] collars;
    amb_ecc_inject_t value;
    longint cycle;
  } ecc_pulse_t;

  longint cycle_count = 0;
  longint last_access_cycle = 0;
  longint threshold_change_cycle = 0;
  longint last_ecc_cycle = -100;
  longint last_window_cycle = -100;
  int ecc_window_gap_errors = 0;
  logic [ECC_COUNT_W-1:0] threshold_before = '0;
  ecc_pulse_t ecc_pulses[$];

  always @(posedge clk) cycle_count++;

  always @(negedge clk) begin
    if (core_rst_n) begin
      if (ecc_capture != '0) ecc_pulses.push_back('{1'b0, ecc_capture, ecc_inject, cycle_count});
      if (ecc_inject_arm != '0)
        ecc_pulses.push_back('{1'b1, ecc_inject_arm, ecc_inject, cycle_count});
      if ((ecc_capture != '0) || (ecc_inject_arm != '0)) last_ecc_cycle = cycle_count;
      // The hub sends a window read one cycle after the request, so a request in the cycle
      // after a capture would leave with it.
      if (coll_rd_req) begin
        last_window_cycle = cycle_count;
        if (cycle_count - last_ecc_cycle < 2) ecc_window_gap_errors++;
      end
      if (ecc_ce_threshold !== threshold_before) threshold_change_cycle = cycle_count;
      threshold_before = ecc_ce_threshold;
    end
  end

  // TAP ACCESS MONITOR
  // Every access the bridge hands to the register file, with its payload
  typedef struct packed {
    logic write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } tap_access_t;

  tap_access_t tap_started[$];
  logic tap_req_before = 1'b0;

  always @(negedge clk) begin
    if (core_rst_n && tap_req && !tap_req_before)
      tap_started.push_back(tap_access_t'({tap_write, tap_addr, tap_wdata}));
    tap_req_before = core_rst_n && tap_req;
  end

  // CHECKING
  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
`ifdef AMB_FAIL_FAST
      $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
    end
  endtask

  task automatic check_value(input logic [31:0] seen, input logic [31:0] expected,
                             input string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("%0t ERROR %s: seen %h expected %h", $time, what, seen, expected);
`ifdef AMB_FAIL_FAST
      $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
    end
  endtask

  // APB MASTER
  int last_waits;

  task automatic apb_transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    last_access_cycle = cycle_count;
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
      if (last_waits > 2000) begin
        $display("%0t ERROR APB transfer to %h never completed", $time, addr);
        errors++;
`ifdef AMB_FAIL_FAST
        $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // The setup phase starts just after the TAP raises its request, so both reach the register
  // file in the same cycle.
  task automatic apb_at_tap_request(input logic write, input logic [15:0] addr,
                                    input logic [31:0] wdata, output logic [31:0] rdata,
                                    output logic error);
    @(posedge tap_req);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    if (write) begin
      pwdata = wdata;
      pstrb  = 4'hF;
    end
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    apb_transfer(1'b1, addr, data, strobe, rdata, error);
    check(error == expect_error, $sformatf("APB write %h PSLVERR %0b", addr, error));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata,
                          input logic expect_error = 1'b0);
    logic error;
    apb_transfer(1'b0, addr, '0, 4'h0, rdata, error);
    check(error == expect_error, $sformatf("APB read %h PSLVERR %0b", addr, error));
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check_value(rdata, expected, what);
  endtask

  // TAP MASTER
  logic tdo_enabled;
  int   tdo_enable_errors = 0;
  int   tdo_idle_high = 0;

  // TDO is sampled just before the rising edge, as a tester does. Outside Shift-IR and Shift-DR
  // it must be 0. The TAP model takes every edge the bench makes.
  task automatic tap_step(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(TckHalf);
    tdo_value   = tdo;
    tdo_enabled = tdo_en;
    if (trst_n && !tdo_en && tdo !== 1'b0) tdo_idle_high++;
    model_rising(tms_value, tdi_value, tdo_value);
    tck = 1'b1;
    #(TckHalf);
    model_falling();
    tck = 1'b0;
  endtask

  // TAP AND NETWORK MODEL
  // The network model class of the reference model follows the bench's own TCK edges. It checks
  // every TDO bit of each NETWORK scan, gives each scan's length and the bits to shift in, and
  // takes the SIB states and the REG_ACCESS payload from each Update-DR, whatever the scan's
  // length. REG_ACCESS and STATUS are checked by the tests, so the model leaves their captured
  // bits open except those that the specification fixes.
  amb_tap_model tap_model = new(NumCollars);
  amb_network_model net = tap_model.net;
  int model_starts = 0;  // Update-DR with REG_ACCESS on the path that starts an access
  int model_rejects = 0;  // and that presents start with a wrong key
  int model_open_starts = 0;  // and whose start the model cannot tell
  int tdo_unknown = 0;  // shift edges of NETWORK scans with TDO unknown

  task automatic model_scan_checked();
    check(tap_model.scan_ok, tap_model.scan_message);
  endtask

  task automatic model_rising(input logic tms_value, input logic tdi_value, input logic tdo_value);
    if (!trst_n) begin
      if (tap_model.reset()) model_scan_checked();
      return;
    end
    results_edge();
    if (tap_model.scan_open && tap_model.state == TAP_CTRL_SHIFT_DR && $isunknown(tdo_value))
      tdo_unknown++;
    if (tap_model.rising(tms_value === 1'b1, tdi_value === 1'b1, tdo_value === 1'b1))
      model_scan_checked();
  endtask

  task automatic model_falling();
    amb_net_tri_e starts;
    if (!trst_n || !tap_model.falling() || !net.last_access_on) return;
    starts = amb_network_model::starts(net.last_payload, net.last_payload_known);
    if (starts == NET_YES) model_starts++;
    else if (amb_network_model::key_error(net.last_payload, net.last_payload_known) == NET_YES)
      model_rejects++;
    else if (starts == NET_UNKNOWN) model_open_starts++;
  endtask

  always @(negedge trst_n) if (tap_model.reset()) model_scan_checked();

  // Collar results: a change is accepted with the value before it up to the fifth rising edge of
  // TCK, counted from the first edge at least half a period after the change, and alone from then.
  // A value that stood from the start is taken as a change at the first edge.
  logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] result_last;
  bit [MAX_COLLARS-1:0] result_taken = '0;
  time result_change[MAX_COLLARS];
  int result_edges[MAX_COLLARS];

  initial for (int c = 0; c < int'(MAX_COLLARS); c++) result_edges[c] = -1;

  function automatic void result_note(input int c);
    if (net == null || (result_taken[c] && collar_result[c] === result_last[c])) return;
    result_taken[c]  = 1'b1;
    result_last[c]   = collar_result[c];
    result_change[c] = $time;
    result_edges[c]  = 0;
    if ($isunknown(collar_result[c])) net.set_result_any(c);
    else net.result_accept[c][collar_result[c]] = 1'b1;
  endfunction

  always @(collar_result) for (int c = 0; c < int'(NumCollars); c++) result_note(c);

  task automatic results_edge();
    for (int c = 0; c < int'(NumCollars); c++) begin
      result_note(c);
      if (result_edges[c] < 0) continue;
      if ($time - result_change[c] >= TckHalf) result_edges[c]++;
      if (result_edges[c] < 5) continue;
      result_edges[c] = -1;
      if ($isunknown(result_last[c])) net.set_result_any(c);
      else net.set_result(c, result_last[c]);
    end
  endtask

  function automatic logic [3:0] result_expected(input int c);
    return {collar_not_repairable[c], collar_repair_needed[c], collar_fail[c], collar_done[c]};
  endfunction

  // SIB configurations in the bit numbering of sib_open: root SIBs (collar, status, access from
  // bit 0), then bank SIBs, then collar SIBs
  function automatic amb_net_cfg_t net_cfg(input logic [2:0] root,
                                           input logic [NET_MAX_BANKS-1:0] bank,
                                           input logic [MAX_COLLARS-1:0] collar);
    return {collar, bank, root};
  endfunction

  function automatic logic [2:0] net_root();
    return net.sib[NET_ROOT_SIBS-1:0];
  endfunction

  function automatic logic [NET_MAX_BANKS-1:0] net_bank();
    return net.sib[NET_ROOT_SIBS+:NET_MAX_BANKS];
  endfunction

  function automatic logic [MAX_COLLARS-1:0] net_collar();
    return net.sib[NET_ROOT_SIBS+NET_MAX_BANKS+:MAX_COLLARS];
  endfunction

  // Every SIB update flop the model knows against the network's
  task automatic sib_check(input string what);
    amb_net_cfg_t expected = net.current();
    int wrong = 0;
    for (int s = 0; s < int'(NET_SIBS); s++)
      if ((!net.sib_exists(s) || net.sib_known[s]) && sib_open[s] !== expected[s]) wrong++;
    check(wrong == 0, $sformatf(
          "%s: SIB update flops %h, model %s", what, sib_open, net.config_text()));
  endtask

  task automatic tap_idle(input int steps);
    logic unused;
    for (int i = 0; i < steps; i++) tap_step(1'b0, 1'b0, unused);
  endtask

  task automatic tap_logic_reset();
    logic unused;
    for (int i = 0; i < 5; i++) tap_step(1'b1, 1'b0, unused);
    tap_step(1'b0, 1'b0, unused);
  endtask

  task automatic tap_shift_ir(input logic [IR_W-1:0] value, output logic [IR_W-1:0] captured);
    logic bit_out;
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    for (int i = 0; i < int'(IR_W); i++) begin
      tap_step(i == int'(IR_W) - 1, value[i], bit_out);
      captured[i] = bit_out;
    end
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
  endtask

  task automatic tap_shift_dr_wide(input int length, input logic [ScanMax-1:0] value,
                                   output logic [ScanMax-1:0] captured);
    logic bit_out;
    captured = '0;
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    for (int i = 0; i < length; i++) begin
      tap_step(i == length - 1, value[i], bit_out);
      captured[i] = bit_out;
      if (!tdo_enabled) tdo_enable_errors++;
    end
    tap_step(1'b1, 1'b0, bit_out);
    if (tdo_enabled) tdo_enable_errors++;
    tap_step(1'b0, 1'b0, bit_out);
  endtask

  task automatic tap_shift_dr(input int length, input logic [63:0] value,
                              output logic [63:0] captured);
    logic [ScanMax-1:0] wide;
    tap_shift_dr_wide(length, ScanMax'(value), wide);
    captured = wide[63:0];
  endtask

  task automatic tap_select(input logic [IR_W-1:0] instruction);
    logic [IR_W-1:0] captured;
    tap_shift_ir(instruction, captured);
    check_value(32'(captured), 32'(4'b0001), "IR capture value");
  endtask

  // Scan vector from the model for the present path: SIBs take next, REG_ACCESS takes access_in
  function automatic logic [ScanMax-1:0] net_vector(input amb_net_cfg_t next,
                                                    input logic [63:0] access_in);
    amb_net_bits_t bits = net.scan_bits(next, amb_net_access_t'(access_in));
    logic [ScanMax-1:0] value = '0;
    foreach (bits[i]) value[i] = bits[i];
    return value;
  endfunction

  // One scan of the whole active path as the model gives it; returns what REG_ACCESS, STATUS and
  // the collar results captured
  task automatic net_scan(input logic [2:0] root, input logic [NET_MAX_BANKS-1:0] bank,
                          input logic [MAX_COLLARS-1:0] collar, input logic [63:0] access_in,
                          output logic [63:0] access_out, output logic [31:0] status_out,
                          output logic [MAX_COLLARS-1:0][3:0] result_out);
    logic [ScanMax-1:0] value;
    logic [ScanMax-1:0] captured;
    int length;
    int access_at;
    int status_at;
    int result_at[MAX_COLLARS];
    check(tap_model.ir == IR_NETWORK, "bench: network scan with NETWORK selected");
    length = int'(net.length());
    access_at = net.position(NET_ELEM_ACCESS, 0, 0);
    status_at = net.position(NET_ELEM_STATUS, 0, 0);
    for (int c = 0; c < int'(NumCollars); c++) result_at[c] = net.position(NET_ELEM_RESULT, c, 0);
    value = net_vector(net_cfg(root, bank, collar), access_in);
    tap_shift_dr_wide(length, value, captured);
    access_out = '0;
    status_out = '0;
    result_out = '0;
    if (access_at >= 0) access_out = 64'(captured[access_at+:NET_ACCESS_W]);
    if (status_at >= 0) status_out = captured[status_at+:32];
    for (int c = 0; c < int'(NumCollars); c++)
      if (result_at[c] >= 0) result_out[c] = captured[result_at[c]+:4];
    sib_check("after the scan");
  endtask

  task automatic net_roots(input logic [2:0] root);
    logic [63:0] access_out;
    logic [31:0] status_out;
    logic [MAX_COLLARS-1:0][3:0] result_out;
    net_scan(root, net_bank(), net_collar(), '0, access_out, status_out, result_out);
  endtask

  // REG_ACCESS alone on the path
  task automatic access_select();
    tap_select(IR_NETWORK);
    if (net_root() != 3'b100) net_roots(3'b100);
  endtask

  // STATUS alone on the path, then one capture of it
  task automatic status_scan(output logic [63:0] value);
    logic [63:0] access_out;
    logic [31:0] status_out;
    logic [MAX_COLLARS-1:0][3:0] result_out;
    tap_select(IR_NETWORK);
    if (net_root() != 3'b010) net_roots(3'b010);
    net_scan(net_root(), net_bank(), net_collar(), '0, access_out, status_out, result_out);
    value = 64'(status_out);
  endtask

  function automatic logic [63:0] access_word_key(input logic start, input logic [7:0] key,
                                                  input logic write, input logic [15:0] addr,
                                                  input logic [31:0] data);
    return 64'(amb_network_model::payload(start, write, addr, data, key));
  endfunction

  function automatic logic [63:0] access_word(input logic start, input logic write,
                                              input logic [15:0] addr, input logic [31:0] data);
    return access_word_key(start, NET_ACCESS_KEY, write, addr, data);
  endfunction

  task automatic tap_scan_word(input logic [63:0] word, output logic [63:0] captured);
    logic [31:0] status_out;
    logic [MAX_COLLARS-1:0][3:0] result_out;
    check(tap_model.ir == IR_NETWORK && net.access_on(), "bench: REG_ACCESS on the path");
    net_scan(net_root(), net_bank(), net_collar(), word, captured, status_out, result_out);
  endtask

  task automatic tap_scan(input logic start, input logic write, input logic [15:0] addr,
                          input logic [31:0] data, output logic [63:0] captured);
    tap_scan_word(access_word(start, write, addr, data), captured);
  endtask

  // Scan that stops in Update-DR just after the falling edge there, where the access starts
  task automatic tap_scan_to_update(input logic start, input logic write, input logic [15:0] addr,
                                    input logic [31:0] data);
    logic bit_out;
    logic [ScanMax-1:0] value;
    int length;
    check(tap_model.ir == IR_NETWORK && net.access_on(), "bench: REG_ACCESS on the path");
    length = int'(net.length());
    value  = net_vector(net.current(), access_word(start, write, addr, data));
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    for (int i = 0; i < length; i++) begin
      tap_step(i == length - 1, value[i], bit_out);
    end
    tap_step(1'b1, 1'b0, bit_out);
  endtask

  task automatic tap_poll(output logic [63:0] captured);
    tap_scan(1'b0, 1'b0, '0, '0, captured);
  endtask

  // Issue one access and poll until ready; returns the capture that showed ready
  task automatic tap_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [63:0] captured, output int polls);
    tap_scan(1'b1, write, addr, data, captured);
    polls = 0;
    do begin
      tap_poll(captured);
      polls++;
    end while (!captured[CapReady] && polls < 200);
    check(captured[CapReady] == 1'b1, $sformatf("TAP access %h reached ready", addr));
  endtask

  task automatic tap_read_expect(input logic [15:0] addr, input logic [31:0] expected,
                                 input string what);
    logic [63:0] captured;
    int polls;
    tap_access(1'b0, addr, '0, captured, polls);
    check(captured[CapError] == 1'b0, {what, ": no error"});
    check(captured[CapLost] == 1'b0, {what, ": not lost"});
    check_value(captured[CapRdata+:32], expected, what);
  endtask

  task automatic tap_write_expect(input logic [15:0] addr, input logic [31:0] data,
                                  input logic expect_error, input string what);
    logic [63:0] captured;
    int polls;
    tap_access(1'b1, addr, data, captured, polls);
    check(captured[CapError] == expect_error, {what, ": error bit"});
    check(captured[CapLost] == 1'b0, {what, ": not lost"});
  endtask

  // EXPECTED VALUES FROM THE REGISTER MAP
  function automatic amb_run_cfg_t expected_reset_cfg();
    amb_run_cfg_t r;
    r = '0;
    for (int g = 0; g < int'(MAX_GROUPS); g++) begin
      r.group[g].enable = g < int'(NumGroups);
      r.group[g].prog   = 4'd0;
      r.group[g].mode   = MODE_REPAIRED;
    end
    for (int c = 0; c < int'(NumCollars); c++) r.collar_group[c] = CFG.shape[c].group;
    r.toggle_budget = CFG.toggle_budget;
    r.param.hammer_count = 16'd16;
    r.param.pause_cycles = 24'd1024;
    return r;
  endfunction

  function automatic logic [31:0] expected_shape0(input int c);
    return {CFG.shape[c].data_bits, 7'd0, CFG.shape[c].words};
  endfunction

  function automatic logic [31:0] expected_shape1(input int c);
    logic [31:0] v;
    v = '0;
    v[0] = CFG.shape[c].port;
    v[4:1] = CFG.shape[c].mux;
    v[6:5] = CFG.shape[c].read_lat;
    v[9:7] = CFG.shape[c].spare_rows;
    v[12:10] = CFG.shape[c].spare_cols;
    v[16:13] = CFG.shape[c].spare_words;
    v[18:17] = CFG.shape[c].bira;
    v[21:19] = CFG.shape[c].group;
    v[24:22] = CFG.shape[c].ecc;
    return v;
  endfunction

  function automatic logic [15:0] expected_width(input int g, input logic use_cfg,
                                                 input amb_run_cfg_t cfg);
    int sum;
    sum = 0;
    for (int c = 0; c < int'(NumCollars); c++) begin
      if ((use_cfg ? int'(cfg.collar_group[c]) : int'(CFG.shape[c].group)) == g)
        sum += int'(CFG.shape[c].data_bits) + int'(CFG.shape[c].spare_cols);
    end
    return 16'(sum);
  endfunction

  function automatic amb_fail_t make_record(input int n);
    amb_fail_t r;
    r = '0;
    r.collar = COLLAR_ID_W'(n + 1);
    r.elem = ELEM_IDX_W'(n + 3);
    r.op = OP_IDX_W'(n + 2);
    r.addr = MAX_RAW_ADDR_W'(17'h1_0000 + n * 5);
    r.first_repeat = HAMMER_W'(n + 7);
    r.fail_bits = {20'h8_0001, 32'hDEAD_0000 + 32'(n), 32'h1234_5678, 32'h0F0F_0F0F, 32'h8000_0001};
    return r;
  endfunction

  // TESTS
  int polls;
  int count_before;

  task automatic wait_clk(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic core_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    fifo_queue.delete();
    wait_clk(cycles);
    rst_n = 1'b1;
  endtask

  task automatic status_bit_expect(input int unsigned position, input logic expected,
                                   input string what);
    logic [31:0] value;
    apb_read(REG_STATUS, value);
    check(value[position] == expected, $sformatf(
          "STATUS bit %0d is %0b: %s", position, expected, what));
  endtask

  // Every command except ABORT and, where allowed, FIFO_CLEAR and ONLINE_STOP must be rejected
  // and reach no unit.
  task automatic reject_all_but_abort(input string what, input logic clear_rejected,
                                      input logic stop_rejected = 1'b1);
    int runs;
    int keyons;
    int clears;
    int applies;
    int programs;
    int loads;
    int starts;
    int stops;
    runs = runs_seen;
    keyons = keyons_seen;
    clears = clears_seen;
    applies = applies_seen;
    programs = programs_seen;
    loads = loads_seen;
    starts = starts_seen;
    stops = stops_seen;
    apb_write(REG_CMD, 32'(CMD_RUN), 1'b1);
    apb_write(REG_CMD, 32'(CMD_KEYON), 1'b1);
    apb_write(REG_CMD, 32'(CMD_REPAIR_APPLY), 1'b1);
    apb_write(REG_CMD, 32'(CMD_FUSE_PROGRAM), 1'b1);
    apb_write(REG_CMD, 32'(CMD_FUSE_LOAD), 1'b1);
    apb_write(REG_CMD, 32'(CMD_ONLINE_START), 1'b1);
    if (clear_rejected) apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR), 1'b1);
    if (stop_rejected) apb_write(REG_CMD, 32'(CMD_ONLINE_STOP), 1'b1);
    wait_clk(3);
    check(
        runs_seen == runs && keyons_seen == keyons && applies_seen == applies
          && programs_seen == programs && loads_seen == loads && starts_seen == starts,
        {"rejected commands reach no unit ", what});
    check(!clear_rejected || clears_seen == clears, {"FIFO_CLEAR rejected ", what});
    check(!stop_rejected || stops_seen == stops, {"ONLINE_STOP rejected ", what});
  endtask

  task automatic test_reset_and_first_access();
    logic [31:0] rdata;
    logic error;
    $display("-- reset, PREADY in reset and an access in the first cycle after reset");
    wait_clk(3);
    psel   = 1'b1;
    paddr  = REG_ID;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      check(!pready, "PREADY low while rst_n is low");
    end
    rst_n = 1'b1;
    @(negedge clk);
    check(!pready, "PREADY low while the synchronized reset is active");
    last_waits = 1;
    while (!pready && last_waits < 20) begin
      @(negedge clk);
      last_waits++;
    end
    check(pready && !pslverr, "access pending over reset release completes");
    // Out of reset on the third edge after the release, then the one wait state of a register
    check(last_waits <= 4, $sformatf("PREADY %0d edges after the reset release", last_waits));
    check_value(prdata, IdValue, "ID read across reset release");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    trst_n = 1'b1;
    tap_logic_reset();
    apb_transfer(1'b0, REG_ID, '0, 4'h0, rdata, error);
    check(last_waits == 1, $sformatf("one wait state on a register read, seen %0d", last_waits));
  endtask

`ifndef AMB_ACCESS_NETWORK
  task automatic test_reset_values();
    amb_run_cfg_t reset_cfg;
    logic [31:0] expected;
    $display("-- reset values");
    reset_cfg = expected_reset_cfg();
    check(run_cfg == reset_cfg, "active run configuration at reset");
    apb_expect(REG_ID, IdValue, "ID");
    expected = {
      5'd0, CFG.link_stages, CFG.fifo_depth, CFG.num_groups, CFG.num_slots, 1'b0, CFG.num_collars
    };
    apb_expect(REG_BUILD_INFO, expected, "BUILD_INFO");
    apb_expect(REG_CMD, 32'd0, "CMD reads 0");
    apb_expect(REG_STATUS, 32'(FUSE_BLANK) << ST_FUSE_STATE, "STATUS");
    apb_expect(REG_INT_STATUS, 32'd0, "INT_STATUS");
    apb_expect(REG_INT_ENABLE, 32'd0, "INT_ENABLE");
    apb_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS");
    apb_expect(REG_TOGGLE_BUDGET, 32'(CFG.toggle_budget), "TOGGLE_BUDGET");
    apb_expect(REG_HAMMER_COUNT, 32'd16, "HAMMER_COUNT");
    apb_expect(REG_PAUSE_CYCLES, 32'd1024, "PAUSE_CYCLES");
    apb_expect(REG_WALK_BASE, 32'd0, "WALK_BASE");
    apb_expect(REG_KEYON_CYCLES, 32'h4321, "KEYON_CYCLES");
    for (int g = 0; g < int'(MAX_GROUPS); g++) begin
      expected = (g < int'(NumGroups)) ? 32'h0000_0201 : 32'd0;
      apb_expect(REG_GROUP_CFG + 16'(8 * g), expected, $sformatf("GROUP_CFG %0d", g));
      apb_expect(REG_GROUP_TIMEOUT + 16'(8 * g), 32'd0, $sformatf("GROUP_TIMEOUT %0d", g));
      expected = (g < int'(NumGroups)) ? {expected_width(g, 1'b0, reset_cfg), 13'd0,
                                          3'((g % 2 == 0) ? GSTATE_PASS : GSTATE_FAIL)} : 32'd0;
      apb_expect(REG_GROUP_STATUS + 16'(4 * g), expected, $sformatf("GROUP_STATUS %0d", g));
    end
    for (int c = 0; c < int'(MAX_COLLARS); c++) begin
      if (c < int'(NumCollars) || c == int'(NumCollars)) begin
        expected = (c < int'(NumCollars)) ? 32'(CFG.shape[c].group) : 32'd0;
        apb_expect(REG_COLLAR_GROUP + 16'(4 * c), expected, $sformatf("COLLAR_GROUP %0d", c));
        expected = (c < int'(NumCollars)) ? {28'd0, c % 4 == 1, c % 2 == 0, c % 3 == 1, 1'b1} : 32'd0;
        apb_expect(REG_COLLAR_STATUS + 16'(4 * c), expected, $sformatf("COLLAR_STATUS %0d", c));
        expected = (c < int'(NumCollars)) ? expected_shape0(c) : 32'd0;
        apb_expect(REG_SHAPE0 + 16'(8 * c), expected, $sformatf("SHAPE0 %0d", c));
        expected = (c < int'(NumCollars)) ? expected_shape1(c) : 32'd0;
        apb_expect(REG_SHAPE1 + 16'(8 * c), expected, $sformatf("SHAPE1 %0d", c));
      end
    end
    apb_expect(REG_FIFO_STATUS, 32'h100, "FIFO_STATUS empty");
    apb_expect(REG_FIFO_OVERFLOW, 32'd3, "FIFO_OVERFLOW");
    apb_expect(REG_FIFO_HEAD_INFO, 32'd0, "FIFO_HEAD_INFO empty");
    apb_expect(REG_FIFO_HEAD_ADDR, 32'd0, "FIFO_HEAD_ADDR empty");
    apb_expect(REG_FIFO_HEAD_REPEAT, 32'd0, "FIFO_HEAD_REPEAT empty");
    apb_expect(REG_FIFO_HEAD_BITS, 32'd0, "FIFO_HEAD_BITS empty");
    apb_expect(REG_PROG_TABLE + 16'd4, 32'd0, "PROG_TABLE 1");
    apb_expect(REG_ONLINE_CTRL, 32'h0004_0010, "ONLINE_CTRL rate 16, threshold 4");
    apb_expect(REG_ONLINE_MASK_LO, 32'd0, "ONLINE_MASK_LO");
    apb_expect(REG_ONLINE_MASK_HI, 32'd0, "ONLINE_MASK_HI");
    apb_expect(REG_ONLINE_STATUS, 32'd0, "ONLINE_STATUS");
    apb_expect(REG_FUSE_STATUS, 32'(FUSE_BLANK), "FUSE_STATUS after a blank load");
    apb_expect(REG_FUSE_CYCLES, 32'd0, "FUSE_CYCLES");
    apb_expect(REG_FUSE_VERIFY, 32'd0, "FUSE_VERIFY");
    check(online_rate == 16'd16 && online_threshold == 8'd4 && online_mask == '0 && !online_scrub,
          "active online controls at reset");
  endtask

  task automatic test_shadows();
    amb_run_cfg_t expected_cfg;
    logic [31:0] expected;
    $display("-- shadowed configuration and RUN");
    expected_cfg = expected_reset_cfg();
    apb_write(REG_TOGGLE_BUDGET, 32'h0000_0123);
    apb_write(REG_HAMMER_COUNT, 32'h0000_0007);
    apb_write(REG_PAUSE_CYCLES, 32'h00AB_CDEF);
    apb_write(REG_WALK_BASE, 32'h0001_FFFF);
    apb_write(REG_GROUP_TIMEOUT, 32'd1000);
    apb_write(REG_GROUP_CFG, 32'h0000_0581);
    apb_write(REG_COLLAR_GROUP, 32'(NumGroups - 1));
    apb_expect(REG_TOGGLE_BUDGET, 32'h123, "TOGGLE_BUDGET shadow");
    apb_expect(REG_HAMMER_COUNT, 32'h7, "HAMMER_COUNT shadow");
    apb_expect(REG_PAUSE_CYCLES, 32'hAB_CDEF, "PAUSE_CYCLES shadow");
    apb_expect(REG_WALK_BASE, 32'h1_FFFF, "WALK_BASE shadow");
    apb_expect(REG_GROUP_TIMEOUT, 32'd1000, "GROUP_TIMEOUT shadow");
    apb_expect(REG_GROUP_CFG, 32'h581, "GROUP_CFG shadow");
    apb_expect(REG_COLLAR_GROUP, 32'(NumGroups - 1), "COLLAR_GROUP shadow");
    check(run_cfg == expected_cfg, "shadow writes leave the active copy alone");

    expected_cfg.toggle_budget = 16'h123;
    expected_cfg.param.hammer_count = 16'd7;
    expected_cfg.param.pause_cycles = 24'hAB_CDEF;
    expected_cfg.param.walk_base = 17'h1_FFFF;
    expected_cfg.group[0].timeout = 32'd1000;
    expected_cfg.group[0].enable = 1'b1;
    expected_cfg.group[0].prog = PROG_USER0;
    expected_cfg.group[0].mode = MODE_RAW;
    expected_cfg.group[0].diag = 1'b1;
    expected_cfg.collar_group[0] = GROUP_ID_W'(NumGroups - 1);
    count_before = runs_seen;
    apb_write(REG_CMD, 32'(CMD_RUN));
    begin
      logic [31:0] value;
      apb_read(REG_GROUP_STATUS, value);
      check(last_waits >= 4, $sformatf("GROUP_STATUS read waits for the sum, %0d", last_waits));
      check_value(value, {expected_width(0, 1'b1, expected_cfg), 13'd0, 3'(GSTATE_PASS)},
                  "GROUP_STATUS 0 read while the widths are summed");
    end
    wait_clk(2);
    check(runs_seen == count_before + 1, "RUN reaches the scheduler once");
    check(cfg_at_run == expected_cfg, "RUN latches every shadow in the cycle of the command");

    apb_write(REG_HAMMER_COUNT, 32'd9);
    apb_expect(REG_HAMMER_COUNT, 32'd9, "shadow written while busy");
    check(run_cfg.param.hammer_count == 16'd7, "write while busy leaves the running copy");
    for (int g = 0; g < int'(NumGroups); g++) begin
      expected = {
        expected_width(g, 1'b1, expected_cfg), 13'd0, 3'((g % 2 == 0) ? GSTATE_PASS : GSTATE_FAIL)
      };
      apb_expect(REG_GROUP_STATUS + 16'(4 * g), expected, $sformatf("GROUP_STATUS %0d after RUN", g
                 ));
    end
    wait (!sched_busy);
    wait_clk(4);

    // A key-on test shows the widths of the default groups
    count_before = keyons_seen;
    apb_write(REG_CMD, 32'(CMD_KEYON));
    wait_clk(2);
    check(keyons_seen == count_before + 1, "KEYON reaches the scheduler");
    for (int g = 0; g < int'(NumGroups); g++) begin
      expected = {
        expected_width(g, 1'b0, expected_cfg), 13'd0, 3'((g % 2 == 0) ? GSTATE_PASS : GSTATE_FAIL)
      };
      apb_expect(REG_GROUP_STATUS + 16'(4 * g), expected, $sformatf(
                 "GROUP_STATUS %0d after KEYON", g));
    end
    check(run_cfg.param.hammer_count == 16'd7, "KEYON leaves the active copy");
    wait (!sched_busy);
    wait_clk(4);
  endtask

  task automatic test_strobes();
    $display("-- byte strobes");
    apb_write(REG_TOGGLE_BUDGET, 32'h0000_0123);
    apb_write(REG_TOGGLE_BUDGET, 32'hFFFF_FFFF, 1'b0, 4'b0001);
    apb_expect(REG_TOGGLE_BUDGET, 32'h01FF, "strobe byte 0");
    apb_write(REG_TOGGLE_BUDGET, 32'h0000_AB00, 1'b0, 4'b0010);
    apb_expect(REG_TOGGLE_BUDGET, 32'hABFF, "strobe byte 1");
    apb_write(REG_TOGGLE_BUDGET, 32'h0000_0000, 1'b0, 4'b0000);
    apb_expect(REG_TOGGLE_BUDGET, 32'hABFF, "no strobe writes nothing");
    apb_write(REG_PAUSE_CYCLES, 32'h0055_0000, 1'b0, 4'b0100);
    apb_expect(REG_PAUSE_CYCLES, 32'h55_CDEF, "strobe byte 2");
    apb_write(REG_PROG_DESC_LO + 16'd40, 32'h1234_5678, 1'b0, 4'b1001);
    check_value(store_lo[5], 32'h1200_0078 | (32'hA000_0005 & 32'h00FF_FF00), "store merge");
    apb_expect(REG_PROG_DESC_LO + 16'd40, 32'h1200_0078 | (32'hA000_0005 & 32'h00FF_FF00),
               "PROG_DESC_LO partial write");
    apb_write(REG_PROG_DESC_HI + 16'd40, 32'h0000_2011);
    apb_expect(REG_PROG_DESC_HI + 16'd40, 32'h2011, "PROG_DESC_HI");
    check_value(store_hi[5], 32'h2011, "store written");
    apb_write(REG_PROG_TABLE + 16'd8, 32'h0000_0A05);
    apb_expect(REG_PROG_TABLE + 16'd8, 32'h0A05, "PROG_TABLE 2");
    check(prog_base[2] == 6'd5 && prog_last[2] == 5'd10, "PROG_TABLE drives the scheduler table");
  endtask

  task automatic test_errors();
    logic [31:0] value;
    $display("-- PSLVERR cases");
    apb_read(RegUnmapped, value, 1'b1);
    check_value(value, 32'd0, "unmapped read data");
    apb_expect(REG_ERR_STATUS, 32'd0, "unmapped read sets no error bit");
    apb_read(REG_FIFO_HEAD_REPEAT + 16'd4, value, 1'b1);
    apb_read(REG_PROG_TABLE + 16'd16, value, 1'b1);
    apb_read(REG_ONLINE_CTRL + 16'd16, value, 1'b1);
    apb_read(REG_GROUP_CYCLES + 16'd32, value, 1'b1);
    apb_read(16'h3000, value, 1'b1);
    apb_write(RegUnmapped, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "unmapped write");
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_write(REG_ID, 32'h1, 1'b1);
    apb_write(REG_STATUS, 32'h1, 1'b1);
    apb_write(REG_SHAPE0, 32'h1, 1'b1);
    apb_write(REG_FIFO_HEAD_INFO, 32'h1, 1'b1);
    apb_write(REG_COLLAR_WINDOW, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "write to read-only registers");
    apb_write(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE);
    apb_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS cleared");
    apb_write(RegGroupCfg1, 32'h0000_0301, 1'b1);
    apb_write(RegGroupCfg1, 32'h0000_0051, 1'b1);
    apb_write(RegGroupCfg1, 32'h0000_00C1, 1'b1);
    apb_write(RegGroupCfg1, 32'h0000_0001, 1'b1);
    apb_expect(RegGroupCfg1, (NumGroups > 1) ? 32'h201 : 32'd0, "GROUP_CFG unchanged after errors");

    // Descriptor codes and table ranges outside the element descriptor rules, on entry 3
    apb_read(REG_PROG_DESC_LO + 16'd24, value);
    apb_write(REG_PROG_DESC_LO + 16'd24, 32'h0000_000C, 1'b1);  // kind 6 in operation 0
    apb_write(REG_PROG_DESC_LO + 16'd24, 32'hE000_0000, 1'b1);  // kind 7 in operation 7
    apb_write(REG_PROG_DESC_LO + 16'd24, 32'h0000_0D00, 1'b1, 4'b0010);  // merged kind 6
    apb_expect(REG_PROG_DESC_LO + 16'd24, value, "PROG_DESC_LO unchanged after errors");
    apb_write(REG_PROG_DESC_LO + 16'd24, 32'hAAAA_AAAA);  // PAUSE in every operation
    apb_expect(REG_PROG_DESC_LO + 16'd24, 32'hAAAA_AAAA, "PROG_DESC_LO with kind 5");
    apb_read(REG_PROG_DESC_HI + 16'd24, value);
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_0050, 1'b1);  // amode 5
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_0070, 1'b1);  // amode 7
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_0500, 1'b1);  // background 5
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_0700, 1'b1);  // background 7
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_3000, 1'b1);  // order 3
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_3000, 1'b1, 4'b0010);  // merged order 3
    apb_expect(REG_PROG_DESC_HI + 16'd24, value, "PROG_DESC_HI unchanged after errors");
    apb_write(REG_PROG_DESC_HI + 16'd24, 32'h0000_24C7);  // the largest codes
    apb_expect(REG_PROG_DESC_HI + 16'd24, 32'h24C7, "PROG_DESC_HI with the largest codes");
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_003F);  // entry 63, one element
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_013F, 1'b1);  // base + count 65
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_1F00, 1'b1, 4'b0010);  // merged 63 + 32
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_1F21, 1'b1);  // 33 + 32
    apb_expect(REG_PROG_TABLE + 16'd4, 32'h003F, "PROG_TABLE unchanged after errors");
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_1F20);  // 32 + 32 ends the store
    apb_expect(REG_PROG_TABLE + 16'd4, 32'h1F20, "PROG_TABLE up to the last entry");
    check(prog_base[1] == 6'd32 && prog_last[1] == 5'd31, "PROG_TABLE 1 drives the scheduler");
    apb_write(REG_PROG_TABLE + 16'd4, 32'h0000_0000);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "rejected descriptor values");
    apb_write(REG_ERR_STATUS, 32'hF);
    if (NumGroups < MAX_GROUPS) begin
      apb_write(REG_GROUP_CFG + 16'(8 * NumGroups), 32'h201, 1'b1);
      apb_write(REG_GROUP_TIMEOUT + 16'(8 * NumGroups), 32'h5, 1'b1);
      apb_write(REG_COLLAR_GROUP, 32'(NumGroups), 1'b1);
    end
    if (NumCollars < MAX_COLLARS) apb_write(REG_COLLAR_GROUP + 16'(4 * NumCollars), 32'h0, 1'b1);
    apb_write(REG_CMD, 32'd12, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "undefined command");
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_write(REG_CMD, 32'(CMD_NONE));
    apb_write(REG_FIFO_POP, 32'h0, 1'b1);
    apb_write(REG_ONLINE_STATUS, 32'h1, 1'b1);
    apb_write(REG_FUSE_STATUS, 32'h1, 1'b1);
    apb_write(REG_FUSE_CYCLES, 32'h1, 1'b1);
    apb_write(REG_FUSE_VERIFY, 32'h1, 1'b1);
    apb_read(REG_ONLINE_STATUS + 16'd4, value, 1'b1);
    apb_read(REG_FUSE_VERIFY + 16'd4, value, 1'b1);
    apb_read(16'h0DFC, value, 1'b1);
    apb_read(16'h0EFC, value, 1'b1);
    apb_write(REG_FUSE_VERIFY + 16'd4, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "writes to online and fuse status");
    apb_expect(REG_ONLINE_STATUS, 32'd0, "ONLINE_STATUS unchanged by a write");
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS cleared again");
  endtask

  task automatic test_interrupts();
    $display("-- W1C status and interrupt");
    stub_pass  = 1'b0;
    run_length = 10;
    apb_write(REG_CMD, 32'(CMD_RUN));
    wait_clk(3);
    wait (!sched_busy);
    wait_clk(4);
    apb_expect(REG_INT_STATUS, (32'd1 << INT_DONE) | (32'd1 << INT_FAIL), "done and fail set");
    apb_expect(REG_STATUS, (32'd1 << ST_DONE) | (32'(FUSE_BLANK) << ST_FUSE_STATE),
               "STATUS done without pass");
    check(!irq, "irq low with nothing enabled");
    apb_write(REG_INT_ENABLE, 32'd1 << INT_FAIL);
    wait_clk(2);
    check(irq, "irq follows an enabled status bit");
    apb_write(REG_INT_STATUS, 32'd1 << INT_FAIL, 1'b0, 4'b0000);
    apb_expect(REG_INT_STATUS, 32'h3, "W1C without strobe clears nothing");
    check(irq, "irq still high");
    apb_write(REG_INT_STATUS, 32'd1 << INT_FAIL, 1'b0, 4'b0001);
    apb_expect(REG_INT_STATUS, 32'd1 << INT_DONE, "W1C clears only the written bit");
    wait_clk(2);
    check(!irq, "irq low after the clear");
    @(negedge clk);
    evt_timeout  = 1'b1;
    evt_overflow = 1'b1;
    @(negedge clk);
    evt_timeout  = 1'b0;
    evt_overflow = 1'b0;
    evt_fuse_err = 1'b1;
    @(negedge clk);
    evt_fuse_err = 1'b0;
    wait_clk(3);
    apb_expect(REG_INT_STATUS, 32'h35, "timeout, fuse error and overflow events");
    apb_write(REG_INT_STATUS, 32'h3F);
    apb_expect(REG_INT_STATUS, 32'd0, "all cleared");
    apb_write(REG_INT_ENABLE, 32'd0);
    stub_pass = 1'b1;

    // An event in the cycle of its clearing write is kept
    fork
      apb_write(REG_INT_STATUS, 32'd1 << INT_TIMEOUT);
      begin
        do @(negedge clk); while (u_regs.access_state != 2'd1);
        evt_timeout = 1'b1;
        @(negedge clk);
        evt_timeout = 1'b0;
      end
    join
    apb_expect(REG_INT_STATUS, 32'd1 << INT_TIMEOUT, "event wins over its clear");
    apb_write(REG_INT_STATUS, 32'd1 << INT_TIMEOUT);
    apb_expect(REG_INT_STATUS, 32'd0, "cleared afterwards");

    // Over-budget error and key-on status
    @(negedge clk);
    evt_over_budget = 1'b1;
    @(negedge clk);
    evt_over_budget = 1'b0;
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_OVER_BUDGET, "over-budget error");
    apb_write(REG_ERR_STATUS, 32'd1 << ERR_OVER_BUDGET);
    keyon_done = 1'b1;
    keyon_pass = 1'b1;
    wait_clk(2);
    apb_expect(REG_STATUS,
               (32'd1 << ST_DONE) | (32'd1 << ST_KEYON_DONE) | (32'd1 << ST_KEYON_PASS)
               | (32'(FUSE_BLANK) << ST_FUSE_STATE), "key-on result");

    // A KEYON clears the old results in the cycle it sets BUSY and KEYON_ACTIVE. The key-on flags
    // are driven here as the scheduler's flops would drive them, a cycle after the start and at
    // the end.
    run_length = 40;
    fork
      begin
        do @(negedge clk); while (!cmd_keyon);
        @(posedge clk);
        keyon_active <= 1'b1;
        keyon_done   <= 1'b0;
        keyon_pass   <= 1'b0;
        do @(negedge clk); while (!(sched_busy && busy_left == 0 && !cmd_abort));
        @(posedge clk);
        keyon_active <= 1'b0;
        keyon_done   <= 1'b1;
        keyon_pass   <= stub_pass;
      end
    join_none
    apb_write(REG_CMD, 32'(CMD_KEYON));
    apb_expect(REG_STATUS, (32'd1 << ST_BUSY) | (32'd1 << ST_KEYON_ACTIVE)
               | (32'(FUSE_BLANK) << ST_FUSE_STATE), "first STATUS read after a KEYON");
    apb_expect(REG_STATUS, (32'd1 << ST_BUSY) | (32'd1 << ST_KEYON_ACTIVE)
               | (32'(FUSE_BLANK) << ST_FUSE_STATE), "key-on running");
    do @(negedge clk); while (sched_busy);
    wait_clk(3);
    apb_expect(REG_STATUS,
               (32'd1 << ST_DONE) | (32'(stub_pass) << ST_PASS) | (32'd1 << ST_KEYON_DONE)
               | (32'(stub_pass) << ST_KEYON_PASS) | (32'(FUSE_BLANK) << ST_FUSE_STATE),
               "key-on ended");
    keyon_done = 1'b0;
    keyon_pass = 1'b0;
    run_length = 10;
    apb_write(REG_INT_STATUS, (32'd1 << INT_DONE) | (32'd1 << INT_FAIL));
    apb_expect(REG_INT_STATUS, 32'd0, "key-on end cleared");
    @(negedge clk);
    evt_online_err = 1'b1;
    @(negedge clk);
    evt_online_err = 1'b0;
    wait_clk(2);
    apb_expect(REG_INT_STATUS, 32'd1 << INT_ONLINE_ERR, "online error event");
    apb_write(REG_INT_STATUS, 32'd1 << INT_FUSE_ERR);
    apb_expect(REG_INT_STATUS, 32'd1 << INT_ONLINE_ERR, "W1C of FUSE_ERR leaves ONLINE_ERR");
    apb_write(REG_INT_STATUS, 32'd1 << INT_ONLINE_ERR);
    apb_expect(REG_INT_STATUS, 32'd0, "W1C of ONLINE_ERR");

    // A new error event in the cycle of the clearing write is kept, for both new bits
    for (int b = 0; b < 2; b++) begin
      apb_write(REG_INT_STATUS, 32'h3F);
      @(negedge clk);
      if (b == 0) evt_online_err = 1'b1;
      else evt_fuse_err = 1'b1;
      @(negedge clk);
      evt_online_err = 1'b0;
      evt_fuse_err   = 1'b0;
      fork
        apb_write(REG_INT_STATUS, 32'd1 << ((b == 0) ? INT_ONLINE_ERR : INT_FUSE_ERR));
        begin
          do @(negedge clk); while (u_regs.access_state != 2'd1);
          if (b == 0) evt_online_err = 1'b1;
          else evt_fuse_err = 1'b1;
          @(negedge clk);
          evt_online_err = 1'b0;
          evt_fuse_err   = 1'b0;
        end
      join
      apb_expect(REG_INT_STATUS, 32'd1 << ((b == 0) ? INT_ONLINE_ERR : INT_FUSE_ERR),
                 "error event wins over its clear");
    end
    apb_write(REG_INT_ENABLE, 32'd1 << INT_FUSE_ERR);
    wait_clk(2);
    check(irq, "irq from an enabled fuse error");
    apb_write(REG_INT_STATUS, 32'h3F);
    wait_clk(2);
    check(!irq, "irq low after the fuse error is cleared");
    apb_write(REG_INT_ENABLE, 32'd0);
    apb_expect(REG_RUN_CYCLES, run_cycles, "RUN_CYCLES");
    apb_expect(REG_GROUP_CYCLES + 16'(4 * (NumGroups - 1)), 32'h100 + 32'(NumGroups - 1),
               "GROUP_CYCLES");
  endtask

  task automatic test_busy_commands();
    $display("-- commands while busy");
    run_length   = 100000;
    count_before = runs_seen;
    apb_write(REG_CMD, 32'(CMD_RUN));
    wait_clk(2);
    check(sched_busy, "run started");
    apb_write(REG_CMD, 32'(CMD_RUN), 1'b1);
    apb_write(REG_CMD, 32'(CMD_KEYON), 1'b1);
    apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR), 1'b1);
    apb_write(REG_PROG_DESC_LO, 32'h1, 1'b1);
    apb_write(REG_PROG_TABLE, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, (32'd1 << ERR_APB_CMD_REJECTED) | (32'd1 << ERR_ILLEGAL_WRITE),
               "rejections while busy");
    access_select();
    tap_write_expect(REG_CMD, 32'(CMD_RUN), 1'b1, "TAP RUN while busy");
    apb_expect(REG_ERR_STATUS, 32'hB, "TAP rejection is sticky on its own bit");
    check(runs_seen == count_before + 1, "only the first RUN reached the scheduler");
    apb_write(REG_ERR_STATUS, 32'hF);
    reject_all_but_abort("while a RUN is busy", 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED,
               "repair and online commands rejected");
    count_before = aborts_seen;
    apb_write(REG_CMD, 32'(CMD_ABORT));
    wait_clk(3);
    check(aborts_seen == count_before + 1 && !sched_busy, "ABORT accepted while busy");
    apb_write(REG_ERR_STATUS, 32'hF);
    run_length = 40;
  endtask

  task automatic test_fifo();
    amb_fail_t record;
    $display("-- FIFO head registers and POP");
    for (int n = 0; n < 3; n++) fifo_queue.push_back(make_record(n));
    apb_expect(REG_FIFO_STATUS, 32'd3, "three records");
    for (int n = 0; n < 2; n++) begin
      record = make_record(n);
      apb_expect(REG_FIFO_HEAD_INFO, {
                 1'b1, 12'd0, 3'(record.op), 3'd0, 5'(record.elem), 2'd0, 6'(record.collar)},
                 "FIFO_HEAD_INFO");
      apb_expect(REG_FIFO_HEAD_ADDR, 32'(record.addr), "FIFO_HEAD_ADDR");
      apb_expect(REG_FIFO_HEAD_REPEAT, 32'(record.first_repeat), "FIFO_HEAD_REPEAT");
      for (int k = 0; k < 5; k++) begin
        apb_expect(REG_FIFO_HEAD_BITS + 16'(4 * k), 32'(record.fail_bits >> (32 * k)), $sformatf(
                   "FIFO_HEAD_BITS %0d", k));
      end
      apb_expect(REG_FIFO_HEAD_INFO, {
                 1'b1, 12'd0, 3'(record.op), 3'd0, 5'(record.elem), 2'd0, 6'(record.collar)},
                 "head read is not destructive");
      if (n == 0) apb_write(REG_FIFO_POP, 32'h0);
      else tap_write_expect(REG_FIFO_POP, 32'h0, 1'b0, "TAP POP");
    end
    check(pops_seen == 2 && fifo_queue.size() == 1, "two POP writes removed two records");
    tap_read_expect(REG_FIFO_HEAD_ADDR, 32'(make_record(2).addr), "TAP reads the FIFO head");
    count_before = clears_seen;
    apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR));
    wait_clk(2);
    check(clears_seen == count_before + 1 && fifo_queue.size() == 0, "FIFO_CLEAR");
    apb_write(REG_FIFO_POP, 32'h0, 1'b1);
    for (int n = 0; n < int'(CFG.fifo_depth); n++) fifo_queue.push_back(make_record(n));
    apb_expect(REG_FIFO_STATUS, 32'h200 | 32'(CFG.fifo_depth), "FIFO full");
    fifo_queue.delete();
  endtask

  task automatic test_collar_window();
    logic [31:0] value;
    $display("-- collar register window");
    collar_delay = 30;
    count_before = collar_requests;
    apb_read(REG_COLLAR_WINDOW + 16'h0100 * 16'(NumCollars - 1) + 16'd12, value);
    check_value(value, collar_value(int'(NumCollars) - 1, 3), "collar window read");
    check(last_waits >= 30, $sformatf("window read waits for the collar, %0d", last_waits));
    check(collar_requests == count_before + 1, "one collar request");
    if (NumCollars < MAX_COLLARS) begin
      apb_read(REG_COLLAR_WINDOW + 16'h0100 * 16'(NumCollars), value);
      check_value(value, 32'd0, "absent collar reads 0");
      check(collar_requests == count_before + 1, "absent collar sends no request");
    end
    collar_delay = 12;
  endtask

  // Count word r of collar c, from the register map
  function automatic logic [15:0] count_addr(input int collar, input int word);
    return 16'h8000 + 16'(16'h0200 * collar) + 16'(4 * word);
  endfunction

  task automatic test_collar_count();
    logic [31:0] value;
    int plain_waits;
    int last;
    int words[4] = '{0, 8, 52, 127};
    $display("-- collar count window");
    last = int'(NumCollars) - 1;
    collar_delay = 30;
    apb_read(REG_ID, value);
    plain_waits = last_waits;

    // Collar and word index of the request
    foreach (words[i]) begin
      count_before = collar_requests;
      apb_read(count_addr(last, words[i]), value);
      check_value(value, collar_value(last, int'(COUNT_REG_BASE) + words[i]), $sformatf(
                  "count word %0d of collar %0d", words[i], last));
      check(last_waits >= 30, $sformatf("count read waits for the collar, %0d", last_waits));
      check(collar_requests == count_before + 1, "one collar request per count read");
    end
    apb_read(count_addr(0, 1), value);
    check_value(value, collar_value(0, int'(COUNT_REG_BASE) + 1), "count word 1 of collar 0");
    apb_read(REG_COLLAR_WINDOW + 16'h0100 * 16'(last) + 16'd4, value);
    check_value(value, collar_value(last, 1), "window word 1 beside the count words");
    tap_read_expect(count_addr(last, 17), collar_value(last, int'(COUNT_REG_BASE) + 17),
                    "TAP read of a count word");

    // A collar that the build lacks
    if (NumCollars < MAX_COLLARS) begin
      count_before = collar_requests;
      apb_read(count_addr(int'(NumCollars), 3), value);
      check_value(value, 32'd0, "count word of an absent collar reads 0");
      check(last_waits == plain_waits, $sformatf(
            "absent collar answers without wait states, %0d against %0d", last_waits, plain_waits));
      apb_read(count_addr(int'(MAX_COLLARS) - 1, 127), value);
      check_value(value, 32'd0, "last count word of the map reads 0");
      check(collar_requests == count_before, "absent collar sends no request");
    end

    // Writes are refused
    count_before = collar_requests;
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_write(count_addr(0, 0), 32'h1, 1'b1);
    apb_write(count_addr(last, 127), 32'hFFFF_FFFF, 1'b1);
    if (NumCollars < MAX_COLLARS) apb_write(count_addr(int'(NumCollars), 0), 32'h1, 1'b1);
    tap_write_expect(count_addr(last, 8), 32'h1, 1'b1, "TAP write to a count word");
    check(collar_requests == count_before, "count window writes send no request");
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "count window write is illegal");
    apb_write(REG_ERR_STATUS, 32'hF);
    collar_delay = 12;
  endtask

  task automatic test_tap_basic();
    logic [63:0] value;
    logic [63:0] pattern;
    logic [31:0] status_value;
    logic [31:0] int_value;
    $display("-- TAP IDCODE, BYPASS and STATUS");
    trst_n = 1'b0;
    #(TckHalf);
    trst_n = 1'b1;
    tap_idle(1);
    tap_shift_dr(32, 64'h0, value);
    check_value(value[31:0], CFG.idcode, "IDCODE selected after TAP reset");
    tap_select(IR_BYPASS);
    pattern = 64'h0000_00A5_3C5A_96C3;
    tap_shift_dr(40, pattern, value);
    check_value(value[31:0], {pattern[30:0], 1'b0}, "BYPASS delays by one bit");
    tap_select(4'b0101);
    tap_shift_dr(8, 64'hFF, value);
    check_value(value[31:0], 32'hFE, "unused code selects BYPASS");
    tap_select(4'b1000);
    tap_shift_dr(8, 64'h81, value);
    check_value(value[31:0], 32'h02, "former REG_ACCESS code selects BYPASS");
    tap_select(4'b1001);
    tap_shift_dr(8, 64'h42, value);
    check_value(value[31:0], 32'h84, "former STATUS code selects BYPASS");
    tap_select(IR_IDCODE);
    tap_shift_dr(32, 64'h0, value);
    check_value(value[31:0], CFG.idcode, "IDCODE");
    apb_read(REG_STATUS, status_value);
    apb_read(REG_INT_STATUS, int_value);
    status_scan(value);
    check_value(value[31:0], {1'b1, 7'd0, int_value[7:0], status_value[15:0]}, "STATUS DR");
    check_value(32'(status_value[ST_FUSE_STATE+:2]), 32'(FUSE_BLANK), "fuse state in STATUS");
    tap_logic_reset();
    tap_shift_dr(32, 64'h0, value);
    check_value(value[31:0], CFG.idcode, "Test-Logic-Reset selects IDCODE");
  endtask

  task automatic test_tap_access();
    logic [63:0] value;
    $display("-- TAP register access");
    access_select();
    tap_poll(value);
    check_value(value[31:0], 32'd0, "capture with nothing outstanding");
    tap_write_expect(REG_HAMMER_COUNT, 32'h55, 1'b0, "TAP write");
    apb_expect(REG_HAMMER_COUNT, 32'h55, "TAP write seen on APB");
    tap_poll(value);
    check(!value[CapReady], "result cleared by the capture that showed it");
    tap_read_expect(REG_ID, IdValue, "TAP read of ID");
    tap_read_expect(REG_TOGGLE_BUDGET, 32'hABFF, "TAP read of a shadow");
    tap_write_expect(RegUnmapped, 32'h1, 1'b1, "TAP write to an unmapped address");
    tap_write_expect(REG_PROG_DESC_HI + 16'd8, 32'h0000_3000, 1'b1, "TAP PROG_DESC_HI order 3");
    tap_write_expect(REG_PROG_TABLE, 32'h0000_1F30, 1'b1, "TAP PROG_TABLE past the store");
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "TAP illegal writes");
    apb_write(REG_ERR_STATUS, 32'hF);

    // Poll before ready
    collar_delay = 600;
    tap_access(1'b0, REG_COLLAR_WINDOW + 16'd8, '0, value, polls);
    check(polls > 2, $sformatf("polled %0d times before ready", polls));
    check_value(value[CapRdata+:32], collar_value(0, 2), "TAP collar window read");
    check(!value[CapError] && !value[CapLost] && !value[CapRejected], "clean flags");

    // Start while outstanding
    count_before = collar_requests;
    tap_scan(1'b1, 1'b0, REG_COLLAR_WINDOW + 16'd4, '0, value);
    tap_scan(1'b1, 1'b1, REG_TOGGLE_BUDGET, 32'h77, value);
    check(!value[CapReady], "not ready yet");
    tap_poll(value);
    check(value[CapRejected] && value[CapError], "second start rejected");
    polls = 0;
    do begin
      tap_poll(value);
      polls++;
    end while (!value[CapReady] && polls < 200);
    check(value[CapReady] && !value[CapRejected] && !value[CapLost], "first access completes");
    check_value(value[CapRdata+:32], collar_value(0, 1), "first access data");
    check(collar_requests == count_before + 1, "outstanding access performed once");
    apb_expect(REG_TOGGLE_BUDGET, 32'hABFF, "rejected write not performed");
    collar_delay = 12;
  endtask

`else
  // ACCESS NETWORK
  // Shifts the path's own contents twice: the first copy leaves at TDO after exactly the path
  // length, and the second leaves every SIB as it was.
  task automatic net_length_check(input int expected, input string what);
    logic [ScanMax-1:0] value;
    logic [ScanMax-1:0] captured;
    int length;
    int wrong;
    check(tap_model.ir == IR_NETWORK, "bench: length check with NETWORK selected");
    length = int'(net.length());
    check(length == expected, $sformatf(
          "%s: model path %0d bits, expected %0d", what, length, expected));
    value = net_vector(net.current(), '0);
    for (int i = 0; i < length; i++) value[length+i] = value[i];
    tap_shift_dr_wide(2 * length, value, captured);
    wrong = 0;
    for (int i = 0; i < length; i++) if (captured[length+i] !== value[i]) wrong++;
    check(wrong == 0, $sformatf(
          "%s: %0d bits of the %0d-bit path came back wrong", what, wrong, length));
    sib_check({what, ": SIBs unchanged by the length check"});
  endtask

  // Every collar result open from a closed network, three scans, then one read
  task automatic net_open_results(output logic [MAX_COLLARS-1:0][3:0] results);
    logic [63:0] access_out;
    logic [31:0] status_out;
    logic [NET_MAX_BANKS-1:0] banks;
    logic [MAX_COLLARS-1:0] collars;
    banks   = NET_MAX_BANKS'((9'd1 << NumBanks) - 9'd1);
    collars = build_collars();
    net_scan(net_root() | 3'b001, net_bank(), net_collar(), '0, access_out, status_out, results);
    net_scan(net_root(), banks, net_collar(), '0, access_out, status_out, results);
    net_scan(net_root(), net_bank(), collars, '0, access_out, status_out, results);
    net_scan(net_root(), net_bank(), net_collar(), '0, access_out, status_out, results);
  endtask

  // Each collar's result against the one value the model accepts, which follows the result inputs
  task automatic check_results(input logic [MAX_COLLARS-1:0][3:0] results, input string what);
    int wrong;
    wrong = 0;
    for (int c = 0; c < int'(NumCollars); c++)
      if ($countones(
              net.result_accept[c]
          ) != 1 || $isunknown(
              results[c]
          ) || !net.result_accept[c][results[c]] || results[c] !== result_expected(
              c
          ))
        wrong++;
    check(wrong == 0, $sformatf("%s: %0d collar results differ", what, wrong));
  endtask

  // Poll with whatever configuration a scan of the wrong length left, reopening the access SIB
  // first if it closed
  task automatic poll_any(output logic [63:0] value);
    logic [31:0] status_out;
    logic [MAX_COLLARS-1:0][3:0] result_out;
    if (!net.access_on()) net_roots(net_root() | 3'b100);
    net_scan(net_root(), net_bank(), net_collar(), '0, value, status_out, result_out);
  endtask

  // Scan of a given number of bits, ended through Update-DR or into Test-Logic-Reset
  task automatic net_scan_bits(input int length, input logic [ScanMax-1:0] value,
                               input logic to_reset);
    logic bit_out;
    tap_step(1'b1, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    tap_step(1'b0, 1'b0, bit_out);
    for (int i = 0; i < length; i++) tap_step(i == length - 1, value[i], bit_out);
    if (to_reset) begin
      for (int i = 0; i < 4; i++) tap_step(1'b1, 1'b0, bit_out);
    end else begin
      tap_step(1'b1, 1'b0, bit_out);
    end
    tap_step(1'b0, 1'b0, bit_out);
  endtask

  task automatic test_network();
    logic [63:0] value;
    logic [31:0] status_out;
    logic [MAX_COLLARS-1:0][3:0] results;
    logic [31:0] hammer;
    logic [7:0] wrong_keys[4];
    logic [ScanMax-1:0] vector;
    int started_before;
    int starts_before;
    int rejects_before;
    int full;
    logic unused;
    $display("-- access network");
    full = 3 + int'(NumBanks) + 5 * int'(NumCollars);

    // Closed after each kind of TAP reset, and the segment lengths
    tap_logic_reset();
    tap_select(IR_NETWORK);
    check(sib_open == '0, "every SIB closed after Test-Logic-Reset");
    net_length_check(3, "closed network");
    net_roots(3'b100);
    net_length_check(3 + int'(NET_ACCESS_W), "REG_ACCESS open");
    net_roots(3'b010);
    net_length_check(35, "STATUS open");
    net_roots(3'b110);
    net_length_check(3 + 32 + int'(NET_ACCESS_W), "STATUS and REG_ACCESS open");
    trst_pulse();
    tap_idle(1);
    tap_select(IR_NETWORK);
    check(sib_open == '0, "every SIB closed after trst_n");
    net_length_check(3, "closed network after trst_n");

    // Collar results in one scan, and a change seen at the fifth TCK edge
    net_open_results(results);
    net_length_check(full, "every collar result open");
    check_results(results, "collar results");
    collar_repair_needed  = ~analysis_pattern(0) & build_collars();
    collar_not_repairable = analysis_pattern(0);
    tap_idle(2);
    net_roots(net_root());
    net_scan(net_root(), net_bank(), net_collar(), '0, value, status_out, results);
    check_results(results, "collar results after a change");
    collar_repair_needed  = analysis_pattern(0);
    collar_not_repairable = analysis_pattern(1);
    tap_idle(5);

    // Inner SIBs keep their state under a closed parent
    net_roots(3'b000);
    net_length_check(3, "collar segment closed");
    net_roots(3'b001);
    net_length_check(full, "collar segment reopened with its inner configuration");
    net_scan(net_root(), net_bank() & ~NET_MAX_BANKS'(1), net_collar(), '0, value, status_out,
             results);
    net_length_check(full - 5 * ((NumCollars < 8) ? int'(NumCollars) : 8), "bank 0 closed");
    check_results(results, "collar results before bank 0 closed");

    // An instruction change keeps the configuration
    tap_select(IR_IDCODE);
    tap_shift_dr(32, 64'h0, value);
    check_value(value[31:0], CFG.idcode, "IDCODE between network scans");
    tap_select(IR_NETWORK);
    net_length_check(full - 5 * ((NumCollars < 8) ? int'(NumCollars) : 8),
                     "configuration kept over IDCODE");
    tap_logic_reset();

    // Wrong key: rejected and error at the next capture, nothing performed
    access_select();
    tap_poll(value);
    apb_read(REG_HAMMER_COUNT, hammer);
    started_before = tap_started.size();
    rejects_before = model_rejects;
    wrong_keys[0]  = NET_ACCESS_KEY ^ 8'h01;
    wrong_keys[1]  = NET_ACCESS_KEY ^ 8'h80;
    wrong_keys[2]  = {NET_ACCESS_KEY[6:0], 1'b1};
    wrong_keys[3]  = 8'h00;
    foreach (wrong_keys[k]) begin
      tap_scan_word(access_word_key(1'b1, wrong_keys[k], 1'b1, REG_HAMMER_COUNT, 32'h1234), value);
      tap_poll(value);
      check(value[3:0] == 4'b0110, $sformatf(
            "key %h: capture %h, expected rejected and error", wrong_keys[k], value[3:0]));
      tap_poll(value);
      check(value[3:0] == 4'b0000, $sformatf("key %h: reported once", wrong_keys[k]));
    end
    tap_scan_word(access_word_key(1'b0, 8'h00, 1'b1, REG_HAMMER_COUNT, 32'h1234), value);
    tap_poll(value);
    check(value[3:0] == 4'b0000, "no start with a wrong key: capture only");
    tap_idle(10);
    check(tap_started.size() == started_before, "no access with a wrong key");
    check(model_rejects == rejects_before + 4, "model saw the four wrong keys");
    apb_expect(REG_HAMMER_COUNT, hammer, "HAMMER_COUNT untouched by the wrong keys");

    // Scans one and two bits short and long with REG_ACCESS open, the last bits dropped or
    // followed by zeros
    for (int delta = -2; delta <= 2; delta++) begin
      if (delta == 0) continue;
      tap_logic_reset();
      access_select();
      tap_poll(value);
      started_before = tap_started.size();
      starts_before = model_starts;
      rejects_before = model_rejects;
      vector = net_vector(net.current(), access_word(1'b1, 1'b0, REG_SHAPE0 + 16'h18, '0));
      net_scan_bits(int'(net.length()) + delta, vector, 1'b0);
      check(model_starts == starts_before, $sformatf("model: %0d bits off starts nothing", delta));
      poll_any(value);
      check(value[CapRejected] == (model_rejects != rejects_before) && !value[CapReady], $sformatf(
            "scan %0d bits off: capture %h, model rejects %0d",
            delta,
            value[3:0],
            model_rejects - rejects_before
            ));
      tap_idle(10);
      check(tap_started.size() == started_before, $sformatf("scan %0d bits off: no access", delta));
    end

    // Test-Logic-Reset through TMS from the middle of Shift-DR
    tap_logic_reset();
    access_select();
    tap_poll(value);
    started_before = tap_started.size();
    starts_before = model_starts;
    vector = net_vector(net.current(), access_word(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h4321));
    net_scan_bits(30, vector, 1'b1);
    check(model_starts == starts_before, "model: Test-Logic-Reset from Shift-DR starts nothing");
    access_select();
    tap_poll(value);
    check(value[3:0] == 4'b0000, $sformatf(
          "capture after Test-Logic-Reset from Shift-DR %h", value[3:0]));
    tap_idle(10);
    check(tap_started.size() == started_before, "no access from a scan cut by Test-Logic-Reset");
    apb_expect(REG_HAMMER_COUNT, hammer, "HAMMER_COUNT untouched by the cut scan");

    // A start in the scan that closes the access SIB is performed, once
    apb_write(REG_HAMMER_COUNT, 32'h11);
    started_before = tap_started.size();
    net_scan(3'b000, net_bank(), net_collar(), access_word(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h5A),
             value, status_out, results);
    tap_idle(10);
    check(tap_started.size() == started_before + 1, "write started in the closing scan");
    apb_expect(REG_HAMMER_COUNT, 32'h5A, "write of the closing scan performed");
    apb_write(REG_HAMMER_COUNT, 32'h22);

    // The result waits over closed scans and an instruction change; reopening starts nothing
    net_length_check(3, "access SIB closed");
    tap_select(IR_IDCODE);
    tap_shift_dr(32, 64'h0, value);
    tap_select(IR_NETWORK);
    net_roots(3'b100);
    tap_idle(10);
    check(tap_started.size() == started_before + 1, "reopening scan starts nothing");
    apb_expect(REG_HAMMER_COUNT, 32'h22, "REG_ACCESS left off the path started nothing");
    tap_poll(value);
    check(value[3:0] == 4'b0001, $sformatf(
          "result of the closing scan %h, expected ready alone", value[3:0]));
    tap_poll(value);
    check(value[3:0] == 4'b0000, "result of the closing scan shown once");

    // The same with a read
    started_before = tap_started.size();
    net_scan(3'b000, net_bank(), net_collar(), access_word(1'b1, 1'b0, REG_ID, '0), value,
             status_out, results);
    tap_idle(10);
    net_roots(3'b100);
    tap_idle(10);
    tap_poll(value);
    check(value[3:0] == 4'b0001 && value[CapRdata+:32] == IdValue, $sformatf(
          "read of the closing scan: capture %h data %h", value[3:0], value[CapRdata+:32]));
    check(tap_started.size() == started_before + 1, "read of the closing scan performed once");

    // A scan with no shift after a capture with ready 1 updates the captured word, a rejected start
    tap_scan(1'b1, 1'b0, REG_ID, '0, value);
    tap_idle(10);
    started_before = tap_started.size();
    rejects_before = model_rejects;
    // The result of the read is held by now, and its capture is what the update acts on
    net.access_expect(1'b1, 1'b0, 1'b0, 1'b0, IdValue, 1'b1);
    tap_step(1'b1, 1'b0, unused);
    tap_step(1'b0, 1'b0, unused);
    tap_step(1'b1, 1'b0, unused);
    tap_step(1'b1, 1'b0, unused);
    tap_step(1'b0, 1'b0, unused);
    net.access_unknown();
    check(model_rejects == rejects_before + 1, "model: the captured word is a rejected start");
    tap_poll(value);
    check(value[3:0] == 4'b0110, $sformatf("capture after a scan with no shift %h", value[3:0]));
    tap_idle(10);
    check(tap_started.size() == started_before, "no access from a scan with no shift");
    apb_write(REG_HAMMER_COUNT, hammer);
  endtask

  task automatic test_tap_reset_mid_access();
    logic [63:0] value;
    logic unused;
    $display("-- TAP reset in mid-access");
    // Test-Logic-Reset while a slow read is in flight
    collar_delay = 600;
    count_before = collar_requests;
    tap_scan(1'b1, 1'b0, REG_COLLAR_WINDOW + 16'd16, '0, value);
    tap_idle(3);
    tap_logic_reset();
    access_select();
    tap_poll(value);
    check(value[CapLost] && !value[CapReady], "lost after Test-Logic-Reset");
    tap_poll(value);
    check(!value[CapLost], "lost reported once");
    wait (collar_requests == count_before + 1 && !collar_busy);
    tap_idle(10);
    tap_poll(value);
    check(!value[CapReady], "dropped result never shows up");
    check(collar_requests == count_before + 1, "dropped access performed at most once");
    tap_read_expect(REG_ID, IdValue, "access after Test-Logic-Reset");

    // trst_n just after a POP start, before the core can see the request
    collar_delay = 12;
    for (int n = 0; n < 2; n++) fifo_queue.push_back(make_record(n));
    count_before = pops_seen;
    tap_scan(1'b1, 1'b1, REG_FIFO_POP, '0, value);
    @(posedge clk);
    #100;
    tms = 1'b0;
    tck = 1'b1;
    #100;
    check(u_bridge.req, "request raised");
    trst_n = 1'b0;
    #(TckHalf);
    tck = 1'b0;
    trst_n = 1'b1;
    tap_idle(4);
    wait_clk(20);
    check(pops_seen == count_before, "request dropped before the core saw it is not performed");
    access_select();
    tap_poll(value);
    check(value[CapLost] && !value[CapReady], "lost after trst_n");

    // Test-Logic-Reset after the core performed a POP
    count_before = pops_seen;
    tap_scan(1'b1, 1'b1, REG_FIFO_POP, '0, value);
    tap_idle(2);
    tap_logic_reset();
    wait_clk(20);
    access_select();
    tap_poll(value);
    check(value[CapLost], "lost after a reset that followed the access");
    tap_idle(10);
    check(pops_seen == count_before + 1 && fifo_queue.size() == 1, "POP performed exactly once");
    tap_read_expect(REG_FIFO_STATUS, 32'd1, "one record left");
    fifo_queue.delete();

    // trst_n held over TCK rising edges while the core performs a slow read
    collar_delay = 600;
    count_before = collar_requests;
    tap_scan(1'b1, 1'b0, REG_COLLAR_WINDOW + 16'd12, '0, value);
    tap_idle(3);
    check(collar_requests == count_before + 1, "slow read in flight before trst_n");
    trst_n = 1'b0;
    tap_step(1'b1, 1'b0, unused);
    tap_step(1'b1, 1'b0, unused);
    trst_n = 1'b1;
    tap_idle(2);
    access_select();
    tap_poll(value);
    check(value[CapLost] && !value[CapReady], "lost after trst_n over TCK edges");
    wait (collar_requests == count_before + 1 && !collar_busy);
    tap_idle(10);
    tap_poll(value);
    check(!value[CapLost] && !value[CapReady], "lost reported once, dropped result never shown");
    check(collar_requests == count_before + 1, "read dropped by trst_n performed once");
    collar_delay = 12;

    // trst_n right after the falling edge in Update-DR, where the POP starts
    for (int n = 0; n < 2; n++) fifo_queue.push_back(make_record(n));
    count_before = pops_seen;
    tap_scan_to_update(1'b1, 1'b1, REG_FIFO_POP, '0);
    #100;
    trst_n = 1'b0;
    tap_step(1'b1, 1'b0, unused);
    trst_n = 1'b1;
    tap_idle(4);
    wait_clk(20);
    check(pops_seen == count_before, "POP the core never saw is not performed");
    access_select();
    tap_poll(value);
    check(value[CapLost] && !value[CapReady], "lost after trst_n in Update-DR");
    tap_read_expect(REG_FIFO_STATUS, 32'd2, "both records left");
    fifo_queue.delete();
  endtask

  task automatic test_core_reset_mid_access();
    logic [63:0] value;
    $display("-- core reset in mid-access");
    access_select();
    collar_delay = 600;
    count_before = collar_requests;
    tap_scan(1'b1, 1'b0, REG_COLLAR_WINDOW + 16'd20, '0, value);
    tap_idle(4);
    check(collar_requests == count_before + 1, "slow access in flight");
    core_reset(20);
    polls = 0;
    do begin
      tap_poll(value);
      polls++;
    end while (!value[CapReady] && polls < 50);
    check(value[CapReady] && value[CapLost], "access over a core reset completes as lost");
    check(collar_requests == count_before + 1, "no access replayed after the core reset");
    collar_delay = 12;
    tap_read_expect(REG_ID, IdValue, "TAP access after a core reset, no TAP reset");

    // Start scanned while the core is in reset
    @(negedge clk);
    rst_n = 1'b0;
    status_scan(value);
    check(!value[31], "STATUS shows the core in reset");
    access_select();
    tap_scan(1'b1, 1'b1, REG_TOGGLE_BUDGET, 32'h99, value);
    tap_poll(value);
    check(!value[CapReady], "not ready while the core is in reset");
    tap_poll(value);
    check(!value[CapReady], "still not ready");
    rst_n = 1'b1;
    polls = 0;
    do begin
      tap_poll(value);
      polls++;
    end while (!value[CapReady] && polls < 50);
    check(value[CapReady] && value[CapLost], "start during core reset answered as lost");
    apb_expect(REG_TOGGLE_BUDGET, 32'(CFG.toggle_budget), "start during core reset not performed");
    tap_write_expect(REG_TOGGLE_BUDGET, 32'h99, 1'b0, "TAP works again after the core reset");
    apb_expect(REG_TOGGLE_BUDGET, 32'h99, "write after the core reset performed");
  endtask

  // A toggle handshake would replay or invent an access depending on the parity of the accesses
  task automatic test_reset_parity();
    logic [63:0] value;
    $display("-- resets after an odd and an even number of TAP accesses");
    access_select();
    for (int n = 1; n <= 2; n++) begin
      for (int r = 0; r < 3; r++) fifo_queue.push_back(make_record(r));
      for (int i = 0; i < n - 1; i++) tap_read_expect(REG_ID, IdValue, "TAP read before POP");
      tap_write_expect(REG_FIFO_POP, 32'h0, 1'b0, "TAP POP before the TAP reset");
      count_before = pops_seen;
      tap_logic_reset();
      access_select();
      tap_poll(value);
      check(!value[CapLost] && !value[CapReady],
            "TAP reset with nothing outstanding reports nothing");
      trst_n = 1'b0;
      #(TckHalf);
      trst_n = 1'b1;
      tap_idle(2);
      access_select();
      tap_poll(value);
      check(!value[CapLost] && !value[CapReady], "trst_n with nothing outstanding reports nothing");
      wait_clk(20);
      check(pops_seen == count_before && fifo_queue.size() == 2, $sformatf(
            "no POP replayed after a TAP reset, %0d accesses", n));

      for (int i = 0; i < n - 1; i++) tap_read_expect(REG_ID, IdValue, "TAP read before write");
      tap_write_expect(REG_HAMMER_COUNT, 32'h33, 1'b0, "TAP write before the core reset");
      count_before = pops_seen;
      core_reset(10);
      tap_idle(20);
      apb_expect(REG_HAMMER_COUNT, 32'd16, $sformatf("no write replayed after a core reset, %0d", n
                 ));
      tap_poll(value);
      check(!value[CapLost] && !value[CapReady],
            "core reset with nothing outstanding reports nothing");
      check(pops_seen == count_before, "no access invented by the core reset");
      fifo_queue.delete();
    end
  endtask

  // Capture-DR from Run-Test/Idle, stopped at the falling edge there
  task automatic tap_to_capture_falling();
    logic unused;
    tap_step(1'b1, 1'b0, unused);
    tap_step(1'b0, 1'b0, unused);
  endtask

  // trst_n pulse with TCK stopped low, released half a period before the next rising edge
  task automatic trst_pulse();
    #(TckHalf / 4);
    trst_n = 1'b0;
    #(TckHalf / 4);
    trst_n = 1'b1;
  endtask

  // Core reset pin with TCK stopped low; the release also comes before the next TCK edge
  task automatic core_reset_pin();
    #(TckHalf / 4);
    rst_n = 1'b0;
    fifo_queue.delete();
    #(TckHalf / 4);
    rst_n = 1'b1;
  endtask

  task automatic expect_capture(input logic lost, input string what);
    logic [63:0] value;
    access_select();
    tap_poll(value);
    check(value[CapLost] == lost && !value[CapReady] && !value[CapError] && !value[CapRejected],
          $sformatf("%s: capture %h, expected lost %0b alone", what, value[3:0], lost));
    tap_poll(value);
    check(value[3:0] == 4'h0, $sformatf("%s: second capture %h", what, value[3:0]));
  endtask

  // Slow collar window read from the TAP, under way at the core
  task automatic slow_read_at_core();
    logic [63:0] value;
    collar_delay = 600;
    access_select();
    count_before = collar_requests;
    tap_scan(1'b1, 1'b0, REG_COLLAR_WINDOW + 16'd24, '0, value);
    tap_idle(3);
    check(collar_requests == count_before + 1, "slow read at the core");
  endtask

  task automatic poll_answer(output logic [63:0] value);
    int polls;
    polls = 0;
    do begin
      tap_poll(value);
      polls++;
    end while (!value[CapReady] && polls < 20);
  endtask

  // Core reset while the core's answer crosses into TCK: reset 1 ns after the TCK edge at which
  // the acknowledge reached the first synchronizer stage, or one or two edges later. From one
  // edge later the answer reaches the take at the first edge after the reset and is kept.
  task automatic answer_crossing_reset(input int later_edges, input logic write);
    logic [63:0] value;
    int edges;
    access_select();
    tap_scan(1'b1, write, write ? REG_HAMMER_COUNT : REG_ID, 32'h55, value);
    edges = 0;
    while (!u_bridge.u_ack_sync.stage[0] && edges < 40) begin
      tap_idle(1);
      edges++;
    end
    check(edges < 40, "answer reached the TCK synchronizer");
    tap_idle(later_edges);
    #1000;
    rst_n = 1'b0;
    fifo_queue.delete();
    tap_idle(3);
    rst_n = 1'b1;
    poll_answer(value);
    if (later_edges < 1) begin
      check(value[CapReady] && value[CapLost] && !value[CapError] && value[CapRdata+:32] == '0,
            $sformatf(
            "reset %0d edges after the answer reached TCK: capture %h rdata %h, expected lost",
            later_edges,
            value[3:0],
            value[CapRdata+:32]
            ));
    end else begin
      check(
          value[CapReady] && !value[CapLost] && !value[CapError]
            && value[CapRdata+:32] == (write ? 32'h0 : IdValue),
          $sformatf(
          "answer taken before the reset: capture %h rdata %h", value[3:0], value[CapRdata+:32]));
    end
    tap_poll(value);
    check(value[3:0] == 4'h0, $sformatf("second capture after the answer reset %h", value[3:0]));
  endtask

  task automatic test_core_reset_answer_crossing();
    logic [63:0] value;
    int edges;
    $display("-- core reset while the answer crosses into TCK");
    for (int later = 0; later < 3; later++) begin
      answer_crossing_reset(later, 1'b0);
      answer_crossing_reset(later, 1'b1);
    end

    // A write answered lost after a first core reset, and a second core reset as that answer crosses
    access_select();
    tap_scan(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h66, value);
    tap_idle(1);
    #1000;
    rst_n = 1'b0;
    fifo_queue.delete();
    tap_idle(3);
    rst_n = 1'b1;
    edges = 0;
    while (!u_bridge.u_ack_sync.stage[0] && edges < 40) begin
      tap_idle(1);
      edges++;
    end
    check(edges < 40, "lost answer reached the TCK synchronizer");
    #1000;
    rst_n = 1'b0;
    fifo_queue.delete();
    tap_idle(3);
    rst_n = 1'b1;
    poll_answer(value);
    check(value[CapReady] && value[CapLost] && !value[CapError] && value[CapRdata+:32] == '0,
          $sformatf(
          "second reset on the lost answer: capture %h rdata %h", value[3:0], value[CapRdata+:32]));
    tap_poll(value);
    check(value[3:0] == 4'h0, $sformatf("second capture after two resets %h", value[3:0]));
  endtask

  task automatic test_tap_capture_reset();
    logic [63:0] value;
    $display("-- TAP reset in Capture-DR");
    // Result held, trst_n in the second half of Capture-DR: no capture happened
    access_select();
    tap_scan(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h66, value);
    tap_idle(8);
    check(u_bridge.held, "result held before the capture");
    tap_to_capture_falling();
    trst_pulse();
    tap_idle(2);
    expect_capture(1'b1, "trst_n before the capture edge drops the held result");
    apb_expect(REG_HAMMER_COUNT, 32'h66, "write held at the reset performed once");

    // Result held, trst_n just after the capture edge: the capture took it
    access_select();
    tap_scan(1'b1, 1'b1, REG_HAMMER_COUNT, 32'h67, value);
    tap_idle(8);
    tap_to_capture_falling();
    tap_step(1'b0, 1'b0, value[0]);
    trst_pulse();
    tap_idle(2);
    expect_capture(1'b0, "trst_n after the capture edge");

    // Lost report pending, trst_n in the second half of Capture-DR
    slow_read_at_core();
    tap_logic_reset();
    access_select();
    tap_to_capture_falling();
    trst_pulse();
    tap_idle(2);
    expect_capture(1'b1, "trst_n before the capture edge keeps the lost report");
    wait (!collar_busy);
    collar_delay = 12;
  endtask

  // Lost report over resets of both domains, one after the other or together
  task automatic test_tap_reset_combinations();
    $display("-- TAP lost report over resets of both domains");
    // Test-Logic-Reset drop, core reset alone, then trst_n
    slow_read_at_core();
    tap_logic_reset();
    core_reset_pin();
    tap_idle(3);
    trst_pulse();
    tap_idle(2);
    expect_capture(1'b1, "Test-Logic-Reset, core reset, trst_n");

    // trst_n drop, then resets alternating three edges apart
    slow_read_at_core();
    trst_pulse();
    for (int i = 0; i < 2; i++) begin
      tap_idle(3);
      core_reset_pin();
      tap_idle(3);
      trst_pulse();
    end
    tap_idle(2);
    expect_capture(1'b1, "trst_n and core resets alternating three edges apart");

    // Test-Logic-Reset inside a core reset
    slow_read_at_core();
    rst_n = 1'b0;
    tap_logic_reset();
    rst_n = 1'b1;
    tap_idle(3);
    expect_capture(1'b1, "Test-Logic-Reset inside a core reset");

    // Separation of two and three edges, in both orders
    for (int edges = 2; edges <= 3; edges++) begin
      string gap;
      gap = $sformatf("%0d edges apart", edges);

      slow_read_at_core();
      trst_pulse();
      tap_idle(edges);
      count_before = collar_requests;
      core_reset_pin();
      tap_idle(4);
      expect_capture(edges >= 3, {"trst_n then core reset ", gap});
      check(collar_requests == count_before, {"no access after trst_n then core reset ", gap});

      slow_read_at_core();
      tap_logic_reset();
      core_reset_pin();
      tap_idle(edges);
      trst_pulse();
      tap_idle(2);
      expect_capture(edges >= 3, {"report, core reset then trst_n ", gap});

      slow_read_at_core();
      count_before = collar_requests;
      core_reset_pin();
      tap_idle(edges);
      trst_pulse();
      tap_idle(2);
      expect_capture(edges >= 3, {"access at a core reset, then trst_n ", gap});
      wait_clk(40);
      check(collar_requests == count_before, {"no access after core reset then trst_n ", gap});
    end

    // Together: overlapping in both orders
    for (int order = 0; order < 2; order++) begin
      slow_read_at_core();
      count_before = collar_requests;
      if (order == 0) begin
        trst_n = 1'b0;
        #(TckHalf / 4);
        rst_n = 1'b0;
        #(TckHalf / 4);
        trst_n = 1'b1;
        rst_n  = 1'b1;
      end else begin
        rst_n = 1'b0;
        #(TckHalf / 4);
        trst_n = 1'b0;
        #(TckHalf / 4);
        trst_n = 1'b1;
        #(TckHalf / 4);
        rst_n = 1'b1;
      end
      tap_idle(4);
      expect_capture(1'b0, $sformatf("trst_n and core reset together, order %0d", order));
      wait_clk(40);
      check(collar_requests == count_before, "no access after resets together");
    end
    collar_delay = 12;
    tap_read_expect(REG_ID, IdValue, "TAP read after the reset combinations");
  endtask

  // trst_n around the core's start of a TAP POP or write. The request rises at the second rising
  // TCK edge after the Update-DR falling edge; the sweep runs from one cycle before it to four after.
  task automatic test_tap_reset_started();
    logic [31:0] rdata;
    logic error;
    int alone;
    int started_before;
    int apb_waits;
    logic [31:0] hammer;
    logic [31:0] written;
    logic performed;
    tap_access_t issued;
    int offset;
    logic unused;
    $display("-- trst_n around the core's start of a TAP access");
    apb_transfer(1'b0, REG_ID, '0, 4'h0, rdata, error);
    alone = last_waits;
    for (int kind = 0; kind < 2; kind++) begin
      string outcomes;
      string name;
      outcomes = "";
      if (kind == 0) name = "POP";
      else name = "write";
      for (int step = -4; step <= 16; step++) begin
        string what;
        offset = step * 2 * int'(ClkHalf) / 4;
        what   = $sformatf("trst_n %0d ps after the request edge, %s", offset, name);
        fifo_queue.delete();
        for (int n = 0; n < 2; n++) fifo_queue.push_back(make_record(n));
        count_before = pops_seen;
        apb_read(REG_HAMMER_COUNT, hammer);
        written = 32'h0700 + 32'(step + 8);
        issued  = kind == 0 ? {1'b1, REG_FIFO_POP, 32'h0} : {1'b1, REG_HAMMER_COUNT, written};
        access_select();
        started_before = tap_started.size();
        tap_scan_to_update(1'b1, 1'b1, issued.addr, issued.wdata);
        fork
          begin
            for (int i = 0; i < 4; i++) tap_step(1'b0, 1'b0, unused);
          end
          begin
            #(int'(3 * TckHalf) + offset);
            trst_n = 1'b0;
            #500;
            trst_n = 1'b1;
          end
          begin
            #(3 * TckHalf + 8 * ClkHalf + 100);
            apb_transfer(1'b0, REG_ID, '0, 4'h0, rdata, error);
            apb_waits = last_waits;
          end
        join
        wait_clk(20);
        if (kind == 0) begin
          performed = pops_seen != count_before;
          check(pops_seen - count_before <= 1, {what, ": POP performed at most once"});
        end else begin
          apb_read(REG_HAMMER_COUNT, rdata);
          performed = rdata == written;
          check(rdata == written || rdata == hammer, {what, ": HAMMER_COUNT old or written"});
        end
        check(tap_started.size() - started_before == int'(performed), $sformatf(
              "%s: %0d accesses at the register file, performed %0b",
              what,
              tap_started.size() - started_before,
              performed
              ));
        for (int i = started_before; i < tap_started.size(); i++) begin
          check(tap_started[i] == issued, $sformatf(
                "%s: core performed write %0b at %h data %h, issued %h",
                what,
                tap_started[i].write,
                tap_started[i].addr,
                tap_started[i].wdata,
                issued.addr
                ));
        end
        if (step < 0) check(!performed, {what, ": reset before the start, access performed"});
        if (step > 8) check(performed, {what, ": reset after the start, access not performed"});
        if (performed) begin
          check(
              apb_waits > alone && apb_waits <= alone + 3, $sformatf(
              "%s: APB read waited %0d behind the started access, alone %0d", what, apb_waits, alone
              ));
        end else begin
          check(apb_waits == alone, $sformatf(
                "%s: APB read waited %0d with no TAP access, alone %0d", what, apb_waits, alone));
        end
        expect_capture(1'b1, what);
        outcomes = {outcomes, performed ? "P" : "-"};
      end
      $display("%s performed (P) by quarter-cycle step of trst_n from -1 to 4 cycles: %s", name,
               outcomes);
    end
    fifo_queue.delete();
  endtask

`endif

`ifndef AMB_ACCESS_NETWORK
  task automatic test_online();
    logic [31:0] value;
    logic [MAX_COLLARS-1:0] present;
    $display("-- online test registers and commands");
    present = build_collars();
    apb_write(REG_ONLINE_CTRL, 32'hFFFF_FFFF);
    apb_expect(REG_ONLINE_CTRL, 32'h01FF_FFFF, "ONLINE_CTRL keeps bits 24:0");
    apb_write(REG_ONLINE_CTRL, 32'h0000_2100, 1'b0, 4'b0010);
    apb_expect(REG_ONLINE_CTRL, 32'h01FF_21FF, "ONLINE_CTRL strobe byte 1");
    apb_write(REG_ONLINE_CTRL, 32'h0033_0123);
    apb_write(REG_ONLINE_MASK_LO, 32'hFFFF_FFFF);
    apb_write(REG_ONLINE_MASK_HI, 32'hFFFF_FFFF);
    apb_expect(REG_ONLINE_MASK_LO, present[31:0], "ONLINE_MASK_LO, absent collars read 0");
    apb_expect(REG_ONLINE_MASK_HI, present[63:32], "ONLINE_MASK_HI, absent collars read 0");
    apb_write(REG_ONLINE_MASK_LO, 32'h8000_0005);
    apb_write(REG_ONLINE_MASK_HI, 32'h0000_0001);
    check(online_rate == 16'd16 && online_threshold == 8'd4 && online_mask == '0,
          "shadow writes leave the active online controls");

    // Start: the shadows go out with the command
    count_before = starts_seen;
    apb_write(REG_CMD, 32'(CMD_ONLINE_START));
    wait_clk(2);
    check(starts_seen == count_before + 1, "ONLINE_START reaches the controller once");
    check(rate_at_start == 16'h0123 && threshold_at_start == 8'h33 && !scrub_at_start,
          "ONLINE_START latches rate, threshold and the transparent mode");
    check(mask_at_start == ({32'h1, 32'h8000_0005} & present), "ONLINE_START latches the mask");
    status_bit_expect(ST_ONLINE_ACTIVE, 1'b1, "online enabled");
    apb_write(REG_ONLINE_CTRL, 32'h0007_0009);
    apb_write(REG_ONLINE_MASK_LO, 32'h0000_0003);
    apb_write(REG_ONLINE_MASK_HI, 32'h0000_0000);
    apb_expect(REG_ONLINE_CTRL, 32'h0007_0009, "ONLINE_CTRL shadow written while enabled");
    apb_expect(REG_ONLINE_MASK_LO, 32'h3 & present[31:0], "ONLINE_MASK_LO shadow while enabled");
    check(
        online_rate == 16'h0123 && online_threshold == 8'h33
          && online_mask == ({32'h1, 32'h8000_0005} & present),
        "shadow writes while enabled leave the active controls");

    // Online status fields
    online_error = 1'b1;
    online_first_collar = COLLAR_ID_W'(NumCollars - 1);
    online_passes = 16'hBEEF;
    apb_expect(REG_ONLINE_STATUS, {16'hBEEF, 8'd0, 6'(NumCollars - 1), 2'b11},
               "ONLINE_STATUS fields");

    // Rejections while enabled; FIFO_CLEAR is accepted
    apb_write(REG_ERR_STATUS, 32'hF);
    reject_all_but_abort("while online test is enabled", 1'b0, 1'b0);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED, "APB rejections while online");
    access_select();
    tap_write_expect(REG_CMD, 32'(CMD_RUN), 1'b1, "TAP RUN while online test is enabled");
    tap_write_expect(REG_CMD, 32'(CMD_FUSE_LOAD), 1'b1, "TAP FUSE_LOAD while online enabled");
    apb_expect(REG_ERR_STATUS, 32'h3, "TAP rejections while online");
    apb_write(REG_ERR_STATUS, 32'hF);
    count_before = clears_seen;
    apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR));
    wait_clk(2);
    check(clears_seen == count_before + 1, "FIFO_CLEAR accepted while online test is enabled");

    // Stop: enabled until every collar has released, and commands stay rejected meanwhile
    online_release = 60;
    count_before   = stops_seen;
    apb_write(REG_CMD, 32'(CMD_ONLINE_STOP));
    wait_clk(2);
    check(stops_seen == count_before + 1, "ONLINE_STOP reaches the controller once");
    status_bit_expect(ST_ONLINE_ACTIVE, 1'b1, "online enabled until the collars release");
    count_before = runs_seen;
    apb_write(REG_CMD, 32'(CMD_RUN), 1'b1);
    apb_write(REG_CMD, 32'(CMD_ONLINE_START), 1'b1);
    check(runs_seen == count_before, "RUN rejected while the collars release");
    wait (!online_active);
    wait_clk(2);
    status_bit_expect(ST_ONLINE_ACTIVE, 1'b0, "online disabled after the release");
    count_before = stops_seen;
    apb_write(REG_CMD, 32'(CMD_ONLINE_STOP));
    wait_clk(3);
    check(stops_seen == count_before, "ONLINE_STOP with the test not running has no effect");
    apb_write(REG_ERR_STATUS, 32'hF);

    // A second start takes the shadows written meanwhile
    count_before = starts_seen;
    tap_write_expect(REG_CMD, 32'(CMD_ONLINE_START), 1'b0, "TAP ONLINE_START");
    wait_clk(2);
    check(starts_seen == count_before + 1, "TAP ONLINE_START reaches the controller");
    check(
        rate_at_start == 16'h0009 && threshold_at_start == 8'h07 && mask_at_start == (64'h3 & present),
        "second ONLINE_START latches the new shadows");
    online_release = 5;
    apb_write(REG_CMD, 32'(CMD_ONLINE_STOP));
    wait (!online_active);
    wait_clk(2);
    online_error = 1'b0;
    online_first_collar = '0;
    online_passes = '0;
    apb_expect(REG_ERR_STATUS, 32'd0, "no error left by the online sequence");
    online_release = 20;
  endtask

  // SCRUB MODE
  task automatic online_stop_and_release();
    online_release = 5;
    apb_write(REG_CMD, 32'(CMD_ONLINE_STOP));
    wait (!online_active);
    wait_clk(2);
    online_release = 20;
  endtask

  task automatic online_mask_write(input logic [MAX_COLLARS-1:0] mask);
    apb_write(REG_ONLINE_MASK_LO, mask[31:0]);
    apb_write(REG_ONLINE_MASK_HI, mask[63:32]);
  endtask

  // ONLINE_CTRL bit 24 is the mode, latched with the other shadows by ONLINE_START. A start in
  // scrub mode whose mask selects a collar without ECC is a rejected command from either master.
  task automatic test_scrub_mode();
    logic [MAX_COLLARS-1:0] present;
    logic [MAX_COLLARS-1:0] ecc_collars;
    logic [MAX_COLLARS-1:0] plain_collars;
    logic [MAX_COLLARS-1:0] plain_pick;
    logic [MAX_COLLARS-1:0] mixed;
    $display("-- scrub mode bit, and scrub starts on collars with and without ECC");
    present = build_collars();
    for (int c = 0; c < int'(MAX_COLLARS); c++) ecc_collars[c] = collar_has_ecc(c);
    plain_collars = present & ~ecc_collars;
    plain_pick = '0;
    for (int c = 0; c < int'(MAX_COLLARS); c++) begin
      if (plain_collars[c]) begin
        plain_pick = '0;
        plain_pick[c] = 1'b1;
      end
    end
    mixed = ecc_collars | plain_pick;

    // Mode bit from both masters
    apb_write(REG_ONLINE_CTRL, 32'h0100_0042);
    apb_expect(REG_ONLINE_CTRL, 32'h0100_0042, "ONLINE_CTRL scrub mode");
    access_select();
    tap_read_expect(REG_ONLINE_CTRL, 32'h0100_0042, "TAP read of ONLINE_CTRL in scrub mode");
    apb_write(REG_ONLINE_CTRL, 32'h0000_0000, 1'b0, 4'b1000);
    apb_expect(REG_ONLINE_CTRL, 32'h0000_0042, "strobe byte 3 clears the mode");
    apb_write(REG_ONLINE_CTRL, 32'hFF00_0000, 1'b0, 4'b1000);
    apb_expect(REG_ONLINE_CTRL, 32'h0100_0042, "strobe byte 3 keeps bit 24 alone");
    apb_write(REG_ONLINE_CTRL, 32'hFF00_FFFF, 1'b0, 4'b0011);
    apb_expect(REG_ONLINE_CTRL, 32'h0100_FFFF, "strobes of bytes 0 and 1 keep the mode");
    tap_write_expect(REG_ONLINE_CTRL, 32'h0006_0011, 1'b0, "TAP write of the transparent mode");
    apb_expect(REG_ONLINE_CTRL, 32'h0006_0011, "ONLINE_CTRL after the TAP write of mode 0");
    tap_write_expect(REG_ONLINE_CTRL, 32'hFF05_0021, 1'b0, "TAP write of the scrub mode");
    apb_expect(REG_ONLINE_CTRL, 32'h0105_0021, "ONLINE_CTRL after the TAP write of mode 1");
    tap_read_expect(REG_ONLINE_CTRL, 32'h0105_0021, "TAP read of the TAP-written mode");
    check(!online_scrub, "mode shadow writes leave the active mode");

    // Scrub starts that select a collar without ECC
    apb_write(REG_ERR_STATUS, 32'hF);
    if (plain_collars == '0) begin
      $display("NOTE build %0d has no collar without ECC, no scrub start to reject", BUILD);
    end else begin
      online_mask_write(mixed);
      count_before = starts_seen;
      apb_write(REG_CMD, 32'(CMD_ONLINE_START), 1'b1);
      wait_clk(3);
      check(starts_seen == count_before,
            "APB scrub start with a collar without ECC starts nothing");
      apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED, "APB scrub start rejected");
      status_bit_expect(ST_ONLINE_ACTIVE, 1'b0, "online not enabled by a rejected scrub start");
      apb_write(REG_ERR_STATUS, 32'hF);
      online_mask_write(plain_pick);
      tap_write_expect(REG_CMD, 32'(CMD_ONLINE_START), 1'b1,
                       "TAP scrub start with a collar without ECC");
      wait_clk(3);
      check(starts_seen == count_before,
            "TAP scrub start with a collar without ECC starts nothing");
      apb_expect(REG_ERR_STATUS, 32'd1 << ERR_TAP_CMD_REJECTED, "TAP scrub start rejected");
      status_bit_expect(ST_ONLINE_ACTIVE, 1'b0, "online not enabled by a rejected TAP start");
      check(!online_scrub && online_rate == 16'h0009 && online_mask == (64'h3 & present),
            "rejected scrub starts leave the active controls");
      apb_write(REG_ERR_STATUS, 32'hF);
    end

    // Scrub start on ECC collars only, with mask bits of absent collars dropped when written
    online_mask_write(ecc_collars | ~present);
    apb_expect(REG_ONLINE_MASK_LO, ecc_collars[31:0], "ONLINE_MASK_LO of the ECC collars");
    apb_expect(REG_ONLINE_MASK_HI, ecc_collars[63:32], "ONLINE_MASK_HI of the ECC collars");
    count_before = starts_seen;
    apb_write(REG_CMD, 32'(CMD_ONLINE_START));
    wait_clk(2);
    check(starts_seen == count_before + 1, "APB scrub start on ECC collars reaches the controller");
    check(
        scrub_at_start && rate_at_start == 16'h0021 && threshold_at_start == 8'h05
          && mask_at_start == ecc_collars,
        "scrub start latches the mode, rate, threshold and mask");
    status_bit_expect(ST_ONLINE_ACTIVE, 1'b1, "online enabled in scrub mode");
    apb_write(REG_ONLINE_CTRL, 32'h0005_0021);
    check(online_scrub, "mode shadow write while enabled leaves the active scrub mode");
    online_stop_and_release();
    apb_expect(REG_ERR_STATUS, 32'd0, "accepted APB scrub start sets no error");

    // The same from the TAP
    tap_write_expect(REG_ONLINE_CTRL, 32'h0108_0003, 1'b0, "TAP write of scrub mode, rate 3");
    count_before = starts_seen;
    tap_write_expect(REG_CMD, 32'(CMD_ONLINE_START), 1'b0, "TAP scrub start on ECC collars");
    wait_clk(2);
    check(starts_seen == count_before + 1, "TAP scrub start on ECC collars reaches the controller");
    check(
        scrub_at_start && rate_at_start == 16'h0003 && threshold_at_start == 8'h08
          && mask_at_start == ecc_collars,
        "TAP scrub start latches the mode, rate, threshold and mask");
    online_stop_and_release();
    apb_expect(REG_ERR_STATUS, 32'd0, "accepted TAP scrub start sets no error");

    // A transparent start with the mask that scrub mode rejects
    apb_write(REG_ONLINE_CTRL, 32'h0009_0007);
    online_mask_write(mixed);
    count_before = starts_seen;
    apb_write(REG_CMD, 32'(CMD_ONLINE_START));
    wait_clk(2);
    check(starts_seen == count_before + 1, "transparent start with a collar without ECC accepted");
    check(
        !scrub_at_start && !online_scrub && rate_at_start == 16'h0007
          && threshold_at_start == 8'h09 && mask_at_start == mixed,
        "transparent start latches mode 0 and the mask");
    online_stop_and_release();
    tap_write_expect(REG_ONLINE_CTRL, 32'h0009_0007, 1'b0, "TAP write of mode 0");
    tap_write_expect(REG_CMD, 32'(CMD_ONLINE_START), 1'b0, "TAP transparent start, same mask");
    wait_clk(2);
    check(starts_seen == count_before + 2 && !scrub_at_start && mask_at_start == mixed,
          "TAP transparent start with a collar without ECC accepted");
    online_stop_and_release();
    apb_expect(REG_ERR_STATUS, 32'd0, "no error left by the scrub mode sequence");
  endtask

  task automatic test_fuse();
    logic [31:0] value;
    $display("-- fuse status, repair commands and their busy rules");
    fuse_err = FUSE_ERR_RECORD;
    fuse_records = 10'h2A5;
    fuse_programmed = 1'b1;
    fuse_cycles = 32'h0000_0ABC;
    apb_expect(REG_FUSE_STATUS, {6'd0, 10'h2A5, 8'd0, 4'd5, 1'b1, 1'b0, 2'(FUSE_BLANK)},
               "FUSE_STATUS fields");
    apb_expect(REG_FUSE_CYCLES, 32'hABC, "FUSE_CYCLES");
    fuse_verify_valid = 1'b1;
    fuse_verify_addr  = 10'h2C3;
    apb_expect(REG_FUSE_VERIFY, 32'h8000_02C3, "FUSE_VERIFY fields");
    fuse_verify_valid = 1'b0;
    fuse_verify_addr = '0;

    // REPAIR_APPLY keeps the command path busy until the controller ends. The TAP scans below
    // take about 500 cycles each.
    fuse_op_length = 4000;
    count_before = applies_seen;
    apb_write(REG_CMD, 32'(CMD_REPAIR_APPLY));
    wait_clk(2);
    check(applies_seen == count_before + 1, "REPAIR_APPLY reaches the controller once");
    apb_read(REG_STATUS, value);
    check(value[ST_FUSE_BUSY] && !value[ST_BUSY], "STATUS fuse busy during an apply, not BUSY");
    apb_read(REG_FUSE_STATUS, value);
    check(value[2], "FUSE_STATUS busy during an apply");
    reject_all_but_abort("during REPAIR_APPLY", 1'b1);
    access_select();
    tap_write_expect(REG_CMD, 32'(CMD_FUSE_PROGRAM), 1'b1, "TAP FUSE_PROGRAM during an apply");
    apb_expect(REG_ERR_STATUS, 32'h3, "apply rejections from both masters");
    apb_write(REG_ERR_STATUS, 32'hF);
    count_before = aborts_seen;
    apb_write(REG_CMD, 32'(CMD_ABORT));
    wait_clk(2);
    check(aborts_seen == count_before + 1, "ABORT accepted during an apply");
    wait (!fuse_busy);
    wait_clk(3);
    count_before = clears_seen;
    apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR));
    wait_clk(2);
    check(clears_seen == count_before + 1, "command path free after the apply");

    // FUSE_PROGRAM
    fuse_op_length = 40;
    count_before   = programs_seen;
    tap_write_expect(REG_CMD, 32'(CMD_FUSE_PROGRAM), 1'b0, "TAP FUSE_PROGRAM");
    check(programs_seen == count_before + 1, "FUSE_PROGRAM reaches the controller once");
    wait (!fuse_busy);
    wait_clk(3);

    // FUSE_LOAD: state LOADING, then the outcome
    load_result  = FUSE_APPLIED;
    count_before = loads_seen;
    apb_write(REG_CMD, 32'(CMD_FUSE_LOAD));
    wait_clk(2);
    check(loads_seen == count_before + 1, "FUSE_LOAD reaches the controller once");
    apb_read(REG_STATUS, value);
    check(value[ST_FUSE_STATE+:2] == FUSE_LOADING && value[ST_FUSE_BUSY], "STATUS during a load");
    reject_all_but_abort("during FUSE_LOAD", 1'b1);
    wait (!fuse_busy);
    wait_clk(3);
    apb_read(REG_STATUS, value);
    check(value[ST_FUSE_STATE+:2] == FUSE_APPLIED && !value[ST_FUSE_BUSY], "STATUS after a load");
    count_before = runs_seen;
    run_length   = 10;
    apb_write(REG_CMD, 32'(CMD_RUN));
    wait_clk(2);
    check(runs_seen == count_before + 1, "RUN accepted after the load");
    wait (!sched_busy);
    wait_clk(4);
    run_length = 40;
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_write(REG_INT_STATUS, 32'h3F);
    fuse_op_length = 30;
    load_result = FUSE_BLANK;
    apb_write(REG_CMD, 32'(CMD_FUSE_LOAD));
    wait_clk(2);
    wait (!fuse_busy);
    wait_clk(3);
    apb_read(REG_STATUS, value);
    check(value[ST_FUSE_STATE+:2] == FUSE_BLANK, "STATUS after a load of a blank array");
    fuse_err = FUSE_ERR_NONE;
    fuse_records = '0;
    fuse_programmed = 1'b0;
    fuse_cycles = '0;
  endtask

  // The command path is not busy during the power-up load, but test, online and fuse commands
  // wait for its end.
  task automatic test_powerup_load();
    logic [31:0] value;
    $display("-- commands during the power-up load");
    powerup_length = 400;
    core_reset(5);
    wait (core_rst_n);
    apb_read(REG_STATUS, value);
    check(value[ST_FUSE_STATE+:2] == FUSE_LOADING && value[ST_FUSE_BUSY] && !value[ST_BUSY],
          "STATUS during the power-up load");
    reject_all_but_abort("during the power-up load", 1'b0, 1'b0);
    count_before = clears_seen;
    apb_write(REG_CMD, 32'(CMD_FIFO_CLEAR));
    wait_clk(2);
    check(clears_seen == count_before + 1, "FIFO_CLEAR accepted during the power-up load");
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED, "power-up load rejections");
    check(fuse_busy, "power-up load still running");
    wait (!fuse_busy);
    wait_clk(3);
    count_before = runs_seen;
    run_length   = 10;
    apb_write(REG_CMD, 32'(CMD_RUN));
    wait_clk(2);
    check(runs_seen == count_before + 1, "RUN accepted after the power-up load");
    wait (!sched_busy);
    wait_clk(4);
    run_length = 40;
    apb_write(REG_ERR_STATUS, 32'hF);
    apb_write(REG_INT_STATUS, 32'h3F);
    powerup_length = 12;
  endtask

  task automatic test_analysis_status();
    $display("-- COLLAR_STATUS analysis bits");
    collar_repair_needed  = ~analysis_pattern(0) & build_collars();
    collar_not_repairable = '0;
    for (int c = 0; c <= int'(NumCollars) && c < int'(MAX_COLLARS); c++) begin
      apb_expect(REG_COLLAR_STATUS + 16'(4 * c),
                 (c < int'(NumCollars)) ? {28'd0, 1'b0, c % 2 == 1, c % 3 == 1, 1'b1} : 32'd0,
                 $sformatf("COLLAR_STATUS %0d follows the analysis levels", c));
    end
    collar_repair_needed  = analysis_pattern(0);
    collar_not_repairable = analysis_pattern(1);
  endtask

  task automatic test_same_cycle();
    logic [63:0] value;
    logic [31:0] data;
    logic error;
    $display("-- TAP and APB in one cycle");
    access_select();
    run_length   = 400;
    count_before = runs_seen;
    fork
      begin
        tap_scan(1'b1, 1'b1, REG_CMD, 32'(CMD_RUN), value);
        tap_idle(4);
      end
      apb_at_tap_request(1'b1, REG_CMD, 32'(CMD_RUN), data, error);
    join
    check(error, "APB command in the TAP's cycle is rejected");
    polls = 0;
    do begin
      tap_poll(value);
      polls++;
    end while (!value[CapReady] && polls < 50);
    check(value[CapReady] && !value[CapError], "TAP command taken");
    check(runs_seen == count_before + 1, "one RUN performed");
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED, "APB rejection flagged");
    apb_write(REG_CMD, 32'(CMD_ABORT));
    apb_write(REG_ERR_STATUS, 32'hF);
    wait_clk(4);

    // A command that leaves the scheduler idle shows the same rule
    count_before = clears_seen;
    fork
      begin
        tap_scan(1'b1, 1'b1, REG_CMD, 32'(CMD_FIFO_CLEAR), value);
        tap_idle(4);
      end
      apb_at_tap_request(1'b1, REG_CMD, 32'(CMD_FIFO_CLEAR), data, error);
    join
    check(error, "APB FIFO_CLEAR in the TAP's cycle is rejected");
    tap_poll(value);
    check(value[CapReady] && !value[CapError], "TAP FIFO_CLEAR taken");
    check(clears_seen == count_before + 1, "one FIFO_CLEAR performed");
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_APB_CMD_REJECTED, "APB rejection flagged again");
    apb_write(REG_ERR_STATUS, 32'hF);

    // Two reads in one cycle: the APB waits
    fork
      begin
        tap_scan(1'b1, 1'b0, REG_ID, '0, value);
        tap_idle(4);
      end
      apb_at_tap_request(1'b0, REG_BUILD_INFO, '0, data, error);
    join
    check(!error && last_waits > 1, $sformatf("APB read waits behind the TAP, %0d", last_waits));
    check_value(
        data, {
        5'd0, CFG.link_stages, CFG.fifo_depth, CFG.num_groups, CFG.num_slots, 1'b0, CFG.num_collars
        }, "APB read data after waiting");
    tap_poll(value);
    check(value[CapReady], "TAP read done");
    check_value(value[CapRdata+:32], IdValue, "TAP read data");
    run_length = 40;
  endtask

  // ECC REGISTERS
  // Lane geometry of the ECC field, from the interface specification
  function automatic int lane_data_bits(input amb_ecc_e ecc);
    case (ecc)
      ECC_D16:  return 16;
      ECC_D32:  return 32;
      ECC_D64:  return 64;
      ECC_D128: return 128;
      default:  return 0;
    endcase
  endfunction

  function automatic int lane_check_bits(input amb_ecc_e ecc);
    case (ecc)
      ECC_D16:  return 6;
      ECC_D32:  return 7;
      ECC_D64:  return 8;
      ECC_D128: return 9;
      default:  return 0;
    endcase
  endfunction

  function automatic logic collar_has_ecc(input int c);
    return (c < int'(NumCollars)) && (lane_data_bits(CFG.shape[c].ecc) != 0);
  endfunction

  function automatic int lane_bits(input int c);
    return lane_data_bits(CFG.shape[c].ecc) + lane_check_bits(CFG.shape[c].ecc);
  endfunction

  function automatic int lane_count(input int c);
    return int'(CFG.shape[c].data_bits) / lane_bits(c);
  endfunction

  // ECC_INJECT: [5:0] collar, [8:6] lane, [10:9] position valid, [23:16] and [31:24] positions
  function automatic logic [31:0] inject_word(
      input int collar, input int lane, input logic [1:0] valid, input int pos0, input int pos1);
    return {8'(pos1), 8'(pos0), 5'd0, valid, 3'(lane), 6'(collar)};
  endfunction

  function automatic amb_ecc_inject_t inject_fields(input logic [31:0] data);
    amb_ecc_inject_t v;
    v.lane = data[8:6];
    v.pos_valid = data[10:9];
    v.pos[0] = data[23:16];
    v.pos[1] = data[31:24];
    return v;
  endfunction

  // A legal ECC_CAPTURE or ECC_INJECT write sends one pulse to its collar alone, which reaches the
  // collar over the build's link stages within 8 cycles of the access phase (the hub adds no
  // register between the register file and the link). An illegal one answers pslverr, sets
  // ERR_ILLEGAL_WRITE and sends nothing.
  task automatic ecc_command(input logic inject, input logic [31:0] data, input logic [3:0] strobe,
                             input logic legal, input string what);
    int pulses_before;
    longint access_cycle;
    longint arrival;
    ecc_pulse_t pulse;
    amb_ecc_inject_t held;
    logic [MAX_COLLARS-1:0] target;
    held = ecc_inject;
    pulses_before = ecc_pulses.size();
    apb_write(inject ? REG_ECC_INJECT : REG_ECC_CAPTURE, data, !legal, strobe);
    access_cycle = last_access_cycle;
    check(last_waits == 1, $sformatf("%s: %0d wait states, expected one", what, last_waits));
    wait_clk(8);
    target = '0;
    target[data[5:0]] = 1'b1;
    if (legal) begin
      check(ecc_pulses.size() == pulses_before + 1, $sformatf(
            "%s: %0d pulses, expected one", what, ecc_pulses.size() - pulses_before));
      if (ecc_pulses.size() == pulses_before + 1) begin
        pulse   = ecc_pulses[pulses_before];
        arrival = pulse.cycle - access_cycle + longint'(CFG.link_stages);
        check(pulse.inject == inject, {what, ": pulse kind"});
        check(pulse.collars == target, $sformatf(
              "%s: pulse to collars %h, expected %h", what, pulse.collars, target));
        check(arrival <= 8, $sformatf(
              "%s: reaches the collar %0d cycles after the access phase", what, arrival));
        if (inject) check(pulse.value == inject_fields(data), {what, ": injection fields"});
      end
      apb_expect(REG_ERR_STATUS, 32'd0, {what, ": no error bit"});
    end else begin
      check(ecc_pulses.size() == pulses_before, $sformatf(
            "%s: %0d pulses, expected none", what, ecc_pulses.size() - pulses_before));
      check(ecc_inject == held, {what, ": injection fields unchanged"});
      apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, {what, ": ERR_ILLEGAL_WRITE"});
      apb_write(REG_ERR_STATUS, 32'hF);
    end
  endtask

  // ECC_CAPTURE and, with psel held, a collar window read in the next setup phase
  task automatic capture_then_window(input int collar, input int word, output logic [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_ECC_CAPTURE;
    pwdata = 32'(collar);
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    last_access_cycle = cycle_count;
    while (!pready) @(negedge clk);
    check(!pslverr, "capture pulses_before the window read");
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_COLLAR_WINDOW + 16'(16'h0100 * collar) + 16'(4 * word);
    pstrb   = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    while (!pready && last_waits < 2000) begin
      @(negedge clk);
      last_waits++;
    end
    check(pready && !pslverr, "window read after the capture");
    rdata = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_ecc_registers();
    logic [31:0] value;
    logic [63:0] captured;
    logic [MAX_COLLARS-1:0] present;
    logic [MAX_COLLARS-1:0] pattern;
    longint access_cycle;
    int first_ecc;
    int first_plain;
    int lanes;
    int width;
    int pulses_before;
    int polls;
    int shape_ecc[];
    $display("-- ECC registers");
    present = build_collars();
    first_ecc = -1;
    first_plain = -1;
    for (int c = int'(NumCollars) - 1; c >= 0; c--) begin
      if (collar_has_ecc(c)) first_ecc = c;
      else first_plain = c;
    end

    // Reset values and the page around the registers
    apb_expect(REG_ECC_CE_THRESHOLD, 32'd0, "ECC_CE_THRESHOLD at reset");
    check(ecc_ce_threshold == '0, "threshold to the collars at reset");
    apb_expect(REG_ECC_CAPTURE, 32'd0, "ECC_CAPTURE reads 0");
    apb_expect(REG_ECC_INJECT, 32'd0, "ECC_INJECT reads 0");
    apb_expect(REG_ECC_VALID_LO, 32'd0, "ECC_VALID_LO at reset");
    apb_expect(REG_ECC_VALID_HI, 32'd0, "ECC_VALID_HI at reset");
    check(last_waits == 1, $sformatf("one wait state on ECC_VALID_HI, seen %0d", last_waits));
    apb_expect(REG_ECC_CE_THRESHOLD, 32'd0, "ECC_CE_THRESHOLD read again");
    check(last_waits == 1, $sformatf("one wait state on ECC_CE_THRESHOLD, seen %0d", last_waits));
    apb_read(16'h0F14, value, 1'b1);
    apb_read(16'h0FFC, value, 1'b1);
    apb_write(16'h0F14, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "write beside the ECC registers");
    apb_write(REG_ERR_STATUS, 32'hF);

    // Threshold: byte strobes, bits 31:16 ignored, broadcast within 8 cycles
    apb_write(REG_ECC_CE_THRESHOLD, 32'hFFFF_1234);
    access_cycle = last_access_cycle;
    apb_expect(REG_ECC_CE_THRESHOLD, 32'h1234, "ECC_CE_THRESHOLD keeps bits 15:0");
    check(ecc_ce_threshold == 16'h1234, "threshold to the collars");
    check(threshold_change_cycle - access_cycle + longint'(CFG.link_stages) <= 8, $sformatf(
          "threshold reaches the collars %0d cycles after the access phase",
          threshold_change_cycle - access_cycle + longint'(CFG.link_stages)
          ));
    apb_write(REG_ECC_CE_THRESHOLD, 32'h0000_AB00, 1'b0, 4'b0010);
    apb_expect(REG_ECC_CE_THRESHOLD, 32'hAB34, "ECC_CE_THRESHOLD strobe byte 1");
    apb_write(REG_ECC_CE_THRESHOLD, 32'h0000_11CD, 1'b0, 4'b0001);
    apb_expect(REG_ECC_CE_THRESHOLD, 32'hABCD, "ECC_CE_THRESHOLD strobe byte 0");
    apb_write(REG_ECC_CE_THRESHOLD, 32'h5678_0000, 1'b0, 4'b1100);
    apb_write(REG_ECC_CE_THRESHOLD, 32'h0000_0000, 1'b0, 4'b0000);
    apb_expect(REG_ECC_CE_THRESHOLD, 32'hABCD, "ECC_CE_THRESHOLD upper bytes and no strobe");
    check(ecc_ce_threshold == 16'hABCD, "threshold to the collars after partial writes");
    access_select();
    tap_write_expect(REG_ECC_CE_THRESHOLD, 32'h0000_0042, 1'b0, "TAP write of ECC_CE_THRESHOLD");
    tap_read_expect(REG_ECC_CE_THRESHOLD, 32'h42, "TAP read of ECC_CE_THRESHOLD");
    check(ecc_ce_threshold == 16'h42, "threshold from the TAP");
    apb_expect(REG_ERR_STATUS, 32'd0, "threshold writes are legal");

    // Capture of every collar of the build and beyond it
    for (int c = 0; c < int'(NumCollars); c++) begin
      ecc_command(1'b0, 32'(c), 4'hF, collar_has_ecc(c), $sformatf("ECC_CAPTURE collar %0d", c));
    end
    if (NumCollars < MAX_COLLARS) begin
      ecc_command(1'b0, 32'(NumCollars), 4'hF, 1'b0, "ECC_CAPTURE first collar beyond the build");
      ecc_command(1'b0, 32'd63, 4'hF, 1'b0, "ECC_CAPTURE collar 63 beyond the build");
    end
    if (first_ecc >= 0) begin
      ecc_command(1'b0, 32'hFFFF_FFC0 | 32'(first_ecc), 4'hF, 1'b1,
                  "ECC_CAPTURE ignores bits 31:6");
      ecc_command(1'b0, 32'(first_ecc), 4'b0111, 1'b0, "ECC_CAPTURE strobes 0111");
      ecc_command(1'b0, 32'(first_ecc), 4'b1110, 1'b0, "ECC_CAPTURE strobes 1110");
      ecc_command(1'b0, 32'(first_ecc), 4'b0001, 1'b0, "ECC_CAPTURE strobes 0001");
      ecc_command(1'b0, 32'(first_ecc), 4'b0000, 1'b0, "ECC_CAPTURE without strobes");
    end

    // Injection: lane and position limits of every ECC collar
    for (int c = 0; c < int'(NumCollars); c++) begin
      if (!collar_has_ecc(c)) begin
        ecc_command(1'b1, inject_word(c, 0, 2'b01, 0, 0), 4'hF, 1'b0, $sformatf(
                    "ECC_INJECT collar %0d without ECC", c));
        continue;
      end
      lanes = lane_count(c);
      width = lane_bits(c);
      ecc_command(1'b1, inject_word(c, lanes - 1, 2'b11, width - 1, 0), 4'hF, 1'b1, $sformatf(
                  "ECC_INJECT collar %0d last lane, last and first positions", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b01, width - 1, 255), 4'hF, 1'b1, $sformatf(
                  "ECC_INJECT collar %0d position 1 not valid", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b10, 255, width - 1), 4'hF, 1'b1, $sformatf(
                  "ECC_INJECT collar %0d position 0 not valid", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b11, 3, 3), 4'hF, 1'b1, $sformatf(
                  "ECC_INJECT collar %0d equal positions", c));
      ecc_command(1'b1, inject_word(c, lanes - 1, 2'b00, 255, 255), 4'hF, 1'b1, $sformatf(
                  "ECC_INJECT collar %0d disarm", c));
      ecc_command(1'b1, inject_word(c, lanes, 2'b01, 0, 0), 4'hF, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d lane count", c));
      ecc_command(1'b1, inject_word(c, 7, 2'b00, 0, 0), 4'hF, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d lane 7", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b01, width, 0), 4'hF, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d position 0 at d + k", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b10, 0, width), 4'hF, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d position 1 at d + k", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b11, 0, 255), 4'hF, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d position 1 at 255", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b01, 1, 0), 4'b1011, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d strobes 1011", c));
      ecc_command(1'b1, inject_word(c, 0, 2'b01, 1, 0), 4'b0000, 1'b0, $sformatf(
                  "ECC_INJECT collar %0d without strobes", c));
    end
    if (NumCollars < MAX_COLLARS) begin
      ecc_command(1'b1, inject_word(int'(NumCollars), 0, 2'b01, 0, 0), 4'hF, 1'b0,
                  "ECC_INJECT first collar beyond the build");
      ecc_command(1'b1, inject_word(63, 0, 2'b01, 0, 0), 4'hF, 1'b0,
                  "ECC_INJECT collar 63 beyond the build");
    end

    // The same through the TAP
    if (first_ecc >= 0) begin
      pulses_before = ecc_pulses.size();
      tap_write_expect(REG_ECC_CAPTURE, 32'(first_ecc), 1'b0, "TAP ECC_CAPTURE");
      wait_clk(8);
      check(
          ecc_pulses.size() == pulses_before + 1 && !ecc_pulses[pulses_before].inject
            && ecc_pulses[pulses_before].collars == (64'd1 << first_ecc),
          "TAP capture pulse");
      pulses_before = ecc_pulses.size();
      value = inject_word(first_ecc, lane_count(first_ecc) - 1, 2'b01, 5, 0);
      tap_write_expect(REG_ECC_INJECT, value, 1'b0, "TAP ECC_INJECT");
      wait_clk(8);
      check(
          ecc_pulses.size() == pulses_before + 1 && ecc_pulses[pulses_before].inject
            && ecc_pulses[pulses_before].collars == (64'd1 << first_ecc)
            && ecc_pulses[pulses_before].value == inject_fields(
          value), "TAP injection pulse");
      pulses_before = ecc_pulses.size();
      tap_write_expect(REG_ECC_INJECT, inject_word(first_ecc, 0, 2'b01, lane_bits(first_ecc), 0),
                       1'b1, "TAP ECC_INJECT past the lane");
      wait_clk(8);
      check(ecc_pulses.size() == pulses_before, "no pulse from an illegal TAP injection");
      apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "TAP illegal injection");
      apb_write(REG_ERR_STATUS, 32'hF);
    end
    pulses_before = ecc_pulses.size();
    value = (first_plain >= 0) ? 32'(first_plain) : 32'(NumCollars);
    if (value < 32'(MAX_COLLARS)) begin
      tap_write_expect(REG_ECC_CAPTURE, value, 1'b1, "TAP ECC_CAPTURE of a collar without ECC");
      wait_clk(8);
      check(ecc_pulses.size() == pulses_before, "no pulse from an illegal TAP capture");
      apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "TAP illegal capture");
      apb_write(REG_ERR_STATUS, 32'hF);
    end
    tap_read_expect(REG_ECC_INJECT, 32'd0, "TAP read of ECC_INJECT");

    // A window read right behind a capture leaves after it
    if (first_ecc >= 0) begin
      pulses_before = ecc_pulses.size();
      count_before  = collar_requests;
      capture_then_window(first_ecc, WIN_ECC_FUNC_REC, value);
      check(ecc_pulses.size() == pulses_before + 1, "capture pulse pulses_before the window read");
      check(collar_requests == count_before + 1, "window read request");
      check(
          ecc_pulses.size() == pulses_before + 1 && last_window_cycle > ecc_pulses[pulses_before].cycle,
          "window request after the capture pulse");
      check_value(value, collar_value(first_ecc, int'(WIN_ECC_FUNC_REC)),
                  "window read after the capture");
    end
    check(ecc_window_gap_errors == 0, $sformatf(
          "%0d window requests within a cycle of a capture or arm", ecc_window_gap_errors));

    // Valid bits follow the collars of the build
    pattern   = 64'hA5A5_5A5A_F0F0_0F0F;
    ecc_valid = pattern;
    apb_expect(REG_ECC_VALID_LO, pattern[31:0] & present[31:0], "ECC_VALID_LO pattern");
    apb_expect(REG_ECC_VALID_HI, pattern[63:32] & present[63:32], "ECC_VALID_HI pattern");
    ecc_valid = '1;
    apb_expect(REG_ECC_VALID_LO, present[31:0], "ECC_VALID_LO all set");
    apb_expect(REG_ECC_VALID_HI, present[63:32], "ECC_VALID_HI all set");
    tap_read_expect(REG_ECC_VALID_LO, present[31:0], "TAP read of ECC_VALID_LO");
    ecc_valid = '0;
    ecc_valid[NumCollars-1] = 1'b1;
    apb_expect((NumCollars > 32) ? REG_ECC_VALID_HI : REG_ECC_VALID_LO,
               32'd1 << ((NumCollars - 1) % 32), "ECC_VALID of the last collar");
    ecc_valid = '0;
    apb_expect(REG_ECC_VALID_LO, 32'd0, "ECC_VALID_LO clear");
    apb_write(REG_ECC_VALID_LO, 32'h1, 1'b1);
    apb_write(REG_ECC_VALID_HI, 32'h1, 1'b1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_ILLEGAL_WRITE, "ECC_VALID is read-only");
    apb_write(REG_ERR_STATUS, 32'hF);

    // SHAPE1 ECC field, from the build tables of the specification
    shape_ecc = new[NumCollars];
    foreach (shape_ecc[c]) shape_ecc[c] = 0;
    if (BUILD == BUILD_DEFAULT) begin
      shape_ecc[0] = 3;
      shape_ecc[1] = 3;
      shape_ecc[4] = 2;
      shape_ecc[6] = 3;
      shape_ecc[7] = 2;
    end else if (BUILD == BUILD_ECC) begin
      shape_ecc[0] = 3;
      shape_ecc[1] = 1;
      shape_ecc[2] = 4;
      shape_ecc[3] = 1;
    end
    foreach (shape_ecc[c]) begin
      apb_read(REG_SHAPE1 + 16'(8 * c), value);
      check_value(32'(value[24:22]), 32'(shape_ecc[c]), $sformatf("SHAPE1 %0d ECC field", c));
    end
    if (NumCollars < MAX_COLLARS) begin
      apb_expect(REG_SHAPE1 + 16'(8 * NumCollars), 32'd0, "SHAPE1 beyond the build");
    end

    // A core reset clears the threshold
    apb_write(REG_ECC_CE_THRESHOLD, 32'h0077);
    core_reset(5);
    wait (core_rst_n);
    apb_expect(REG_ECC_CE_THRESHOLD, 32'd0, "ECC_CE_THRESHOLD after a core reset");
    check(ecc_ce_threshold == '0 && ecc_capture == '0 && ecc_inject_arm == '0,
          "ECC outputs after a core reset");
    wait (!fuse_busy);
    wait_clk(3);
  endtask

  task automatic ecc_event(input logic ue);
    @(negedge clk);
    if (ue) evt_ecc_ue = 1'b1;
    else evt_ecc_ce = 1'b1;
    @(negedge clk);
    evt_ecc_ue = 1'b0;
    evt_ecc_ce = 1'b0;
  endtask

  task automatic test_ecc_interrupts();
    logic [63:0] value;
    $display("-- ECC_UE and ECC_CE interrupt bits");
    apb_write(REG_INT_STATUS, 32'hFF);
    apb_write(REG_INT_ENABLE, 32'hFFFF_FFFF);
    apb_expect(REG_INT_ENABLE, 32'hFF, "INT_ENABLE holds eight bits");
    apb_write(REG_INT_ENABLE, 32'd0);
    wait_clk(2);
    check(!irq, "irq low with nothing enabled");

    // Set and W1C, each bit alone
    ecc_event(1'b1);
    wait_clk(2);
    apb_expect(REG_INT_STATUS, 32'd1 << INT_ECC_UE, "ECC_UE set by a pulse");
    ecc_event(1'b0);
    wait_clk(2);
    apb_expect(REG_INT_STATUS, (32'd1 << INT_ECC_UE) | (32'd1 << INT_ECC_CE),
               "ECC_CE set by a pulse");
    check(!irq, "irq low with ECC bits set and not enabled");
    apb_write(REG_INT_STATUS, 32'h40, 1'b0, 4'b0000);
    apb_expect(REG_INT_STATUS, 32'hC0, "W1C without strobe leaves the ECC bits");
    apb_write(REG_INT_STATUS, 32'd1 << INT_ECC_UE);
    apb_expect(REG_INT_STATUS, 32'd1 << INT_ECC_CE, "W1C of ECC_UE leaves ECC_CE");
    apb_write(REG_INT_STATUS, 32'd1 << INT_ECC_CE);
    apb_expect(REG_INT_STATUS, 32'd0, "W1C of ECC_CE");

    // irq from each enabled bit alone
    for (int b = 0; b < 2; b++) begin
      apb_write(REG_INT_ENABLE, 32'd1 << (INT_ECC_UE + b));
      apb_expect(REG_INT_ENABLE, 32'd1 << (INT_ECC_UE + b), "INT_ENABLE ECC bit");
      ecc_event(b == 1);
      wait_clk(3);
      check(!irq, $sformatf("irq low from the other ECC bit, enable bit %0d", INT_ECC_UE + b));
      ecc_event(b == 0);
      wait_clk(3);
      check(irq, $sformatf("irq from INT_STATUS bit %0d", INT_ECC_UE + b));
      apb_write(REG_INT_STATUS, 32'd1 << (INT_ECC_UE + b));
      wait_clk(2);
      check(!irq, $sformatf("irq low after the W1C of bit %0d", INT_ECC_UE + b));
      apb_write(REG_INT_STATUS, 32'hFF);
    end
    apb_write(REG_INT_ENABLE, 32'd0);

    // An event in the cycle of its clearing write is kept
    for (int b = 0; b < 2; b++) begin
      ecc_event(b == 0);
      fork
        apb_write(REG_INT_STATUS, 32'd1 << (INT_ECC_UE + b));
        begin
          do @(negedge clk); while (u_regs.access_state != 2'd1);
          if (b == 0) evt_ecc_ue = 1'b1;
          else evt_ecc_ce = 1'b1;
          @(negedge clk);
          evt_ecc_ue = 1'b0;
          evt_ecc_ce = 1'b0;
        end
      join
      apb_expect(REG_INT_STATUS, 32'd1 << (INT_ECC_UE + b), $sformatf(
                 "ECC event wins over its clear, bit %0d", INT_ECC_UE + b));
      apb_write(REG_INT_STATUS, 32'hFF);
    end

    // The TAP STATUS register carries INT_STATUS bits 7:0 in bits 23:16
    ecc_event(1'b1);
    ecc_event(1'b0);
    status_scan(value);
    check_value(32'(value[23:16]), 32'hC0, "TAP STATUS interrupt bits with ECC_UE and ECC_CE");
    apb_write(REG_INT_STATUS, 32'hFF);
    tap_idle(6);
    status_scan(value);
    check_value(32'(value[23:16]), 32'h00, "TAP STATUS interrupt bits after the clear");
    access_select();
  endtask

`endif

  // The register cases and the network cases are built apart (AMB_ACCESS_NETWORK), so that each
  // C++ compile is smaller and the two can run side by side. Each starts from the reset.
  initial begin
    check(net != null && net == tap_model.net, "bench: network model in place");
    test_reset_and_first_access();
`ifdef AMB_ACCESS_NETWORK
    test_network();
    test_tap_reset_mid_access();
    test_core_reset_mid_access();
    test_reset_parity();
    test_tap_capture_reset();
    test_tap_reset_combinations();
    test_tap_reset_started();
    test_core_reset_answer_crossing();
`else
    test_reset_values();
    test_shadows();
    test_strobes();
    test_errors();
    test_interrupts();
    test_busy_commands();
    test_online();
    test_scrub_mode();
    test_fuse();
    test_analysis_status();
    test_fifo();
    test_collar_window();
    test_tap_basic();
    test_tap_access();
    test_collar_count();
    test_ecc_registers();
    test_ecc_interrupts();
    test_powerup_load();
    test_same_cycle();
`endif
    check(tdo_enable_errors == 0, $sformatf("tdo_en wrong on %0d shift edges", tdo_enable_errors));
    check(tdo_idle_high == 0, $sformatf("tdo high outside a shift state on %0d edges", tdo_idle_high
          ));
    check(tap_model.mismatches == 0 && tap_model.scans > 0, $sformatf(
          "network TDO differs from the model in %0d of %0d scans",
          tap_model.mismatches,
          tap_model.scans
          ));
    check(tdo_unknown == 0, $sformatf("network TDO unknown on %0d shift edges", tdo_unknown));
    check(model_open_starts == 0, $sformatf(
          "the model could not tell whether %0d updates start an access", model_open_starts));
    wait_clk(10);
    if (errors == 0) begin
      $display("PASS tb_access build %0d %s cases: %0d checks", BUILD, Cases, checks);
    end else begin
      $display("FAIL tb_access build %0d %s cases: %0d of %0d checks failed", BUILD, Cases, errors,
               checks);
    end
    $finish;
  end

  initial begin
    #(1_000_000_000);
    $display("FAIL tb_access build %0d %s cases: timeout", BUILD, Cases);
    $finish;
  end

endmodule
