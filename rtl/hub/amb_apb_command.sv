// Register decode, write checks, shadowed settings and the command pulses that latch them.
module amb_apb_command
  import amb_pkg::*;
  import amb_apb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input logic clk,
    input logic rst_n,  // core reset, release already synchronized to clk
    // Access under decode
    input amb_access_state_e access_state,
    input logic access_from_tap,
    input logic access_write,
    input logic [APB_ADDR_W-1:0] access_addr,
    input logic [31:0] access_wdata,
    input logic [3:0] access_strobe,
    input logic apb_collision,
    input logic [31:0] current,
    input logic mapped,
    output amb_region_e region,
    output logic [3:0] command,
    output logic command_rejected,
    output logic access_error,
    output logic perform,
    // Shadows, read back through the read path
    output amb_run_cfg_t shadow,
    output logic [15:0] online_rate_shadow,
    output logic [7:0] online_threshold_shadow,
    output logic online_scrub_shadow,
    output logic [MAX_COLLARS-1:0] online_mask_shadow,
    // Status register writes
    output logic [INT_W-1:0] int_clear,
    output logic int_enable_write,
    output logic [INT_W-1:0] int_enable_data,
    output logic [ERR_W-1:0] err_set,
    output logic [ERR_W-1:0] err_clear,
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
    input logic sched_busy,
    // Failure FIFO
    input logic fifo_head_valid,
    output logic fifo_pop,
    output logic fifo_clear,
    // Repair and fuses
    output logic cmd_repair_apply,
    output logic cmd_fuse_program,
    output logic cmd_fuse_load,
    input amb_fuse_state_e fuse_state,
    input logic fuse_busy,  // power-up load, FUSE_LOAD, FUSE_PROGRAM or REPAIR_APPLY running
    // Online test
    output logic cmd_online_start,
    output logic cmd_online_stop,
    output logic [15:0] online_rate,
    output logic [7:0] online_threshold,
    output logic online_scrub,
    output logic [MAX_COLLARS-1:0] online_mask,
    input logic online_active,
    // ECC
    output logic [ECC_COUNT_W-1:0] ecc_ce_threshold,
    output logic [MAX_COLLARS-1:0] ecc_capture,
    output logic [MAX_COLLARS-1:0] ecc_inject_arm,
    output amb_ecc_inject_t ecc_inject
);

  localparam int unsigned NumCollars = int'(CFG.num_collars);
  localparam int unsigned NumGroups = int'(CFG.num_groups);
  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam logic [7:0] HeadBitsEnd = REG_FIFO_HEAD_BITS[7:0] + 8'd20;  // five words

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

  function automatic logic [MAX_COLLARS-1:0] collar_mask(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0] m;
    m = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) m[c] = 1'b1;
    return m;
  endfunction

  function automatic logic [MAX_COLLARS-1:0][ECC_LANE_W-1:0] ecc_lanes_table(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0][ECC_LANE_W-1:0] t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) begin
      if (shape_has_ecc(cfg.shape[c])) t[c] = ECC_LANE_W'(shape_lanes(cfg.shape[c]));
    end
    return t;
  endfunction

  function automatic logic [MAX_COLLARS-1:0][ECC_POS_W-1:0] ecc_lane_w_table(input amb_cfg_t cfg);
    logic [MAX_COLLARS-1:0][ECC_POS_W-1:0] t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) begin
      if (shape_has_ecc(cfg.shape[c])) t[c] = ECC_POS_W'(shape_lane_w(cfg.shape[c]));
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [MAX_COLLARS-1:0] ecc_collar_mask(
      input logic [MAX_COLLARS-1:0][ECC_LANE_W-1:0] lanes);
    logic [MAX_COLLARS-1:0] m;
    for (int c = 0; c < MAX_COLLARS; c++) m[c] = (lanes[c] != '0);
    return m;
  endfunction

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

  function automatic amb_region_e region_of(input logic [APB_ADDR_W-1:0] addr);
    logic [WordW-1:0] word;
    amb_region_e decoded;
    word = addr[APB_ADDR_W-1:2];
    decoded = REGION_NONE;
    if (addr[15] == 1'b1) begin
      decoded = REGION_COLLAR_COUNT;
    end else if (addr[15:14] == 2'b01) begin
      decoded = REGION_COLLAR_WINDOW;
    end else if (addr[15:12] == 4'h0) begin
      unique case (addr[11:8])
        4'h0: begin
          unique case (word)
            REG_ID[15:2]: decoded = REGION_ID;
            REG_BUILD_INFO[15:2]: decoded = REGION_BUILD_INFO;
            REG_CMD[15:2]: decoded = REGION_CMD;
            REG_STATUS[15:2]: decoded = REGION_STATUS;
            REG_INT_STATUS[15:2]: decoded = REGION_INT_STATUS;
            REG_INT_ENABLE[15:2]: decoded = REGION_INT_ENABLE;
            REG_ERR_STATUS[15:2]: decoded = REGION_ERR_STATUS;
            REG_TOGGLE_BUDGET[15:2]: decoded = REGION_TOGGLE_BUDGET;
            REG_HAMMER_COUNT[15:2]: decoded = REGION_HAMMER_COUNT;
            REG_PAUSE_CYCLES[15:2]: decoded = REGION_PAUSE_CYCLES;
            REG_WALK_BASE[15:2]: decoded = REGION_WALK_BASE;
            REG_KEYON_CYCLES[15:2]: decoded = REGION_KEYON_CYCLES;
            REG_RUN_CYCLES[15:2]: decoded = REGION_RUN_CYCLES;
            default: decoded = REGION_NONE;
          endcase
        end
        4'h1: begin
          if (addr[7:6] == 2'b00) decoded = addr[2] ? REGION_GROUP_TIMEOUT : REGION_GROUP_CFG;
          else if (addr[7:5] == 3'b010) decoded = REGION_GROUP_STATUS;
          else if (addr[7:5] == 3'b011) decoded = REGION_GROUP_CYCLES;
        end
        4'h2: decoded = REGION_COLLAR_GROUP;
        4'h3: decoded = REGION_COLLAR_STATUS;
        4'h4, 4'h5: decoded = addr[2] ? REGION_SHAPE1 : REGION_SHAPE0;
        4'h8: begin
          unique case (word)
            REG_FIFO_STATUS[15:2]: decoded = REGION_FIFO_STATUS;
            REG_FIFO_OVERFLOW[15:2]: decoded = REGION_FIFO_OVERFLOW;
            REG_FIFO_HEAD_INFO[15:2]: decoded = REGION_FIFO_HEAD_INFO;
            REG_FIFO_HEAD_ADDR[15:2]: decoded = REGION_FIFO_HEAD_ADDR;
            REG_FIFO_HEAD_REPEAT[15:2]: decoded = REGION_FIFO_HEAD_REPEAT;
            REG_FIFO_POP[15:2]: decoded = REGION_FIFO_POP;
            default: begin
              if ((addr[7:0] >= REG_FIFO_HEAD_BITS[7:0]) && (addr[7:0] < HeadBitsEnd))
                decoded = REGION_FIFO_HEAD_BITS;
            end
          endcase
        end
        4'hA, 4'hB: decoded = addr[2] ? REGION_PROG_DESC_HI : REGION_PROG_DESC_LO;
        4'hC: if (addr[7:4] == 4'h0) decoded = REGION_PROG_TABLE;
        4'hD: begin
          unique case (word)
            REG_ONLINE_CTRL[15:2]: decoded = REGION_ONLINE_CTRL;
            REG_ONLINE_MASK_LO[15:2]: decoded = REGION_ONLINE_MASK_LO;
            REG_ONLINE_MASK_HI[15:2]: decoded = REGION_ONLINE_MASK_HI;
            REG_ONLINE_STATUS[15:2]: decoded = REGION_ONLINE_STATUS;
            default: decoded = REGION_NONE;
          endcase
        end
        4'hE: begin
          unique case (word)
            REG_FUSE_STATUS[15:2]: decoded = REGION_FUSE_STATUS;
            REG_FUSE_CYCLES[15:2]: decoded = REGION_FUSE_CYCLES;
            REG_FUSE_VERIFY[15:2]: decoded = REGION_FUSE_VERIFY;
            default: decoded = REGION_NONE;
          endcase
        end
        4'hF: begin
          unique case (word)
            REG_ECC_CE_THRESHOLD[15:2]: decoded = REGION_ECC_CE_THRESHOLD;
            REG_ECC_CAPTURE[15:2]: decoded = REGION_ECC_CAPTURE;
            REG_ECC_INJECT[15:2]: decoded = REGION_ECC_INJECT;
            REG_ECC_VALID_LO[15:2]: decoded = REGION_ECC_VALID_LO;
            REG_ECC_VALID_HI[15:2]: decoded = REGION_ECC_VALID_HI;
            default: decoded = REGION_NONE;
          endcase
        end
        default: decoded = REGION_NONE;
      endcase
    end
    return decoded;
  endfunction

  localparam amb_run_cfg_t RunCfgReset = run_cfg_reset(CFG);
  localparam logic [MAX_COLLARS-1:0] CollarMask = collar_mask(CFG);
  localparam logic [15:0] OnlineRateReset = 16'd16;
  localparam logic [7:0] OnlineThresholdReset = 8'd4;
  localparam logic [MAX_COLLARS-1:0][ECC_LANE_W-1:0] EccLanes = ecc_lanes_table(CFG);
  localparam logic [MAX_COLLARS-1:0] EccCollars = ecc_collar_mask(EccLanes);
  localparam logic [MAX_COLLARS-1:0][ECC_POS_W-1:0] EccLaneW = ecc_lane_w_table(CFG);

  // Decode
  logic [GROUP_ID_W-1:0] group_index;
  logic [COLLAR_ID_W-1:0] collar_index;
  logic group_valid;
  logic collar_valid;
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic write_legal;
  logic busy;
  logic fuse_running;
  logic online_running;
  logic repair_issue;
  logic repair_pulse;
  logic online_issue;
  logic [COLLAR_ID_W-1:0] ecc_collar;
  logic [ECC_LANE_W-1:0] ecc_lane;
  logic [1:0] ecc_pos_valid;
  logic [1:0][ECC_POS_W-1:0] ecc_pos;
  logic ecc_target_legal;
  logic ecc_inject_legal;

  // Write stage
  logic write_pending;
  amb_region_e write_region;
  logic [7:2] write_word;
  logic [31:0] write_data;
  logic [3:0] write_command;
  logic [GROUP_ID_W-1:0] write_group;
  logic [COLLAR_ID_W-1:0] write_collar;
  logic [1:0] write_table;

  // Register state
  logic [USER_PROGS-1:0][STORE_IDX_W-1:0] table_base;
  logic [USER_PROGS-1:0][ELEM_IDX_W-1:0] table_last;
  logic repair_command_q;  // an accepted repair or fuse command has not ended
  logic online_start_q;  // an accepted ONLINE_START whose enable may not show yet
  logic [1:0] loading_q;  // a fuse load ended less than two cycles ago

  // DECODE
  assign region = region_of(access_addr);
  assign group_index = access_addr[5:3];
  assign collar_index = access_addr[7:2];
  assign group_valid = int'(group_index) < NumGroups;
  assign collar_valid = int'(collar_index) < NumCollars;
  assign byte_mask = strobe_mask(access_strobe);
  assign merged = (current & ~byte_mask) | (access_wdata & byte_mask);
  assign command = access_strobe[0] ? access_wdata[3:0] : CMD_NONE;

  // ECC capture and injection targets
  // The ECC mask has bits only for the build's collars, so it also rejects a collar beyond them.
  assign ecc_collar = access_wdata[ECC_INJ_COLLAR+:COLLAR_ID_W];
  assign ecc_lane = access_wdata[ECC_INJ_LANE+:ECC_LANE_W];
  assign ecc_pos_valid = access_wdata[ECC_INJ_VALID+:2];
  assign ecc_pos[0] = access_wdata[ECC_INJ_POS0+:ECC_POS_W];
  assign ecc_pos[1] = access_wdata[ECC_INJ_POS1+:ECC_POS_W];
  assign ecc_target_legal = (access_strobe == 4'hF) && EccCollars[ecc_collar];
  assign ecc_inject_legal = ecc_target_legal && (ecc_lane < EccLanes[ecc_collar])
      && (!ecc_pos_valid[0] || (ecc_pos[0] < EccLaneW[ecc_collar]))
      && (!ecc_pos_valid[1] || (ecc_pos[1] < EccLaneW[ecc_collar]));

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

  // Write checks
  always_comb begin
    write_legal = 1'b0;
    command_rejected = 1'b0;
    unique case (region)
      REGION_INT_STATUS, REGION_INT_ENABLE, REGION_ERR_STATUS: write_legal = 1'b1;
      REGION_TOGGLE_BUDGET, REGION_HAMMER_COUNT, REGION_PAUSE_CYCLES: write_legal = 1'b1;
      REGION_WALK_BASE: write_legal = 1'b1;
      REGION_ONLINE_CTRL, REGION_ONLINE_MASK_LO, REGION_ONLINE_MASK_HI: write_legal = 1'b1;
      REGION_ECC_CE_THRESHOLD: write_legal = 1'b1;
      REGION_ECC_CAPTURE: write_legal = ecc_target_legal;
      REGION_ECC_INJECT: write_legal = ecc_inject_legal;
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
          CMD_RUN, CMD_KEYON, CMD_REPAIR_APPLY, CMD_FUSE_PROGRAM, CMD_FUSE_LOAD: begin
            write_legal = !busy && !fuse_running && !online_running;
            command_rejected = !write_legal;
          end
          // Scrub mode needs ECC on every selected collar. The shadows already hold every
          // earlier write here, because a write lands before the next access decodes.
          CMD_ONLINE_START: begin
            write_legal = !busy && !fuse_running && !online_running &&
                !(online_scrub_shadow && ((online_mask_shadow & ~EccCollars) != '0));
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
      online_scrub_shadow <= 1'b0;
      online_mask_shadow <= '0;
      online_rate <= OnlineRateReset;
      online_threshold <= OnlineThresholdReset;
      online_scrub <= 1'b0;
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
      ecc_ce_threshold <= '0;
      ecc_capture <= '0;
      ecc_inject_arm <= '0;
      ecc_inject <= '0;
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
      ecc_capture <= '0;
      ecc_inject_arm <= '0;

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
            online_scrub_shadow <= write_data[ONLINE_CTRL_SCRUB];
          end
          REGION_ONLINE_MASK_LO: online_mask_shadow[31:0] <= write_data & CollarMask[31:0];
          REGION_ONLINE_MASK_HI: online_mask_shadow[63:32] <= write_data & CollarMask[63:32];
          REGION_FIFO_POP: fifo_pop <= 1'b1;
          REGION_ECC_CE_THRESHOLD: ecc_ce_threshold <= write_data[ECC_COUNT_W-1:0];
          REGION_ECC_CAPTURE: ecc_capture[write_data[ECC_INJ_COLLAR+:COLLAR_ID_W]] <= 1'b1;
          REGION_ECC_INJECT: begin
            ecc_inject_arm[write_data[ECC_INJ_COLLAR+:COLLAR_ID_W]] <= 1'b1;
            ecc_inject.lane <= write_data[ECC_INJ_LANE+:ECC_LANE_W];
            ecc_inject.pos_valid <= write_data[ECC_INJ_VALID+:2];
            ecc_inject.pos[0] <= write_data[ECC_INJ_POS0+:ECC_POS_W];
            ecc_inject.pos[1] <= write_data[ECC_INJ_POS1+:ECC_POS_W];
          end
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
                online_scrub <= online_scrub_shadow;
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

  // STATUS REGISTER WRITES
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

  assign int_enable_data = merged[INT_W-1:0];

  // ASSERTIONS
  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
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
  ) && online_scrub == $past(
      online_scrub_shadow
  ));

  a_scrub_only_on_ecc_collars :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_online_start && online_scrub |-> (online_mask & ~EccCollars) == '0);

  a_run_latches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_run |-> run_cfg == $past(shadow));

  a_ecc_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ecc_capture, ecc_inject_arm}));

  a_ecc_pulse_to_ecc_collar :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ecc_capture | ecc_inject_arm) & ~EccCollars) == '0);

  a_ecc_command_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      perform && ((region == REGION_ECC_CAPTURE) || (region == REGION_ECC_INJECT))
      |-> access_strobe == 4'hF);
  /* verilator lint_on SYNCASYNCNET */

endmodule
