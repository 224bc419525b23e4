// Hub with the TAP and APB access, the scheduler, the failure FIFO and the collar link endpoints.
module amb_hub
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT),
    localparam int unsigned N = int'(CFG.num_collars)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       core_rst_n,
    // TAP
    input  logic                       tck,
    input  logic                       trst_n,
    input  logic                       tms,
    input  logic                       tdi,
    output logic                       tdo,
    output logic                       tdo_en,
    // APB4
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic      [APB_ADDR_W-1:0] paddr,
    input  logic      [          31:0] pwdata,
    input  logic      [           3:0] pstrb,
    input  logic      [           2:0] pprot,
    output logic      [          31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
    // Fuse array, not read while the fuse controller is not built
    output logic                       fuse_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       fuse_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       fuse_req_write,
    output logic      [           9:0] fuse_req_addr,
    output logic      [          31:0] fuse_req_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       fuse_rsp_valid,
    input  logic      [          31:0] fuse_rsp_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Key-on strap and result
    input  logic                       keyon_req,
    output logic                       keyon_done,
    output logic                       keyon_pass,
    // Collar links
    output amb_cmd_t  [         N-1:0] cmd,
    input  amb_rsp_t  [         N-1:0] rsp,
    input  logic      [         N-1:0] fail_valid,
    output logic      [         N-1:0] fail_ready,
    input  amb_fail_t [         N-1:0] fail
);

  // CORE RESET
  amb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // FUSE LOAD
  // The fuse controller is not built yet. The load ends with a blank array a few cycles after
  // reset, late enough for the synchronized key-on strap to settle before the scheduler samples it.
  localparam int unsigned FuseDelay = 3;

  logic [FuseDelay-1:0] fuse_delay;
  logic fuse_done;
  amb_fuse_state_e fuse_state;
  logic keyon_strap;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fuse_delay <= '0;
    end else begin
      fuse_delay <= {fuse_delay[FuseDelay-2:0], 1'b1};
    end
  end

  assign fuse_done = fuse_delay[FuseDelay-1];
  assign fuse_state = fuse_done ? FUSE_BLANK : FUSE_LOADING;

  assign fuse_req_valid = 1'b0;
  assign fuse_req_write = 1'b0;
  assign fuse_req_addr = '0;
  assign fuse_req_wdata = '0;

  amb_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_keyon_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (keyon_req),
      .q    (keyon_strap)
  );

  // TAP AND BRIDGE
  logic tap_reset;
  logic access_capture;
  logic access_update;
  logic [TAP_ACCESS_W-1:0] access_shift;
  logic [TAP_ACCESS_W-1:0] access_capture_value;
  logic [TAP_STATUS_W-1:0] status_capture_value;
  logic tap_req;
  logic tap_write;
  logic [APB_ADDR_W-1:0] tap_addr;
  logic [31:0] tap_wdata;
  logic tap_done;
  logic [31:0] tap_rdata;
  logic tap_error;
  logic [TAP_STATUS_W-1:0] status_word;

  amb_tap #(
      .IDCODE(CFG.idcode)
  ) u_tap (
      .tck                 (tck),
      .trst_n              (trst_n),
      .tms                 (tms),
      .tdi                 (tdi),
      .tdo                 (tdo),
      .tdo_en              (tdo_en),
      .tap_reset           (tap_reset),
      .access_capture      (access_capture),
      .access_update       (access_update),
      .access_shift        (access_shift),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value)
  );

  amb_tap_bridge u_tap_bridge (
      .tck                 (tck),
      .trst_n              (trst_n),
      .tap_reset           (tap_reset),
      .access_capture      (access_capture),
      .access_update       (access_update),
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
  logic [5:0] coll_rd_addr;
  logic coll_rd_ack;
  logic [31:0] coll_rd_data;

  amb_apb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .tap_req        (tap_req),
      .tap_write      (tap_write),
      .tap_addr       (tap_addr),
      .tap_wdata      (tap_wdata),
      .tap_done       (tap_done),
      .tap_rdata      (tap_rdata),
      .tap_error      (tap_error),
      .status_word    (status_word),
      .run_cfg        (run_cfg),
      .cmd_run        (cmd_run),
      .cmd_abort      (cmd_abort),
      .cmd_keyon      (cmd_keyon),
      .prog_base      (prog_base),
      .prog_last      (prog_last),
      .prog_wr_en     (prog_wr_en),
      .prog_wr_idx    (prog_wr_idx),
      .prog_wr_hi     (prog_wr_hi),
      .prog_wr_data   (prog_wr_data),
      .prog_rd_idx    (prog_rd_idx),
      .prog_rd_lo     (prog_rd_lo),
      .prog_rd_hi     (prog_rd_hi),
      .sched_busy     (sched_busy),
      .group_state    (group_state),
      .group_cycles   (group_cycles),
      .run_done       (run_done),
      .run_pass       (run_pass),
      .collar_done    (collar_done),
      .collar_fail    (collar_fail),
      .keyon_active   (keyon_active),
      .keyon_done     (keyon_done),
      .keyon_pass     (keyon_pass),
      .run_cycles     (run_cycles),
      .keyon_cycles   (keyon_cycles),
      .evt_timeout    (evt_timeout),
      .evt_over_budget(evt_over_budget),
      .fifo_head      (fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count     (fifo_count),
      .fifo_overflow  (fifo_overflow),
      .evt_overflow   (evt_overflow),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .coll_rd_req    (coll_rd_req),
      .coll_rd_collar (coll_rd_collar),
      .coll_rd_addr   (coll_rd_addr),
      .coll_rd_ack    (coll_rd_ack),
      .coll_rd_data   (coll_rd_data),
      .fuse_state     (fuse_state),
      .fuse_busy      (!fuse_done),
      .online_active  (1'b0),
      .online_err     (1'b0)
  );

  // SCHEDULER
  amb_cmd_t [N-1:0] sched_cmd;

  amb_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .fuse_done      (fuse_done),
      .keyon_req      (keyon_strap),
      .run_cfg        (run_cfg),
      .cmd_run        (cmd_run),
      .cmd_abort      (cmd_abort),
      .cmd_keyon      (cmd_keyon),
      .prog_base      (prog_base),
      .prog_last      (prog_last),
      .prog_wr_en     (prog_wr_en),
      .prog_wr_idx    (prog_wr_idx),
      .prog_wr_hi     (prog_wr_hi),
      .prog_wr_data   (prog_wr_data),
      .prog_rd_idx    (prog_rd_idx),
      .prog_rd_lo     (prog_rd_lo),
      .prog_rd_hi     (prog_rd_hi),
      .sched_busy     (sched_busy),
      .group_state    (group_state),
      .group_cycles   (group_cycles),
      .run_done       (run_done),
      .run_pass       (run_pass),
      .collar_done    (collar_done),
      .collar_fail    (collar_fail),
      .keyon_active   (keyon_active),
      .keyon_done     (keyon_done),
      .keyon_pass     (keyon_pass),
      .run_cycles     (run_cycles),
      .keyon_cycles   (keyon_cycles),
      .evt_timeout    (evt_timeout),
      .evt_over_budget(evt_over_budget),
      .sched_cmd      (sched_cmd),
      .sched_rsp      (rsp)
  );

  // COLLAR REGISTER WINDOW
  // One read is outstanding at a time. A collar beyond the build is answered with zero at once.
  logic window_issue;
  logic window_pending;
  logic [COLLAR_ID_W-1:0] window_collar;
  logic [5:0] window_addr;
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

  // COMMAND MERGE
  // Online test and the repair chain are not built, so their fields stay zero.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      cmd[i] = '0;
      cmd[i].mode = sched_cmd[i].mode;
      cmd[i].func_en = sched_cmd[i].func_en;
      cmd[i].diag = sched_cmd[i].diag;
      cmd[i].start = sched_cmd[i].start;
      cmd[i].abort_run = sched_cmd[i].abort_run;
      cmd[i].elem_valid = sched_cmd[i].elem_valid;
      cmd[i].elem_last = sched_cmd[i].elem_last;
      cmd[i].elem = sched_cmd[i].elem;
      cmd[i].param = sched_cmd[i].param;
      cmd[i].reg_rd_valid = window_issue && (int'(window_collar) == i);
      cmd[i].reg_rd_addr = window_addr;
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
  a_fuse_idle :
  assert property (@(posedge clk) disable iff (!core_rst_n) !fuse_req_valid);
  a_keyon_waits_for_fuse :
  assert property (@(posedge clk) disable iff (!core_rst_n) !fuse_done |-> !keyon_active);

endmodule
