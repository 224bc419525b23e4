// APB4 slave and the register file it shares with the TAP, with shadowed settings and commands.
module amb_apb_regs
  import amb_pkg::*;
  import amb_apb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input logic clk,
    input logic rst_n,  // core reset, release already synchronized to clk
    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] pprot,  // accepted and ignored
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    // TAP register access
    input logic tap_req,
    input logic tap_write,
    input logic [APB_ADDR_W-1:0] tap_addr,
    input logic [31:0] tap_wdata,
    output logic tap_done,
    output logic [31:0] tap_rdata,
    output logic tap_error,
    output logic [NET_STATUS_W-1:0] status_word,
    // Scheduler
    output amb_run_cfg_t run_cfg,
    output logic cmd_run,
    output logic cmd_abort,
    output logic cmd_keyon,
    output logic [USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base,
    output logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] prog_last,
    output logic prog_wr_en,
    output logic [STORE_IDX_W-1:0] prog_wr_idx,
    output logic prog_wr_hi,
    output logic [31:0] prog_wr_data,
    output logic [STORE_IDX_W-1:0] prog_rd_idx,
    input logic [31:0] prog_rd_lo,
    input logic [31:0] prog_rd_hi,
    input logic sched_busy,
    input logic run_start,  // a RUN or key-on test starts
    input logic keyon_start,
    input amb_gstate_e [MAX_GROUPS-1:0] group_state,
    input logic [MAX_GROUPS-1:0][31:0] group_cycles,
    input logic run_done,
    input logic run_pass,
    input logic [MAX_COLLARS-1:0] collar_done,
    input logic [MAX_COLLARS-1:0] collar_fail,
    input logic keyon_active,
    input logic keyon_done,
    input logic keyon_pass,
    input logic [31:0] run_cycles,
    input logic [31:0] keyon_cycles,
    input logic evt_timeout,
    input logic evt_over_budget,
    input logic [MAX_GROUPS-1:0][BUDGET_W-1:0] group_width,
    input logic group_width_busy,  // widths are being summed for a start
    // Failure FIFO
    input amb_fail_t fifo_head,
    input logic fifo_head_valid,
    input logic [7:0] fifo_count,
    input logic [31:0] fifo_overflow,
    input logic evt_overflow,
    output logic fifo_pop,
    output logic fifo_clear,
    // Collar register window
    output logic coll_rd_req,
    output logic [COLLAR_ID_W-1:0] coll_rd_collar,
    output logic [COLLAR_REG_W-1:0] coll_rd_addr,
    input logic coll_rd_ack,
    input logic [31:0] coll_rd_data,
    // Repair and fuses
    input logic [MAX_COLLARS-1:0] collar_repair_needed,
    input logic [MAX_COLLARS-1:0] collar_not_repairable,
    output logic cmd_repair_apply,
    output logic cmd_fuse_program,
    output logic cmd_fuse_load,
    input amb_fuse_state_e fuse_state,
    input logic fuse_busy,  // power-up load, FUSE_LOAD, FUSE_PROGRAM or REPAIR_APPLY running
    input amb_fuse_err_e fuse_err,
    input logic [FUSE_ENTRY_W-1:0] fuse_records,
    input logic fuse_programmed,
    input logic [31:0] fuse_cycles,
    input logic evt_fuse_err,
    input logic fuse_verify_valid,
    input logic [FUSE_ADDR_W-1:0] fuse_verify_addr,
    // Online test
    output logic cmd_online_start,
    output logic cmd_online_stop,
    output logic [15:0] online_rate,
    output logic [7:0] online_threshold,
    output logic online_scrub,
    output logic [MAX_COLLARS-1:0] online_mask,
    input logic online_active,
    input logic online_error,
    input logic [COLLAR_ID_W-1:0] online_first_collar,
    input logic [15:0] online_passes,
    input logic evt_online_err,
    // ECC
    output logic [ECC_COUNT_W-1:0] ecc_ce_threshold,
    output logic [MAX_COLLARS-1:0] ecc_capture,
    output logic [MAX_COLLARS-1:0] ecc_inject_arm,
    output amb_ecc_inject_t ecc_inject,
    input logic [MAX_COLLARS-1:0] ecc_valid,
    input logic evt_ecc_ue,
    input logic evt_ecc_ce
);

  // Access under decode
  amb_access_state_e access_state;
  logic access_from_tap;
  logic access_write;
  logic [APB_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic [3:0] access_strobe;
  logic apb_collision;

  // Decode and checks
  amb_region_e region;
  logic [3:0] command;
  logic command_rejected;
  logic access_error;
  logic perform;

  // Read path
  logic [31:0] current;
  logic mapped;
  logic width_wait;
  logic window_read;
  logic [COLLAR_ID_W-1:0] window_collar;
  logic [COLLAR_REG_W-1:0] window_reg;

  // Shadows
  amb_run_cfg_t shadow;
  logic [15:0] online_rate_shadow;
  logic [7:0] online_threshold_shadow;
  logic online_scrub_shadow;
  logic [MAX_COLLARS-1:0] online_mask_shadow;

  // Status register writes
  logic [INT_W-1:0] int_clear;
  logic int_enable_write;
  logic [INT_W-1:0] int_enable_data;
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;

  // ACCESS FRONT END
  amb_apb_access u_access (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tap_req(tap_req),
      .tap_write(tap_write),
      .tap_addr(tap_addr),
      .tap_wdata(tap_wdata),
      .tap_done(tap_done),
      .tap_rdata(tap_rdata),
      .tap_error(tap_error),
      .access_state(access_state),
      .access_from_tap(access_from_tap),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_strobe(access_strobe),
      .apb_collision(apb_collision),
      .access_error(access_error),
      .width_wait(width_wait),
      .current(current),
      .window_read(window_read),
      .window_collar(window_collar),
      .window_reg(window_reg),
      .coll_rd_req(coll_rd_req),
      .coll_rd_collar(coll_rd_collar),
      .coll_rd_addr(coll_rd_addr),
      .coll_rd_ack(coll_rd_ack),
      .coll_rd_data(coll_rd_data)
  );

  // DECODE, SHADOWS AND COMMANDS
  amb_apb_command #(
      .CFG(CFG)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .access_state(access_state),
      .access_from_tap(access_from_tap),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_strobe(access_strobe),
      .apb_collision(apb_collision),
      .current(current),
      .mapped(mapped),
      .region(region),
      .command(command),
      .command_rejected(command_rejected),
      .access_error(access_error),
      .perform(perform),
      .shadow(shadow),
      .online_rate_shadow(online_rate_shadow),
      .online_threshold_shadow(online_threshold_shadow),
      .online_scrub_shadow(online_scrub_shadow),
      .online_mask_shadow(online_mask_shadow),
      .int_clear(int_clear),
      .int_enable_write(int_enable_write),
      .int_enable_data(int_enable_data),
      .err_set(err_set),
      .err_clear(err_clear),
      .run_cfg(run_cfg),
      .cmd_run(cmd_run),
      .cmd_abort(cmd_abort),
      .cmd_keyon(cmd_keyon),
      .prog_base(prog_base),
      .prog_last(prog_last),
      .prog_wr_en(prog_wr_en),
      .prog_wr_idx(prog_wr_idx),
      .prog_wr_hi(prog_wr_hi),
      .prog_wr_data(prog_wr_data),
      .sched_busy(sched_busy),
      .fifo_head_valid(fifo_head_valid),
      .fifo_pop(fifo_pop),
      .fifo_clear(fifo_clear),
      .cmd_repair_apply(cmd_repair_apply),
      .cmd_fuse_program(cmd_fuse_program),
      .cmd_fuse_load(cmd_fuse_load),
      .fuse_state(fuse_state),
      .fuse_busy(fuse_busy),
      .cmd_online_start(cmd_online_start),
      .cmd_online_stop(cmd_online_stop),
      .online_rate(online_rate),
      .online_threshold(online_threshold),
      .online_scrub(online_scrub),
      .online_mask(online_mask),
      .online_active(online_active),
      .ecc_ce_threshold(ecc_ce_threshold),
      .ecc_capture(ecc_capture),
      .ecc_inject_arm(ecc_inject_arm),
      .ecc_inject(ecc_inject)
  );

  // READ PATH AND STATUS
  amb_apb_read #(
      .CFG(CFG)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .region(region),
      .access_write(access_write),
      .access_addr(access_addr),
      .current(current),
      .mapped(mapped),
      .width_wait(width_wait),
      .window_read(window_read),
      .window_collar(window_collar),
      .window_reg(window_reg),
      .shadow(shadow),
      .prog_base(prog_base),
      .prog_last(prog_last),
      .online_rate_shadow(online_rate_shadow),
      .online_threshold_shadow(online_threshold_shadow),
      .online_scrub_shadow(online_scrub_shadow),
      .online_mask_shadow(online_mask_shadow),
      .run_start(run_start),
      .keyon_start(keyon_start),
      .int_clear(int_clear),
      .int_enable_write(int_enable_write),
      .int_enable_data(int_enable_data),
      .err_set(err_set),
      .err_clear(err_clear),
      .status_word(status_word),
      .irq(irq),
      .prog_rd_idx(prog_rd_idx),
      .prog_rd_lo(prog_rd_lo),
      .prog_rd_hi(prog_rd_hi),
      .sched_busy(sched_busy),
      .group_state(group_state),
      .group_cycles(group_cycles),
      .run_done(run_done),
      .run_pass(run_pass),
      .collar_done(collar_done),
      .collar_fail(collar_fail),
      .keyon_active(keyon_active),
      .keyon_done(keyon_done),
      .keyon_pass(keyon_pass),
      .run_cycles(run_cycles),
      .keyon_cycles(keyon_cycles),
      .evt_timeout(evt_timeout),
      .evt_over_budget(evt_over_budget),
      .group_width(group_width),
      .group_width_busy(group_width_busy),
      .fifo_head(fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count(fifo_count),
      .fifo_overflow(fifo_overflow),
      .evt_overflow(evt_overflow),
      .collar_repair_needed(collar_repair_needed),
      .collar_not_repairable(collar_not_repairable),
      .fuse_state(fuse_state),
      .fuse_busy(fuse_busy),
      .fuse_err(fuse_err),
      .fuse_records(fuse_records),
      .fuse_programmed(fuse_programmed),
      .fuse_cycles(fuse_cycles),
      .evt_fuse_err(evt_fuse_err),
      .fuse_verify_valid(fuse_verify_valid),
      .fuse_verify_addr(fuse_verify_addr),
      .online_active(online_active),
      .online_error(online_error),
      .online_first_collar(online_first_collar),
      .online_passes(online_passes),
      .evt_online_err(evt_online_err),
      .ecc_ce_threshold(ecc_ce_threshold),
      .ecc_valid(ecc_valid),
      .evt_ecc_ue(evt_ecc_ue),
      .evt_ecc_ce(evt_ecc_ce)
  );

  // ASSERTIONS
  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_rejected_not_performed :
  assert property (@(posedge clk) disable iff (!rst_n) command_rejected |-> !perform);

  a_abort_never_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (region == REGION_CMD) && (command == CMD_ABORT) |-> !command_rejected);

  a_window_never_writes :
  assert property (@(posedge clk) disable iff (!rst_n) coll_rd_req |-> !$past(perform));

  a_wait_holds_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access_state == ACCESS_DECODE) && width_wait |-> !perform);
  /* verilator lint_on SYNCASYNCNET */

endmodule
