// Hub with the TAP and APB access, the scheduler, the failure FIFO, the repair and online controllers.
module amb_hub
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT),
    localparam int unsigned N = int'(CFG.num_collars)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    output logic                        core_rst_n,
    // TAP
    input  logic                        tck,
    input  logic                        trst_n,
    input  logic                        tms,
    input  logic                        tdi,
    output logic                        tdo,
    output logic                        tdo_en,
    // APB4
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic      [ APB_ADDR_W-1:0] paddr,
    input  logic      [           31:0] pwdata,
    input  logic      [            3:0] pstrb,
    input  logic      [            2:0] pprot,
    output logic      [           31:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output logic                        irq,
    // Fuse array
    output logic                        fuse_req_valid,
    input  logic                        fuse_req_ready,
    output logic                        fuse_req_write,
    output logic      [FUSE_ADDR_W-1:0] fuse_req_addr,
    output logic      [           31:0] fuse_req_wdata,
    input  logic                        fuse_rsp_valid,
    input  logic      [           31:0] fuse_rsp_rdata,
    // Key-on strap and result
    input  logic                        keyon_req,
    output logic                        keyon_done,
    output logic                        keyon_pass,
    // Collar links
    output amb_cmd_t  [          N-1:0] cmd,
    input  amb_rsp_t  [          N-1:0] rsp,
    input  logic      [          N-1:0] fail_valid,
    output logic      [          N-1:0] fail_ready,
    input  amb_fail_t [          N-1:0] fail
);

  // CORE RESET
  amb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // KEY-ON STRAP
  logic keyon_strap;

  amb_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_keyon_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (keyon_req),
      .q    (keyon_strap)
  );

  // TAP, ACCESS NETWORK AND BRIDGE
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
  logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NET_ROOT_SIBS+NET_MAX_BANKS+MAX_COLLARS-1:0] sib_open;  // for benches and formal only
  /* verilator lint_on UNUSEDSIGNAL */
  logic tap_req;
  logic tap_write;
  logic [APB_ADDR_W-1:0] tap_addr;
  logic [31:0] tap_wdata;
  logic tap_done;
  logic [31:0] tap_rdata;
  logic tap_error;
  logic [NET_STATUS_W-1:0] status_word;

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
      .NUM_COLLARS(N)
  ) u_tap_network (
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

  amb_tap_bridge u_tap_bridge (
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

  // REGISTERS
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
  logic keyon_active;
  logic [31:0] run_cycles;
  logic [31:0] keyon_cycles;
  logic evt_timeout;
  logic evt_over_budget;
  amb_fail_t fifo_head;
  logic fifo_head_valid;
  logic [7:0] fifo_count;
  logic [31:0] fifo_overflow;
  logic evt_overflow;
  logic fifo_pop;
  logic fifo_clear;
  logic coll_rd_req;
  logic [COLLAR_ID_W-1:0] coll_rd_collar;
  logic [COLLAR_REG_W-1:0] coll_rd_addr;
  logic coll_rd_ack;
  logic [31:0] coll_rd_data;
  logic [MAX_GROUPS-1:0][BUDGET_W-1:0] group_width;
  logic group_width_busy;
  logic [MAX_COLLARS-1:0] collar_repair_needed;
  logic [MAX_COLLARS-1:0] collar_not_repairable;
  logic cmd_repair_apply;
  logic cmd_fuse_program;
  logic cmd_fuse_load;
  logic fuse_done;
  logic fuse_busy;
  amb_fuse_state_e fuse_state;
  amb_fuse_err_e fuse_err;
  logic [FUSE_ENTRY_W-1:0] fuse_records;
  logic fuse_programmed;
  logic [31:0] fuse_cycles;
  logic evt_fuse_err;
  logic fuse_verify_valid;
  logic [FUSE_ADDR_W-1:0] fuse_verify_addr;
  logic cmd_online_start;
  logic cmd_online_stop;
  logic [15:0] online_rate;
  logic [7:0] online_threshold;
  logic online_scrub;
  logic [MAX_COLLARS-1:0] online_mask;
  logic online_active;
  logic online_error;
  logic [COLLAR_ID_W-1:0] online_first_collar;
  logic [15:0] online_passes;
  logic evt_online_err;
  logic [ECC_COUNT_W-1:0] ecc_ce_threshold;
  logic [MAX_COLLARS-1:0] ecc_capture;
  logic [MAX_COLLARS-1:0] ecc_inject_arm;
  amb_ecc_inject_t ecc_inject;
  logic [MAX_COLLARS-1:0] ecc_valid;
  logic evt_ecc_ue;
  logic evt_ecc_ce;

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

  // SCHEDULER
  amb_cmd_t [N-1:0] sched_cmd;

  amb_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .fuse_done       (fuse_done),
      .keyon_req       (keyon_strap),
      .run_cfg         (run_cfg),
      .cmd_run         (cmd_run),
      .cmd_abort       (cmd_abort),
      .cmd_keyon       (cmd_keyon),
      .prog_base       (prog_base),
      .prog_last       (prog_last),
      .prog_wr_en      (prog_wr_en),
      .prog_wr_idx     (prog_wr_idx),
      .prog_wr_hi      (prog_wr_hi),
      .prog_wr_data    (prog_wr_data),
      .prog_rd_idx     (prog_rd_idx),
      .prog_rd_lo      (prog_rd_lo),
      .prog_rd_hi      (prog_rd_hi),
      .sched_busy      (sched_busy),
      .run_start       (run_start),
      .keyon_start     (keyon_start),
      .group_state     (group_state),
      .group_cycles    (group_cycles),
      .run_done        (run_done),
      .run_pass        (run_pass),
      .collar_done     (collar_done),
      .collar_fail     (collar_fail),
      .keyon_active    (keyon_active),
      .keyon_done      (keyon_done),
      .keyon_pass      (keyon_pass),
      .run_cycles      (run_cycles),
      .keyon_cycles    (keyon_cycles),
      .evt_timeout     (evt_timeout),
      .evt_over_budget (evt_over_budget),
      .group_width     (group_width),
      .group_width_busy(group_width_busy),
      .sched_cmd       (sched_cmd),
      .sched_rsp       (rsp)
  );

  // COLLAR REGISTER WINDOW
  // One read is outstanding at a time. A collar beyond the build is answered with zero at once.
  logic window_issue;
  logic window_pending;
  logic [COLLAR_ID_W-1:0] window_collar;
  logic [COLLAR_REG_W-1:0] window_addr;
  logic window_hit;
  logic [31:0] window_data;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      window_issue   <= 1'b0;
      window_pending <= 1'b0;
      window_collar  <= '0;
      window_addr    <= '0;
      coll_rd_ack    <= 1'b0;
      coll_rd_data   <= '0;
    end else begin
      window_issue <= 1'b0;
      coll_rd_ack  <= 1'b0;
      if (coll_rd_req && !window_pending) begin
        window_collar <= coll_rd_collar;
        window_addr   <= coll_rd_addr;
        if (int'(coll_rd_collar) < N) begin
          window_issue   <= 1'b1;
          window_pending <= 1'b1;
        end else begin
          coll_rd_ack  <= 1'b1;
          coll_rd_data <= '0;
        end
      end else if (window_pending && window_hit) begin
        window_pending <= 1'b0;
        coll_rd_ack    <= 1'b1;
        coll_rd_data   <= window_data;
      end
    end
  end

  always_comb begin
    window_hit  = 1'b0;
    window_data = '0;
    for (int i = 0; i < N; i++) begin
      if (int'(window_collar) == i) begin
        window_hit  = rsp[i].reg_rd_valid;
        window_data = rsp[i].reg_rd_data;
      end
    end
  end

  // REPAIR AND FUSES
  // The chain runs from the controller into collar 0, from each collar into the next, and from
  // collar N-1 back to the controller. The links register every hop.
  logic chain_shift;
  logic chain_in;
  logic chain_capture;
  logic chain_apply;

  amb_repair_ctrl #(
      .CFG(CFG)
  ) u_repair_ctrl (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cmd_apply        (cmd_repair_apply),
      .cmd_program      (cmd_fuse_program),
      .cmd_load         (cmd_fuse_load),
      .busy             (fuse_busy),
      .load_done        (fuse_done),
      .fuse_state       (fuse_state),
      .fuse_err         (fuse_err),
      .fuse_records     (fuse_records),
      .fuse_programmed  (fuse_programmed),
      .load_cycles      (fuse_cycles),
      .evt_fuse_err     (evt_fuse_err),
      .fuse_verify_valid(fuse_verify_valid),
      .fuse_verify_addr (fuse_verify_addr),
      .chain_shift      (chain_shift),
      .chain_in         (chain_in),
      .chain_out_valid  (rsp[N-1].chain_out_valid),
      .chain_out        (rsp[N-1].chain_out),
      .chain_capture    (chain_capture),
      .chain_apply      (chain_apply),
      .fuse_req_valid   (fuse_req_valid),
      .fuse_req_ready   (fuse_req_ready),
      .fuse_req_write   (fuse_req_write),
      .fuse_req_addr    (fuse_req_addr),
      .fuse_req_wdata   (fuse_req_wdata),
      .fuse_rsp_valid   (fuse_rsp_valid),
      .fuse_rsp_rdata   (fuse_rsp_rdata)
  );

  // Analysis results per collar, levels until the collar's next raw-mode run
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      collar_repair_needed  <= '0;
      collar_not_repairable <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        collar_repair_needed[i]  <= rsp[i].repair_needed;
        collar_not_repairable[i] <= rsp[i].not_repairable;
      end
    end
  end

  // COLLAR RESULTS TO THE NETWORK
  // The same bits as COLLAR_STATUS, each a flop of the core domain
  always_comb begin
    for (int i = 0; i < int'(MAX_COLLARS); i++) begin
      collar_result[i] = {
        collar_not_repairable[i], collar_repair_needed[i], collar_fail[i], collar_done[i]
      };
    end
  end

  // ECC REPORTS
  // Valid levels and error pulses of every collar, one register stage before the register file
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ecc_valid  <= '0;
      evt_ecc_ue <= 1'b0;
      evt_ecc_ce <= 1'b0;
    end else begin
      evt_ecc_ue <= 1'b0;
      evt_ecc_ce <= 1'b0;
      for (int i = 0; i < N; i++) begin
        ecc_valid[i] <= rsp[i].ecc_valid;
        if (rsp[i].ecc_ue) evt_ecc_ue <= 1'b1;
        if (rsp[i].ecc_ce) evt_ecc_ce <= 1'b1;
      end
    end
  end

  // ONLINE TEST
  localparam logic [MAX_COLLARS-1:0] BuildCollars = MAX_COLLARS'((65'd1 << N) - 65'd1);

  logic [MAX_COLLARS-1:0] online_collar_en;
  amb_online_ctl_t online_ctl;
  logic [MAX_COLLARS-1:0] online_busy;
  logic [MAX_COLLARS-1:0] online_err;
  logic [MAX_COLLARS-1:0] online_pass;

  always_comb begin
    online_busy = '0;
    online_err  = '0;
    online_pass = '0;
    for (int i = 0; i < N; i++) begin
      online_busy[i] = rsp[i].online_busy;
      online_err[i]  = rsp[i].online_err;
      online_pass[i] = rsp[i].online_pass;
    end
  end

  amb_online #(
      .CFG(CFG)
  ) u_online (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cmd_start      (cmd_online_start),
      .cmd_stop       (cmd_online_stop),
      .rate           (online_rate),
      .steal_threshold(online_threshold),
      .scrub          (online_scrub),
      .mask           (online_mask),
      .enabled        (online_active),
      .collar_en      (online_collar_en),
      .ctl            (online_ctl),
      .collar_busy    (online_busy),
      .collar_err     (online_err),
      .collar_pass    (online_pass),
      .error          (online_error),
      .first_collar   (online_first_collar),
      .passes         (online_passes),
      .evt_online_err (evt_online_err)
  );

  // CHAIN HOPS
  logic [N-1:0] chain_shift_into;
  logic [N-1:0] chain_bit_into;

  always_comb begin
    chain_shift_into[0] = chain_shift;
    chain_bit_into[0]   = chain_in;
    for (int i = 1; i < N; i++) begin
      chain_shift_into[i] = rsp[i-1].chain_out_valid;
      chain_bit_into[i]   = rsp[i-1].chain_out;
    end
  end

  // COMMAND MERGE
  // Online collars run in MODE_ONLINE. A test run and the online test never overlap, because the
  // register file rejects each while the other is active.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      cmd[i] = '0;
      cmd[i].mode = online_collar_en[i] ? MODE_ONLINE : sched_cmd[i].mode;
      cmd[i].func_en = sched_cmd[i].func_en;
      cmd[i].diag = sched_cmd[i].diag;
      cmd[i].start = sched_cmd[i].start;
      cmd[i].abort_run = sched_cmd[i].abort_run;
      cmd[i].elem_valid = sched_cmd[i].elem_valid;
      cmd[i].elem_last = sched_cmd[i].elem_last;
      cmd[i].elem = sched_cmd[i].elem;
      cmd[i].param = sched_cmd[i].param;
      cmd[i].online = online_ctl;
      cmd[i].online.enable = online_collar_en[i];
      cmd[i].chain_shift = chain_shift_into[i];
      cmd[i].chain_in = chain_bit_into[i];
      cmd[i].chain_capture = chain_capture;
      cmd[i].chain_apply = chain_apply;
      cmd[i].reg_rd_valid = window_issue && (int'(window_collar) == i);
      cmd[i].reg_rd_addr = window_addr;
      cmd[i].ecc_capture = ecc_capture[i];
      cmd[i].ecc_inject_arm = ecc_inject_arm[i];
      cmd[i].ecc_inject = ecc_inject;
      cmd[i].ecc_ce_threshold = ecc_ce_threshold;
    end
  end

  // FAILURE FIFO
  // Records of a diagnostic run can still sit in a local queue or a link when the run ends.
  // A collar keeps its diagnostic flag until its next start, so the FIFO never drops them.
  logic [N-1:0] diag_held;
  logic [N-1:0] diag_mask;
  logic [N-1:0] local_drop;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      diag_held <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (sched_cmd[i].start) begin
          diag_held[i] <= sched_cmd[i].diag;
        end else if (sched_cmd[i].diag) begin
          diag_held[i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      diag_mask[i]  = diag_held[i] || sched_cmd[i].diag;
      local_drop[i] = rsp[i].fail_drop;
    end
  end

  amb_fail_fifo #(
      .NUM_COLLARS(N),
      .DEPTH      (int'(CFG.fifo_depth))
  ) u_fail_fifo (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .fail           (fail),
      .diag_mask      (diag_mask),
      .local_drop     (local_drop),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .fifo_head      (fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count     (fifo_count),
      .fifo_overflow  (fifo_overflow),
      .evt_overflow   (evt_overflow)
  );

  // ASSERTIONS
  a_window_issue_pending :
  assert property (@(posedge clk) disable iff (!core_rst_n) window_issue |-> window_pending);
  a_window_no_overlap :
  assert property (@(posedge clk) disable iff (!core_rst_n) coll_rd_req |-> !window_pending);
  a_window_ack_answers :
  assert property (@(posedge clk) disable iff (!core_rst_n) coll_rd_ack |-> !window_pending);
  a_online_collars_in_build :
  assert property (@(posedge clk) disable iff (!core_rst_n) (online_collar_en & ~BuildCollars) == '0);
  a_online_not_during_run :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (|online_collar_en) |-> !keyon_active && !sched_busy);
  a_fuse_request_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(fuse_req_valid));
  a_ecc_commands_in_build :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      ((ecc_capture | ecc_inject_arm) & ~BuildCollars) == '0);
  // A window read leaves for the collar at least three cycles after a capture or an arm that an
  // earlier access wrote, and both take the same link stages, so the collar sees them in order.
  a_ecc_command_apart_from_window :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (ecc_capture != '0) || (ecc_inject_arm != '0) |-> !window_issue ##1 !window_issue ##1
      !window_issue);
  a_keyon_waits_for_fuse :
  assert property (@(posedge clk) disable iff (!core_rst_n) !fuse_done |-> !keyon_active);

endmodule
