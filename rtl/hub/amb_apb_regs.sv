// APB4 slave and the register file it shares with the TAP, with shadowed settings and commands.
module amb_apb_regs
  import amb_pkg::*;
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
    output logic [TAP_STATUS_W-1:0] status_word,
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
    // Online test
    output logic cmd_online_start,
    output logic cmd_online_stop,
    output logic [15:0] online_rate,
    output logic [7:0] online_threshold,
    output logic [MAX_COLLARS-1:0] online_mask,
    input logic online_active,
    input logic online_error,
    input logic [COLLAR_ID_W-1:0] online_first_collar,
    input logic [15:0] online_passes,
    input logic evt_online_err
);

  localparam logic [31:0] IdValue = 32'h414D_4201;
  localparam int unsigned NumCollars = int'(CFG.num_collars);
  localparam int unsigned NumGroups = int'(CFG.num_groups);
  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam logic [7:0] HeadBitsEnd = REG_FIFO_HEAD_BITS[7:0] + 8'd20;  // five words

  typedef enum logic [5:0] {
    REGION_NONE,
    REGION_ID,
    REGION_BUILD_INFO,
    REGION_CMD,
    REGION_STATUS,
    REGION_INT_STATUS,
    REGION_INT_ENABLE,
    REGION_ERR_STATUS,
    REGION_TOGGLE_BUDGET,
    REGION_HAMMER_COUNT,
    REGION_PAUSE_CYCLES,
    REGION_WALK_BASE,
    REGION_KEYON_CYCLES,
    REGION_RUN_CYCLES,
    REGION_GROUP_CFG,
    REGION_GROUP_TIMEOUT,
    REGION_GROUP_STATUS,
    REGION_GROUP_CYCLES,
    REGION_COLLAR_GROUP,
    REGION_COLLAR_STATUS,
    REGION_SHAPE0,
    REGION_SHAPE1,
    REGION_FIFO_STATUS,
    REGION_FIFO_OVERFLOW,
    REGION_FIFO_HEAD_INFO,
    REGION_FIFO_HEAD_ADDR,
    REGION_FIFO_HEAD_BITS,
    REGION_FIFO_HEAD_REPEAT,
    REGION_FIFO_POP,
    REGION_PROG_DESC_LO,
    REGION_PROG_DESC_HI,
    REGION_PROG_TABLE,
    REGION_ONLINE_CTRL,
    REGION_ONLINE_MASK_LO,
    REGION_ONLINE_MASK_HI,
    REGION_ONLINE_STATUS,
    REGION_FUSE_STATUS,
    REGION_FUSE_CYCLES,
    REGION_COLLAR_WINDOW
  } region_e;

  typedef enum logic [1:0] {
    ACCESS_IDLE    = 2'd0,
    ACCESS_DECODE  = 2'd1,
    ACCESS_COLLAR  = 2'd2,
    ACCESS_RESPOND = 2'd3
  } access_state_e;

  // CONSTANT TABLES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic amb_run_cfg_t run_cfg_reset(input amb_cfg_t cfg);
    amb_run_cfg_t r;
    r = '0;
    for (int g = 0; g < int'(MAX_GROUPS); g++) begin
      r.group[g].enable = g < int'(cfg.num_groups);
      r.group[g].prog = PROG_MARCH_CM;
      r.group[g].mode = MODE_REPAIRED;
      r.group[g].diag = 1'b0;
      r.group[g].timeout = '0;
    end
    for (int c = 0; c < int'(cfg.num_collars); c++) r.collar_group[c] = cfg.shape[c].group;
    r.toggle_budget = cfg.toggle_budget;
    r.param.hammer_count = HAMMER_W'(16);
    r.param.pause_cycles = PAUSE_W'(1024);
    r.param.walk_base = '0;
    return r;
  endfunction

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
    end
    return t;
  endfunction

  function automatic logic [MAX_COLLARS-1:0] collar_mask(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0] m;
    m = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) m[c] = 1'b1;
    return m;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic program_legal(input logic [PROG_ID_W-1:0] prog);
    return (prog <= PROG_CHECKER)
        || ((prog >= PROG_USER0) && (int'(prog) < int'(PROG_USER0) + int'(USER_PROGS)));
  endfunction

  // Operation kinds above PAUSE are undefined
  function automatic logic desc_lo_legal(input logic [31:0] value);
    logic legal;
    legal = 1'b1;
    for (int k = 0; k < int'(ELEM_OPS); k++) begin
      legal &= value[4*k+1+:3] <= OP_PAUSE;
    end
    return legal;
  endfunction

  // The checks read only the fields they judge
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_hi_legal(input logic [31:0] value);
    return (value[DESC_HI_AMODE+:3] <= AMODE_WALKING) && (value[DESC_HI_BG+:3] <= BG_PAIR_55AA)
        && (value[DESC_HI_ORDER+:2] <= ORDER_EITHER);
  endfunction

  // A user program must end inside the store
  function automatic logic table_legal(input logic [31:0] value);
    return int'(value[5:0]) + int'(value[12:8]) < int'(STORE_ELEMS);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic region_e region_of(input logic [APB_ADDR_W-1:0] addr);
    logic [WordW-1:0] word;
    region_e region;
    word   = addr[APB_ADDR_W-1:2];
    region = REGION_NONE;
    if (addr[15:14] == 2'b01) begin
      region = REGION_COLLAR_WINDOW;
    end else if (addr[15:12] == 4'h0) begin
      unique case (addr[11:8])
        4'h0: begin
          unique case (word)
            REG_ID[15:2]: region = REGION_ID;
            REG_BUILD_INFO[15:2]: region = REGION_BUILD_INFO;
            REG_CMD[15:2]: region = REGION_CMD;
            REG_STATUS[15:2]: region = REGION_STATUS;
            REG_INT_STATUS[15:2]: region = REGION_INT_STATUS;
            REG_INT_ENABLE[15:2]: region = REGION_INT_ENABLE;
            REG_ERR_STATUS[15:2]: region = REGION_ERR_STATUS;
            REG_TOGGLE_BUDGET[15:2]: region = REGION_TOGGLE_BUDGET;
            REG_HAMMER_COUNT[15:2]: region = REGION_HAMMER_COUNT;
            REG_PAUSE_CYCLES[15:2]: region = REGION_PAUSE_CYCLES;
            REG_WALK_BASE[15:2]: region = REGION_WALK_BASE;
            REG_KEYON_CYCLES[15:2]: region = REGION_KEYON_CYCLES;
            REG_RUN_CYCLES[15:2]: region = REGION_RUN_CYCLES;
            default: region = REGION_NONE;
          endcase
        end
        4'h1: begin
          if (addr[7:6] == 2'b00) region = addr[2] ? REGION_GROUP_TIMEOUT : REGION_GROUP_CFG;
          else if (addr[7:5] == 3'b010) region = REGION_GROUP_STATUS;
          else if (addr[7:5] == 3'b011) region = REGION_GROUP_CYCLES;
        end
        4'h2: region = REGION_COLLAR_GROUP;
        4'h3: region = REGION_COLLAR_STATUS;
        4'h4, 4'h5: region = addr[2] ? REGION_SHAPE1 : REGION_SHAPE0;
        4'h8: begin
          unique case (word)
            REG_FIFO_STATUS[15:2]: region = REGION_FIFO_STATUS;
            REG_FIFO_OVERFLOW[15:2]: region = REGION_FIFO_OVERFLOW;
            REG_FIFO_HEAD_INFO[15:2]: region = REGION_FIFO_HEAD_INFO;
            REG_FIFO_HEAD_ADDR[15:2]: region = REGION_FIFO_HEAD_ADDR;
            REG_FIFO_HEAD_REPEAT[15:2]: region = REGION_FIFO_HEAD_REPEAT;
            REG_FIFO_POP[15:2]: region = REGION_FIFO_POP;
            default: begin
              if ((addr[7:0] >= REG_FIFO_HEAD_BITS[7:0]) && (addr[7:0] < HeadBitsEnd))
                region = REGION_FIFO_HEAD_BITS;
            end
          endcase
        end
        4'hA, 4'hB: region = addr[2] ? REGION_PROG_DESC_HI : REGION_PROG_DESC_LO;
        4'hC: if (addr[7:4] == 4'h0) region = REGION_PROG_TABLE;
        4'hD: begin
          unique case (word)
            REG_ONLINE_CTRL[15:2]: region = REGION_ONLINE_CTRL;
            REG_ONLINE_MASK_LO[15:2]: region = REGION_ONLINE_MASK_LO;
            REG_ONLINE_MASK_HI[15:2]: region = REGION_ONLINE_MASK_HI;
            REG_ONLINE_STATUS[15:2]: region = REGION_ONLINE_STATUS;
            default: region = REGION_NONE;
          endcase
        end
        4'hE: begin
          unique case (word)
            REG_FUSE_STATUS[15:2]: region = REGION_FUSE_STATUS;
            REG_FUSE_CYCLES[15:2]: region = REGION_FUSE_CYCLES;
            default: region = REGION_NONE;
          endcase
        end
        default: region = REGION_NONE;
      endcase
    end
    return region;
  endfunction

  localparam amb_run_cfg_t RunCfgReset = run_cfg_reset(CFG);
  localparam logic [MAX_COLLARS-1:0][31:0] Shape0Table = shape0_table(CFG);
  localparam logic [MAX_COLLARS-1:0][31:0] Shape1Table = shape1_table(CFG);
  localparam logic [MAX_COLLARS-1:0] CollarMask = collar_mask(CFG);
  localparam logic [15:0] OnlineRateReset = 16'd16;
  localparam logic [7:0] OnlineThresholdReset = 8'd4;
  localparam logic [31:0] BuildInfo = {
    5'd0, CFG.link_stages, CFG.fifo_depth, CFG.num_groups, CFG.num_slots, 1'b0, CFG.num_collars
  };

  // Arbitration
  access_state_e access_state;
  logic apb_pending;
  logic apb_taken;
  logic apb_waited;
  logic tap_pending;
  logic tap_taken;
  logic grant_apb;
  logic grant_tap;
  logic apb_collision;
  logic apb_reject;

  // Access registers
  logic access_from_tap;
  logic access_write;
  logic [APB_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic [3:0] access_strobe;

  // Decode
  region_e region;
  logic [GROUP_ID_W-1:0] group_index;
  logic [GROUP_ID_W-1:0] group_status_index;
  logic [COLLAR_ID_W-1:0] collar_index;
  logic [COLLAR_ID_W-1:0] shape_index;
  logic [2:0] head_bits_index;
  logic [1:0] table_index;
  logic group_valid;
  logic group_status_valid;
  logic collar_valid;
  logic window_valid;
  logic [31:0] byte_mask;
  logic [31:0] current;
  logic [31:0] merged;
  logic mapped;
  logic write_legal;
  logic command_rejected;
  logic access_error;
  logic perform;
  logic [3:0] command;
  logic busy;
  logic fuse_running;
  logic online_running;
  logic repair_issue;
  logic repair_pulse;
  logic online_issue;
  logic width_wait;

  // Write stage
  logic write_pending;
  region_e write_region;
  logic [7:2] write_word;
  logic [31:0] write_data;
  logic [3:0] write_command;
  logic [GROUP_ID_W-1:0] write_group;
  logic [COLLAR_ID_W-1:0] write_collar;
  logic [1:0] write_table;

  // Register state
  amb_run_cfg_t shadow;
  logic [USER_PROGS-1:0][STORE_IDX_W-1:0] table_base;
  logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] table_last;
  logic [31:0] response_data;
  logic response_error;
  logic [15:0] online_rate_shadow;
  logic [7:0] online_threshold_shadow;
  logic [MAX_COLLARS-1:0] online_mask_shadow;
  logic repair_command_q;  // an accepted repair or fuse command has not ended
  logic online_start_q;  // an accepted ONLINE_START whose enable may not show yet
  logic [1:0] loading_q;  // a fuse load ended less than two cycles ago

  // Status
  logic [15:0] status;
  logic [INT_W-1:0] int_status;
  logic [INT_W-1:0] int_enable;
  logic [ERR_W-1:0] err_status;
  logic [INT_W-1:0] int_clear;
  logic int_enable_write;
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;

  // ARBITRATION
  // One access at a time. A waiting APB access goes before a new TAP one; when both are new in
  // the same cycle the TAP wins, and a command from the APB in that cycle is rejected.
  assign apb_pending = psel && !apb_taken;
  assign tap_pending = tap_req && !tap_taken;
  assign grant_apb = (access_state == ACCESS_IDLE) && apb_pending && (apb_waited || !tap_pending);
  assign grant_tap = (access_state == ACCESS_IDLE) && tap_pending && !grant_apb;
  assign apb_collision = grant_tap && apb_pending && pwrite && tap_write
      && (paddr[APB_ADDR_W-1:2] == REG_CMD[15:2]) && (tap_addr[APB_ADDR_W-1:2] == REG_CMD[15:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_taken <= 1'b0;
      apb_waited <= 1'b0;
      tap_taken <= 1'b0;
      apb_reject <= '0;
      access_from_tap <= 1'b0;
      access_write <= 1'b0;
      access_addr <= '0;
      access_wdata <= '0;
      access_strobe <= '0;
    end else begin
      apb_reject <= apb_collision;
      if (grant_apb || apb_collision) begin
        apb_taken  <= 1'b1;
        apb_waited <= 1'b0;
      end else if (pready) begin
        apb_taken <= 1'b0;
      end else if (apb_pending) begin
        apb_waited <= 1'b1;
      end

      if (grant_tap) begin
        tap_taken <= 1'b1;
      end else if (tap_done) begin
        tap_taken <= 1'b0;
      end

      if (grant_apb) begin
        access_from_tap <= 1'b0;
        access_write <= pwrite;
        access_addr <= paddr;
        access_wdata <= pwdata;
        access_strobe <= pwrite ? pstrb : 4'h0;
      end else if (grant_tap) begin
        access_from_tap <= 1'b1;
        access_write <= tap_write;
        access_addr <= tap_addr;
        access_wdata <= tap_wdata;
        access_strobe <= tap_write ? 4'hF : 4'h0;
      end
    end
  end

  // DECODE
  assign region = region_of(access_addr);
  assign group_index = access_addr[5:3];
  assign group_status_index = access_addr[4:2];
  assign collar_index = access_addr[7:2];
  assign shape_index = access_addr[8:3];
  assign head_bits_index = 3'(access_addr[5:2] - 4'd4);
  assign table_index = access_addr[3:2];
  assign group_valid = int'(group_index) < NumGroups;
  assign group_status_valid = int'(group_status_index) < NumGroups;
  assign collar_valid = int'(collar_index) < NumCollars;
  assign window_valid = int'(access_addr[13:8]) < NumCollars;
  assign byte_mask = strobe_mask(access_strobe);
  assign merged = (current & ~byte_mask) | (access_wdata & byte_mask);
  assign command = access_strobe[0] ? access_wdata[3:0] : CMD_NONE;
  assign prog_rd_idx = access_addr[8:3];

  // COMMAND PATH STATE
  // The command path is busy from an accepted RUN, KEYON, REPAIR_APPLY, FUSE_PROGRAM or FUSE_LOAD
  // until it ends. A running fuse operation, the power-up load included, also blocks the test and
  // online commands, and an enabled online test blocks the test and fuse commands.
  assign busy = sched_busy || cmd_run || cmd_keyon || repair_command_q
      || (write_pending && write_region == REGION_CMD);
  // A key-on test from the strap starts in the cycle the power-up load ends and shows busy one
  // cycle later, so test and fuse commands stay blocked for two cycles after a load.
  assign fuse_running = fuse_busy || (fuse_state == FUSE_LOADING) || (|loading_q)
      || repair_command_q;
  assign online_running = online_active || online_start_q;
  assign width_wait = (region == REGION_GROUP_STATUS) && !access_write && group_width_busy;

  // Read value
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
        current[5:0]  = table_base[table_index];
        current[12:8] = table_last[table_index];
      end
      REGION_ONLINE_CTRL: current[23:0] = {online_threshold_shadow, online_rate_shadow};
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
      REGION_CMD, REGION_FIFO_POP, REGION_COLLAR_WINDOW: current = '0;
      default: mapped = 1'b0;
    endcase
  end

  // Write checks
  always_comb begin
    write_legal = 1'b0;
    command_rejected = 1'b0;
    unique case (region)
      REGION_INT_STATUS, REGION_INT_ENABLE, REGION_ERR_STATUS: write_legal = 1'b1;
      REGION_TOGGLE_BUDGET, REGION_HAMMER_COUNT, REGION_PAUSE_CYCLES: write_legal = 1'b1;
      REGION_WALK_BASE: write_legal = 1'b1;
      REGION_ONLINE_CTRL, REGION_ONLINE_MASK_LO, REGION_ONLINE_MASK_HI: write_legal = 1'b1;
      REGION_GROUP_CFG: begin
        write_legal = group_valid && program_legal(merged[7:4]) &&
            ((merged[9:8] == MODE_RAW) || (merged[9:8] == MODE_REPAIRED));
      end
      REGION_GROUP_TIMEOUT: write_legal = group_valid;
      REGION_COLLAR_GROUP: write_legal = collar_valid && (int'(merged[2:0]) < NumGroups);
      REGION_PROG_DESC_LO: write_legal = !busy && desc_lo_legal(merged);
      REGION_PROG_DESC_HI: write_legal = !busy && desc_hi_legal(merged);
      REGION_PROG_TABLE: write_legal = !busy && table_legal(merged);
      REGION_FIFO_POP: write_legal = fifo_head_valid;
      REGION_CMD: begin
        unique case (command)
          CMD_NONE, CMD_ABORT: write_legal = 1'b1;
          // ONLINE_START is rejected while the test is enabled, because a second start would
          // change the controls of collars that are testing.
          CMD_RUN, CMD_KEYON, CMD_REPAIR_APPLY, CMD_FUSE_PROGRAM, CMD_FUSE_LOAD, CMD_ONLINE_START:
          begin
            write_legal = !busy && !fuse_running && !online_running;
            command_rejected = !write_legal;
          end
          CMD_FIFO_CLEAR, CMD_ONLINE_STOP: begin
            write_legal = !busy;
            command_rejected = busy;
          end
          default: write_legal = 1'b0;
        endcase
      end
      default: write_legal = 1'b0;
    endcase
  end

  assign access_error = !mapped || (access_write && !write_legal);
  assign perform = (access_state == ACCESS_DECODE) && access_write && write_legal;
  assign repair_issue = write_pending && (write_region == REGION_CMD)
      && ((write_command == CMD_REPAIR_APPLY) || (write_command == CMD_FUSE_PROGRAM)
      || (write_command == CMD_FUSE_LOAD));
  assign online_issue = write_pending && (write_region == REGION_CMD)
      && (write_command == CMD_ONLINE_START);
  assign repair_pulse = cmd_repair_apply || cmd_fuse_program || cmd_fuse_load;

  // ACCESS SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state <= ACCESS_IDLE;
      response_data <= '0;
      response_error <= 1'b0;
      pready <= 1'b0;
      pslverr <= 1'b0;
      tap_done <= 1'b0;
      coll_rd_req <= 1'b0;
      coll_rd_collar <= '0;
      coll_rd_addr <= '0;
    end else begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      tap_done <= 1'b0;
      coll_rd_req <= 1'b0;
      unique case (access_state)
        ACCESS_IDLE: begin
          if (grant_apb || grant_tap) access_state <= ACCESS_DECODE;
        end
        ACCESS_DECODE: begin
          if (width_wait) begin
            access_state <= ACCESS_DECODE;
          end else if (region == REGION_COLLAR_WINDOW && window_valid && !access_write) begin
            coll_rd_req <= 1'b1;
            coll_rd_collar <= access_addr[13:8];
            coll_rd_addr <= {2'b00, access_addr[7:2]};
            access_state <= ACCESS_COLLAR;
          end else begin
            response_data <= access_write ? '0 : current;
            response_error <= access_error;
            pready <= !access_from_tap;
            pslverr <= !access_from_tap && access_error;
            tap_done <= access_from_tap;
            access_state <= ACCESS_RESPOND;
          end
        end
        ACCESS_COLLAR: begin
          if (coll_rd_ack) begin
            response_data <= coll_rd_data;
            response_error <= 1'b0;
            pready <= !access_from_tap;
            tap_done <= access_from_tap;
            access_state <= ACCESS_RESPOND;
          end
        end
        ACCESS_RESPOND: access_state <= ACCESS_IDLE;
        default: access_state <= ACCESS_IDLE;
      endcase

      // The rejected APB command is answered beside the TAP access, which holds the register file.
      if (apb_reject) begin
        pready  <= 1'b1;
        pslverr <= 1'b1;
      end
    end
  end

  assign prdata = response_data;
  assign tap_rdata = response_data;
  assign tap_error = response_error;

  // CONFIGURATION, TABLE AND COMMAND WRITES
  // A checked write is applied one cycle after its decode, which keeps the fan-out to the shadow
  // registers off the decode path. The next access decodes two cycles later at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      write_region <= REGION_NONE;
      write_word <= '0;
      write_data <= '0;
      write_command <= CMD_NONE;
      prog_wr_en <= 1'b0;
      prog_wr_idx <= '0;
      prog_wr_hi <= 1'b0;
      prog_wr_data <= '0;
    end else begin
      write_pending <= perform;
      prog_wr_en <= perform && ((region == REGION_PROG_DESC_LO) || (region == REGION_PROG_DESC_HI));
      if (perform) begin
        write_region <= region;
        write_word <= access_addr[7:2];
        write_data <= merged;
        write_command <= command;
        prog_wr_idx <= access_addr[8:3];
        prog_wr_hi <= access_addr[2];
        prog_wr_data <= merged;
      end
    end
  end

  assign write_group  = write_word[5:3];
  assign write_collar = write_word[7:2];
  assign write_table  = write_word[3:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= RunCfgReset;
      run_cfg <= RunCfgReset;
      table_base <= '0;
      table_last <= '0;
      online_rate_shadow <= OnlineRateReset;
      online_threshold_shadow <= OnlineThresholdReset;
      online_mask_shadow <= '0;
      online_rate <= OnlineRateReset;
      online_threshold <= OnlineThresholdReset;
      online_mask <= '0;
      cmd_run <= 1'b0;
      cmd_abort <= 1'b0;
      cmd_keyon <= 1'b0;
      fifo_pop <= 1'b0;
      fifo_clear <= 1'b0;
      cmd_repair_apply <= 1'b0;
      cmd_fuse_program <= 1'b0;
      cmd_fuse_load <= 1'b0;
      cmd_online_start <= 1'b0;
      cmd_online_stop <= 1'b0;
      repair_command_q <= 1'b0;
      online_start_q <= 1'b0;
      loading_q <= '1;
    end else begin
      cmd_run <= 1'b0;
      cmd_abort <= 1'b0;
      cmd_keyon <= 1'b0;
      fifo_pop <= 1'b0;
      fifo_clear <= 1'b0;
      cmd_repair_apply <= 1'b0;
      cmd_fuse_program <= 1'b0;
      cmd_fuse_load <= 1'b0;
      cmd_online_start <= 1'b0;
      cmd_online_stop <= 1'b0;

      // Held from the command pulse until the controller's busy has risen and fallen again
      repair_command_q <= repair_issue || (repair_command_q && (repair_pulse || fuse_busy));
      online_start_q <= online_issue || cmd_online_start;
      loading_q <= {loading_q[0], fuse_state == FUSE_LOADING};

      if (write_pending) begin
        unique case (write_region)
          REGION_TOGGLE_BUDGET: shadow.toggle_budget <= write_data[BUDGET_W-1:0];
          REGION_HAMMER_COUNT: shadow.param.hammer_count <= write_data[HAMMER_W-1:0];
          REGION_PAUSE_CYCLES: shadow.param.pause_cycles <= write_data[PAUSE_W-1:0];
          REGION_WALK_BASE: shadow.param.walk_base <= write_data[MAX_RAW_ADDR_W-1:0];
          REGION_GROUP_CFG: begin
            shadow.group[write_group].enable <= write_data[0];
            shadow.group[write_group].prog   <= write_data[7:4];
            shadow.group[write_group].mode   <= amb_mode_e'(write_data[9:8]);
            shadow.group[write_group].diag   <= write_data[10];
          end
          REGION_GROUP_TIMEOUT: shadow.group[write_group].timeout <= write_data;
          REGION_COLLAR_GROUP: shadow.collar_group[write_collar] <= write_data[GROUP_ID_W-1:0];
          REGION_PROG_TABLE: begin
            table_base[write_table] <= write_data[5:0];
            table_last[write_table] <= write_data[12:8];
          end
          REGION_ONLINE_CTRL: begin
            online_rate_shadow <= write_data[15:0];
            online_threshold_shadow <= write_data[23:16];
          end
          REGION_ONLINE_MASK_LO: online_mask_shadow[31:0] <= write_data & CollarMask[31:0];
          REGION_ONLINE_MASK_HI: online_mask_shadow[63:32] <= write_data & CollarMask[63:32];
          REGION_FIFO_POP: fifo_pop <= 1'b1;
          REGION_CMD: begin
            unique case (write_command)
              CMD_RUN: begin
                cmd_run <= 1'b1;
                run_cfg <= shadow;
              end
              CMD_ABORT: cmd_abort <= 1'b1;
              CMD_KEYON: cmd_keyon <= 1'b1;
              CMD_FIFO_CLEAR: fifo_clear <= 1'b1;
              CMD_REPAIR_APPLY: cmd_repair_apply <= 1'b1;
              CMD_FUSE_PROGRAM: cmd_fuse_program <= 1'b1;
              CMD_FUSE_LOAD: cmd_fuse_load <= 1'b1;
              CMD_ONLINE_START: begin
                cmd_online_start <= 1'b1;
                online_rate <= online_rate_shadow;
                online_threshold <= online_threshold_shadow;
                online_mask <= online_mask_shadow;
              end
              // A stop with the test not running has no effect
              CMD_ONLINE_STOP: cmd_online_stop <= online_running;
              default: ;
            endcase
          end
          default: ;
        endcase
      end
    end
  end

  assign prog_base = table_base;
  assign prog_last = table_last;

  // STATUS AND INTERRUPT REGISTERS
  always_comb begin
    int_clear = '0;
    int_enable_write = 1'b0;
    err_clear = '0;
    err_set = '0;
    if (perform && region == REGION_INT_STATUS)
      int_clear = access_wdata[INT_W-1:0] & byte_mask[INT_W-1:0];
    if (perform && region == REGION_INT_ENABLE) int_enable_write = 1'b1;
    if (perform && region == REGION_ERR_STATUS)
      err_clear = access_wdata[ERR_W-1:0] & byte_mask[ERR_W-1:0];
    if ((access_state == ACCESS_DECODE) && access_write && !write_legal) begin
      if (command_rejected && access_from_tap) err_set[ERR_TAP_CMD_REJECTED] = 1'b1;
      else if (command_rejected) err_set[ERR_APB_CMD_REJECTED] = 1'b1;
      else err_set[ERR_ILLEGAL_WRITE] = 1'b1;
    end
    if (apb_collision) err_set[ERR_APB_CMD_REJECTED] = 1'b1;
  end

  amb_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_busy      (sched_busy),
      .run_start       (cmd_run || cmd_keyon),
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
      .int_clear       (int_clear),
      .int_enable_write(int_enable_write),
      .int_enable_data (merged[INT_W-1:0]),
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
  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // A reset that starts low has no falling edge, so the flops take it at the first clock edge
  // and the check starts one edge later.
  a_apb_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !pready);

  a_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !access_from_tap || $past(
      apb_collision, 2
  ));

  a_tap_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tap_done |=> !tap_done);

  a_collar_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) coll_rd_req |=> !coll_rd_req);

  a_collar_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      coll_rd_ack |-> access_state == ACCESS_COLLAR);

  a_single_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        cmd_run,
        cmd_abort,
        cmd_keyon,
        fifo_clear,
        cmd_repair_apply,
        cmd_fuse_program,
        cmd_fuse_load,
        cmd_online_start,
        cmd_online_stop
      }
  ));

  a_no_test_during_fuse_or_online :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_run || cmd_keyon || cmd_online_start) |-> !$past(
      fuse_busy
  ) && !$past(
      online_active
  ));

  a_no_fuse_command_during_online :
  assert property (@(posedge clk) disable iff (!rst_n) repair_pulse |-> !$past(
      online_active
  ) && !$past(
      sched_busy
  ));

  a_online_start_latches_shadows :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_online_start |-> online_rate == $past(
      online_rate_shadow
  ) && online_mask == $past(
      online_mask_shadow
  ));

  a_run_latches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_run |-> run_cfg == $past(shadow));
  /* verilator lint_on SYNCASYNCNET */

endmodule
