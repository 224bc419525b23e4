// Register read path: read values, status and interrupt registers, and the collar window decodes.
module amb_apb_read
  import amb_pkg::*;
  import amb_apb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input logic clk,
    input logic rst_n,  // core reset, release already synchronized to clk
    // Access under decode
    input amb_region_e region,
    input logic access_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] access_addr,  // byte offset not decoded
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] current,
    output logic mapped,
    output logic width_wait,
    output logic window_read,
    output logic [COLLAR_ID_W-1:0] window_collar,
    output logic [COLLAR_REG_W-1:0] window_reg,
    // Shadows
    input amb_run_cfg_t shadow,
    input logic [USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base,
    input logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] prog_last,
    input logic [15:0] online_rate_shadow,
    input logic [7:0] online_threshold_shadow,
    input logic online_scrub_shadow,
    input logic [MAX_COLLARS-1:0] online_mask_shadow,
    // Status register writes
    input logic run_start,
    input logic keyon_start,
    input logic [INT_W-1:0] int_clear,
    input logic int_enable_write,
    input logic [INT_W-1:0] int_enable_data,
    input logic [ERR_W-1:0] err_set,
    input logic [ERR_W-1:0] err_clear,
    output logic [NET_STATUS_W-1:0] status_word,
    output logic irq,
    // Scheduler
    output logic [STORE_IDX_W-1:0] prog_rd_idx,
    input logic [31:0] prog_rd_lo,
    input logic [31:0] prog_rd_hi,
    input logic sched_busy,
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
    // Repair and fuses
    input logic [MAX_COLLARS-1:0] collar_repair_needed,
    input logic [MAX_COLLARS-1:0] collar_not_repairable,
    input amb_fuse_state_e fuse_state,
    input logic fuse_busy,
    input amb_fuse_err_e fuse_err,
    input logic [FUSE_ENTRY_W-1:0] fuse_records,
    input logic fuse_programmed,
    input logic [31:0] fuse_cycles,
    input logic evt_fuse_err,
    input logic fuse_verify_valid,
    input logic [FUSE_ADDR_W-1:0] fuse_verify_addr,
    // Online test
    input logic online_active,
    input logic online_error,
    input logic [COLLAR_ID_W-1:0] online_first_collar,
    input logic [15:0] online_passes,
    input logic evt_online_err,
    // ECC
    input logic [ECC_COUNT_W-1:0] ecc_ce_threshold,
    input logic [MAX_COLLARS-1:0] ecc_valid,
    input logic evt_ecc_ue,
    input logic evt_ecc_ce
);

  localparam logic [31:0] IdValue = 32'h414D_4201;
  localparam int unsigned NumCollars = int'(CFG.num_collars);
  localparam int unsigned NumGroups = int'(CFG.num_groups);
  localparam int unsigned HeadWords = (MAX_IO_W + 31) / 32;
  localparam int unsigned WindowWordW = 6;  // 64 window words per collar
  localparam int unsigned CountWordW = 7;  // 128 count words per collar
  localparam int unsigned WordLsb = 2;

  // CONSTANT TABLES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MAX_COLLARS-1:0][31:0] shape0_table(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0][31:0] t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) begin
      t[c][16:0]  = cfg.shape[c].words;
      t[c][31:24] = cfg.shape[c].data_bits;
    end
    return t;
  endfunction

  function automatic logic [MAX_COLLARS-1:0][31:0] shape1_table(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0][31:0] t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) begin
      t[c][0] = cfg.shape[c].port;
      t[c][4:1] = cfg.shape[c].mux;
      t[c][6:5] = cfg.shape[c].read_lat;
      t[c][9:7] = cfg.shape[c].spare_rows;
      t[c][12:10] = cfg.shape[c].spare_cols;
      t[c][16:13] = cfg.shape[c].spare_words;
      t[c][18:17] = cfg.shape[c].bira;
      t[c][21:19] = cfg.shape[c].group;
      t[c][24:22] = cfg.shape[c].ecc;
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [MAX_COLLARS-1:0][31:0] Shape0Table = shape0_table(CFG);
  localparam logic [MAX_COLLARS-1:0][31:0] Shape1Table = shape1_table(CFG);
  localparam logic [MAX_COLLARS-1:0] BuildCollars = (NumCollars >= MAX_COLLARS) ? '1 :
      MAX_COLLARS'((65'd1 << NumCollars) - 65'd1);
  localparam logic [31:0] BuildInfo = {
    5'd0, CFG.link_stages, CFG.fifo_depth, CFG.num_groups, CFG.num_slots, 1'b0, CFG.num_collars
  };

  // Decode
  logic [GROUP_ID_W-1:0] group_index;
  logic [GROUP_ID_W-1:0] group_status_index;
  logic [COLLAR_ID_W-1:0] collar_index;
  logic [COLLAR_ID_W-1:0] shape_index;
  logic [2:0] head_bits_index;
  logic [1:0] table_index;
  logic group_valid;
  logic group_status_valid;
  logic collar_valid;
  logic count_region;
  logic [COLLAR_ID_W-1:0] plain_collar;
  logic [WindowWordW-1:0] plain_word;
  logic [COLLAR_ID_W-1:0] count_collar;
  logic [CountWordW-1:0] count_word;

  // Status
  logic [15:0] status;
  logic [INT_W-1:0] int_status;
  logic [INT_W-1:0] int_enable;
  logic [ERR_W-1:0] err_status;

  // DECODE
  assign group_index = access_addr[5:3];
  assign group_status_index = access_addr[4:2];
  assign collar_index = access_addr[7:2];
  assign shape_index = access_addr[8:3];
  assign head_bits_index = 3'(access_addr[5:2] - 4'd4);
  assign table_index = access_addr[3:2];
  assign group_valid = int'(group_index) < NumGroups;
  assign group_status_valid = int'(group_status_index) < NumGroups;
  assign collar_valid = int'(collar_index) < NumCollars;
  assign prog_rd_idx = access_addr[8:3];
  assign width_wait = (region == REGION_GROUP_STATUS) && !access_write && group_width_busy;

  // COLLAR WINDOW AND COUNT WINDOW
  // Both go to the collar's register read port, the count words from COUNT_REG_BASE up. A collar
  // that the build lacks is answered here, without a request.
  assign count_region = region == REGION_COLLAR_COUNT;
  assign plain_word = access_addr[WordLsb+:WindowWordW];
  assign plain_collar = access_addr[WordLsb+WindowWordW+:COLLAR_ID_W];
  assign count_word = access_addr[WordLsb+:CountWordW];
  assign count_collar = access_addr[WordLsb+CountWordW+:COLLAR_ID_W];
  assign window_collar = count_region ? count_collar : plain_collar;
  assign window_read = ((region == REGION_COLLAR_WINDOW) || count_region)
      && (int'(window_collar) < NumCollars);
  assign window_reg = count_region ? COLLAR_REG_W'(COUNT_REG_BASE) + COLLAR_REG_W'(count_word)
      : COLLAR_REG_W'(plain_word);

  // READ VALUE
  always_comb begin
    current = '0;
    mapped  = 1'b1;
    unique case (region)
      REGION_ID: current = IdValue;
      REGION_BUILD_INFO: current = BuildInfo;
      REGION_STATUS: current = 32'(status);
      REGION_INT_STATUS: current = 32'(int_status);
      REGION_INT_ENABLE: current = 32'(int_enable);
      REGION_ERR_STATUS: current = 32'(err_status);
      REGION_TOGGLE_BUDGET: current = 32'(shadow.toggle_budget);
      REGION_HAMMER_COUNT: current = 32'(shadow.param.hammer_count);
      REGION_PAUSE_CYCLES: current = 32'(shadow.param.pause_cycles);
      REGION_WALK_BASE: current = 32'(shadow.param.walk_base);
      REGION_KEYON_CYCLES: current = keyon_cycles;
      REGION_RUN_CYCLES: current = run_cycles;
      REGION_GROUP_CFG: begin
        if (group_valid) begin
          current[0]   = shadow.group[group_index].enable;
          current[7:4] = shadow.group[group_index].prog;
          current[9:8] = shadow.group[group_index].mode;
          current[10]  = shadow.group[group_index].diag;
        end
      end
      REGION_GROUP_TIMEOUT: if (group_valid) current = shadow.group[group_index].timeout;
      REGION_GROUP_STATUS: begin
        if (group_status_valid) begin
          current[2:0]   = group_state[group_status_index];
          current[31:16] = group_width[group_status_index];
        end
      end
      REGION_GROUP_CYCLES: if (group_status_valid) current = group_cycles[group_status_index];
      REGION_COLLAR_GROUP: if (collar_valid) current[2:0] = shadow.collar_group[collar_index];
      REGION_COLLAR_STATUS: begin
        if (collar_valid) begin
          current[3:0] = {
            collar_not_repairable[collar_index],
            collar_repair_needed[collar_index],
            collar_fail[collar_index],
            collar_done[collar_index]
          };
        end
      end
      REGION_SHAPE0: current = Shape0Table[shape_index];
      REGION_SHAPE1: current = Shape1Table[shape_index];
      REGION_FIFO_STATUS: begin
        current[7:0] = fifo_count;
        current[8]   = fifo_count == 8'd0;
        current[9]   = fifo_count == CFG.fifo_depth;
      end
      REGION_FIFO_OVERFLOW: current = fifo_overflow;
      REGION_FIFO_HEAD_INFO: begin
        current[5:0] = fifo_head.collar;
        current[12:8] = fifo_head.elem;
        current[18:16] = fifo_head.op;
        current[31] = 1'b1;
        if (!fifo_head_valid) current = '0;
      end
      REGION_FIFO_HEAD_ADDR: if (fifo_head_valid) current[16:0] = fifo_head.addr;
      REGION_FIFO_HEAD_REPEAT: if (fifo_head_valid) current[15:0] = fifo_head.first_repeat;
      REGION_FIFO_HEAD_BITS: begin
        if (fifo_head_valid) current = 32'(fifo_head.fail_bits >> (32 * int'(head_bits_index)));
      end
      REGION_PROG_DESC_LO: current = prog_rd_lo;
      REGION_PROG_DESC_HI: current = prog_rd_hi;
      REGION_PROG_TABLE: begin
        current[5:0]  = prog_base[table_index];
        current[12:8] = prog_last[table_index];
      end
      REGION_ONLINE_CTRL: begin
        current[23:0] = {online_threshold_shadow, online_rate_shadow};
        current[ONLINE_CTRL_SCRUB] = online_scrub_shadow;
      end
      REGION_ONLINE_MASK_LO: current = online_mask_shadow[31:0];
      REGION_ONLINE_MASK_HI: current = online_mask_shadow[63:32];
      REGION_ONLINE_STATUS: begin
        current[0] = online_active;
        current[1] = online_error;
        current[7:2] = online_first_collar;
        current[31:16] = online_passes;
      end
      REGION_FUSE_STATUS: begin
        current[1:0] = fuse_state;
        current[2] = fuse_busy;
        current[3] = fuse_programmed;
        current[7:4] = fuse_err;
        current[25:16] = fuse_records;
      end
      REGION_FUSE_CYCLES: current = fuse_cycles;
      REGION_FUSE_VERIFY: begin
        current[31] = fuse_verify_valid;
        current[FUSE_ADDR_W-1:0] = fuse_verify_addr;
      end
      REGION_ECC_CE_THRESHOLD: current = 32'(ecc_ce_threshold);
      REGION_ECC_VALID_LO: current = ecc_valid[31:0] & BuildCollars[31:0];
      REGION_ECC_VALID_HI: current = ecc_valid[63:32] & BuildCollars[63:32];
      REGION_CMD, REGION_FIFO_POP, REGION_COLLAR_WINDOW, REGION_COLLAR_COUNT: current = '0;
      REGION_ECC_CAPTURE, REGION_ECC_INJECT: current = '0;
      default: mapped = 1'b0;
    endcase
  end

  // STATUS AND INTERRUPT REGISTERS
  amb_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_busy      (sched_busy),
      .run_start       (run_start),
      .keyon_start     (keyon_start),
      .run_done        (run_done),
      .run_pass        (run_pass),
      .keyon_active    (keyon_active),
      .keyon_done      (keyon_done),
      .keyon_pass      (keyon_pass),
      .evt_timeout     (evt_timeout),
      .evt_overflow    (evt_overflow),
      .evt_over_budget (evt_over_budget),
      .fuse_state      (fuse_state),
      .fuse_busy       (fuse_busy),
      .online_active   (online_active),
      .evt_online_err  (evt_online_err),
      .evt_fuse_err    (evt_fuse_err),
      .evt_ecc_ue      (evt_ecc_ue),
      .evt_ecc_ce      (evt_ecc_ce),
      .int_clear       (int_clear),
      .int_enable_write(int_enable_write),
      .int_enable_data (int_enable_data),
      .err_set         (err_set),
      .err_clear       (err_clear),
      .status          (status),
      .int_status      (int_status),
      .int_enable      (int_enable),
      .err_status      (err_status),
      .status_word     (status_word),
      .irq             (irq)
  );

  // ASSERTIONS
  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_head_bits_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      region == REGION_FIFO_HEAD_BITS |-> int'(head_bits_index) < HeadWords);

  a_window_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_read |-> int'(window_collar) < NumCollars);

  a_window_words_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_read |-> count_region == (int'(window_reg) >= COUNT_REG_BASE));
  /* verilator lint_on SYNCASYNCNET */

endmodule
