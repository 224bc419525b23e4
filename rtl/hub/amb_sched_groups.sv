// Scheduler group table: group widths summed chunk by chunk, group states and the run result.
module amb_sched_groups
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(0)
) (
    input logic clk,
    input logic rst_n,
    // Run control
    input logic start_any,
    input logic [MAX_GROUPS-1:0] start_enable,
    input logic width_phase,
    input logic check_phase,
    input logic abort_now,
    input logic [BUDGET_W-1:0] budget,
    input logic [MAX_COLLARS-1:0][GROUP_ID_W-1:0] collar_group,
    output logic widths_done,
    output logic any_pending,
    output logic run_clean,
    output logic evt_over_budget,
    // Launch and retire
    input logic launch_fire,
    input logic [GROUP_ID_W-1:0] launch_group,
    input logic [SLOT_ID_W-1:0] launch_slot,
    input logic retire_any,
    input logic [GROUP_ID_W-1:0] retire_group,
    input amb_gstate_e retire_state,
    input logic [31:0] retire_cycles,
    // Slot owners, for the checks
    input logic [MAX_SLOTS-1:0] slot_busy,
    input logic [MAX_SLOTS-1:0][GROUP_ID_W-1:0] slot_group,
    // Group table
    output amb_gstate_e [MAX_GROUPS-1:0] group_state,
    output logic [MAX_GROUPS-1:0][BUDGET_W-1:0] group_width,
    output logic [MAX_GROUPS-1:0][31:0] group_cycles
);

  localparam int unsigned N = int'(CFG.num_collars);
  localparam int unsigned ChunkSize = 4;  // collars summed per cycle
  localparam int unsigned Chunks = (N + ChunkSize - 1) / ChunkSize;
  localparam int unsigned ChunkW = clog2u(Chunks + 1);
  localparam int unsigned IoW = 8;

  typedef logic [MAX_COLLARS-1:0][IoW-1:0] io_table_t;

  // Elaboration-time helper, reads the shape table only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic io_table_t io_widths(input amb_cfg_t cfg);
    io_table_t t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) t[c] = IoW'(shape_io_w(cfg.shape[c]));
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam io_table_t IoWidth = io_widths(CFG);

  typedef logic [MAX_GROUPS-1:0][BUDGET_W-1:0] width_table_t;

  // Widths of the default groups, shown from reset until the first run sums its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic width_table_t default_widths(input amb_cfg_t cfg);
    width_table_t t;
    t = '0;
    for (int c = 0; c < int'(cfg.num_collars); c++) begin
      t[cfg.shape[c].group] = t[cfg.shape[c].group] + BUDGET_W'(shape_io_w(cfg.shape[c]));
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam width_table_t DefaultWidth = default_widths(CFG);

  // STATE
  amb_gstate_e [MAX_GROUPS-1:0]                 gstate_q;
  logic        [MAX_GROUPS-1:0][  BUDGET_W-1:0] width_q;
  logic        [MAX_GROUPS-1:0][ SLOT_ID_W-1:0] group_slot_q;
  logic        [MAX_GROUPS-1:0][          31:0] group_cycles_q;
  logic        [    ChunkW-1:0]                 chunk_q;
  logic                                         chunk_valid_q;
  logic        [ ChunkSize-1:0][GROUP_ID_W-1:0] chunk_group_q;
  logic        [ ChunkSize-1:0][       IoW-1:0] chunk_width_q;
  logic                                         evt_over_budget_q;

  // GROUP WIDTH CHUNKS
  logic        [MAX_GROUPS-1:0][  BUDGET_W-1:0] chunk_sum;

  assign widths_done = chunk_q == ChunkW'(Chunks);

  always_comb begin
    for (int g = 0; g < MAX_GROUPS; g++) begin
      chunk_sum[g] = '0;
      for (int j = 0; j < ChunkSize; j++) begin
        if (chunk_group_q[j] == GROUP_ID_W'(g)) chunk_sum[g] += BUDGET_W'(chunk_width_q[j]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
      chunk_valid_q <= 1'b0;
      chunk_group_q <= '0;
      chunk_width_q <= '0;
      evt_over_budget_q <= 1'b0;
    end else begin
      chunk_valid_q <= 1'b0;
      evt_over_budget_q <= 1'b0;
      if (start_any) chunk_q <= '0;
      if (width_phase && !widths_done) begin
        chunk_q <= chunk_q + 1'b1;
        chunk_valid_q <= 1'b1;
        for (int j = 0; j < ChunkSize; j++) begin
          chunk_group_q[j] <= collar_group[ChunkSize*int'(chunk_q)+j];
          chunk_width_q[j] <= IoWidth[ChunkSize*int'(chunk_q)+j];
        end
      end
      if (check_phase) begin
        for (int g = 0; g < MAX_GROUPS; g++) begin
          if ((gstate_q[g] == GSTATE_PENDING) && (width_q[g] > budget) && !abort_now) begin
            evt_over_budget_q <= 1'b1;
          end
        end
      end
    end
  end

  // GROUP TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gstate_q <= {MAX_GROUPS{GSTATE_IDLE}};
      width_q <= DefaultWidth;
      group_slot_q <= '0;
      group_cycles_q <= '0;
    end else begin
      if (start_any) begin
        for (int g = 0; g < MAX_GROUPS; g++) begin
          gstate_q[g] <= start_enable[g] ? GSTATE_PENDING : GSTATE_IDLE;
        end
        width_q <= '0;
        group_cycles_q <= '0;
      end else begin
        if (chunk_valid_q) begin
          for (int g = 0; g < MAX_GROUPS; g++) width_q[g] <= width_q[g] + chunk_sum[g];
        end
        for (int g = 0; g < MAX_GROUPS; g++) begin
          if (gstate_q[g] == GSTATE_PENDING) begin
            if (abort_now) begin
              gstate_q[g] <= GSTATE_ABORTED;
            end else if (check_phase) begin
              if (width_q[g] == '0) gstate_q[g] <= GSTATE_IDLE;
              else if (width_q[g] > budget) gstate_q[g] <= GSTATE_SKIPPED;
            end
          end
        end
        if (launch_fire) begin
          gstate_q[launch_group] <= GSTATE_RUNNING;
          group_slot_q[launch_group] <= launch_slot;
        end
        if (retire_any) begin
          gstate_q[retire_group] <= retire_state;
          group_cycles_q[retire_group] <= retire_cycles;
        end
      end
    end
  end

  // RUN END
  always_comb begin
    any_pending = 1'b0;
    run_clean   = 1'b1;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (gstate_q[g] == GSTATE_PENDING) any_pending = 1'b1;
      if ((gstate_q[g] == GSTATE_FAIL) || (gstate_q[g] == GSTATE_TIMEOUT)
          || (gstate_q[g] == GSTATE_SKIPPED) || (gstate_q[g] == GSTATE_ABORTED)) begin
        run_clean = 1'b0;
      end
    end
  end

  // OUTPUTS
  assign group_state = gstate_q;
  assign group_width = width_q;
  assign group_cycles = group_cycles_q;
  assign evt_over_budget = evt_over_budget_q;

  // ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_fire |-> gstate_q[launch_group] == GSTATE_PENDING)
  else $error("amb_sched_groups: group started twice in one run");

  assert property (@(posedge clk) disable iff (!rst_n) int'(chunk_q) <= Chunks)
  else $error("amb_sched_groups: width chunk beyond the last collar");

  for (genvar g = 0; g < MAX_GROUPS; g++) begin : g_group_check
    assert property (@(posedge clk) disable iff (!rst_n)
        (gstate_q[g] == GSTATE_RUNNING) |->
        slot_busy[group_slot_q[g]] && (slot_group[group_slot_q[g]] == GROUP_ID_W'(g)))
    else $error("amb_sched_groups: running group %0d holds no slot", g);
  end

endmodule
