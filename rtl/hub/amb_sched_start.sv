// Scheduler slots: first-fit start of pending groups under the toggle budget, retire and timeouts.
module amb_sched_start
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(0),
    localparam int unsigned Slots = int'(CFG.num_slots)
) (
    input logic clk,
    input logic rst_n,
    // Run control
    input logic start_any,
    input logic [BUDGET_W-1:0] start_budget,
    input logic [BUDGET_W-1:0] budget,
    input logic sched_phase,
    input logic abort_now,
    input logic cmd_abort,
    // Group table
    input amb_gstate_e [MAX_GROUPS-1:0] group_state,
    input logic [MAX_GROUPS-1:0][BUDGET_W-1:0] group_width,
    input logic [MAX_GROUPS-1:0][TIMEOUT_W-1:0] group_timeout,
    // Launch and retire
    output logic choice_valid,
    output logic launch_fire,
    output logic [GROUP_ID_W-1:0] launch_group,
    output logic [SLOT_ID_W-1:0] launch_slot,
    output logic retire_any,
    output logic [SLOT_ID_W-1:0] retire_slot,
    output logic [GROUP_ID_W-1:0] retire_group,
    output amb_gstate_e retire_state,
    output logic [31:0] retire_cycles,
    output logic [MAX_SLOTS-1:0] slot_busy,
    output logic [MAX_SLOTS-1:0][GROUP_ID_W-1:0] slot_group,
    output logic evt_timeout,
    // Sequencer slots
    output logic [Slots-1:0] seq_launch,
    output logic [Slots-1:0] seq_release,
    output logic [Slots-1:0] seq_abort,
    input logic [MAX_SLOTS-1:0] seq_running,
    input logic [MAX_SLOTS-1:0] seq_finished,
    input logic [MAX_SLOTS-1:0] seq_aborted,
    input logic [MAX_SLOTS-1:0] seq_fail,
    input logic [MAX_SLOTS-1:0] seq_stalled
);

  // STATE
  logic                                  choice_valid_q;
  logic [GROUP_ID_W-1:0]                 choice_group_q;
  logic [ SLOT_ID_W-1:0]                 choice_slot_q;
  logic [  BUDGET_W-1:0]                 budget_free_q;
  logic [ MAX_SLOTS-1:0]                 slot_busy_q;
  logic [ MAX_SLOTS-1:0][GROUP_ID_W-1:0] slot_group_q;
  logic [ MAX_SLOTS-1:0][  BUDGET_W-1:0] slot_width_q;
  logic [ MAX_SLOTS-1:0][ TIMEOUT_W-1:0] slot_timeout_q;
  logic [ MAX_SLOTS-1:0][ TIMEOUT_W-1:0] slot_timer_q;
  logic [ MAX_SLOTS-1:0]                 slot_timed_out_q;
  logic [ MAX_SLOTS-1:0]                 slot_timer_hit_q;
  logic [ MAX_SLOTS-1:0][          31:0] slot_cycles_q;
  logic                                  evt_timeout_q;

  // FIRST-FIT CHOICE
  logic [MAX_GROUPS-1:0]                 fits;
  logic [ MAX_SLOTS-1:0]                 slot_free;
  logic                                  choose_now;
  logic [GROUP_ID_W-1:0]                 fit_group;
  logic [ SLOT_ID_W-1:0]                 free_slot;

  always_comb begin
    for (int g = 0; g < MAX_GROUPS; g++) begin
      fits[g] = (group_state[g] == GSTATE_PENDING) && (group_width[g] <= budget_free_q);
    end
    for (int s = 0; s < MAX_SLOTS; s++) slot_free[s] = (s < Slots) && !slot_busy_q[s];
    fit_group = '0;
    for (int g = MAX_GROUPS - 1; g >= 0; g--) if (fits[g]) fit_group = GROUP_ID_W'(g);
    free_slot = '0;
    for (int s = MAX_SLOTS - 1; s >= 0; s--) if (slot_free[s]) free_slot = SLOT_ID_W'(s);
  end

  assign choose_now  = sched_phase && !choice_valid_q && !abort_now && (|fits) && (|slot_free);
  assign launch_fire = choice_valid_q && !abort_now;

  // RETIRE
  // One finished slot is retired per cycle, the lowest-numbered first.
  always_comb begin
    retire_any  = 1'b0;
    retire_slot = '0;
    for (int s = MAX_SLOTS - 1; s >= 0; s--) begin
      if (slot_busy_q[s] && seq_finished[s]) begin
        retire_any  = 1'b1;
        retire_slot = SLOT_ID_W'(s);
      end
    end
    retire_group  = slot_group_q[retire_slot];
    retire_cycles = slot_cycles_q[retire_slot];
    if (seq_aborted[retire_slot]) begin
      retire_state = slot_timed_out_q[retire_slot] ? GSTATE_TIMEOUT : GSTATE_ABORTED;
    end else begin
      retire_state = seq_fail[retire_slot] ? GSTATE_FAIL : GSTATE_PASS;
    end
  end

  // TIMEOUT
  logic [MAX_SLOTS-1:0] expire;
  logic [MAX_SLOTS-1:0] slot_launch;
  logic [MAX_SLOTS-1:0] slot_release;

  always_comb begin
    for (int s = 0; s < MAX_SLOTS; s++) begin
      expire[s] = slot_busy_q[s] && seq_running[s] && slot_timer_hit_q[s];
      slot_launch[s] = launch_fire && (choice_slot_q == SLOT_ID_W'(s));
      slot_release[s] = retire_any && (retire_slot == SLOT_ID_W'(s));
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      seq_abort[s] = slot_busy_q[s] && seq_running[s] && (expire[s] || cmd_abort);
    end
  end

  // SLOTS AND BUDGET
  logic [BUDGET_W-1:0] launch_width;
  logic [BUDGET_W-1:0] retire_width;

  assign launch_width = launch_fire ? group_width[choice_group_q] : '0;
  assign retire_width = retire_any ? slot_width_q[retire_slot] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_valid_q <= 1'b0;
      choice_group_q <= '0;
      choice_slot_q <= '0;
      budget_free_q <= '0;
      slot_busy_q <= '0;
      slot_group_q <= '0;
      slot_width_q <= '0;
      slot_timeout_q <= '0;
      slot_timer_q <= '0;
      slot_timed_out_q <= '0;
      slot_timer_hit_q <= '0;
      slot_cycles_q <= '0;
      evt_timeout_q <= 1'b0;
    end else begin
      choice_valid_q <= choose_now;
      if (choose_now) begin
        choice_group_q <= fit_group;
        choice_slot_q  <= free_slot;
      end
      evt_timeout_q <= |expire;

      if (start_any) begin
        budget_free_q <= start_budget;
      end else begin
        budget_free_q <= budget_free_q - launch_width + retire_width;
      end

      for (int s = 0; s < MAX_SLOTS; s++) begin
        // The compare is registered, so the abort leaves one cycle after the count is reached.
        slot_timer_hit_q[s] <= slot_busy_q[s] && (slot_timeout_q[s] != '0)
            && (slot_timer_q[s] >= slot_timeout_q[s]);
        if (slot_busy_q[s]) begin
          slot_cycles_q[s] <= slot_cycles_q[s] + 1'b1;
          if (seq_running[s] && !seq_stalled[s]) slot_timer_q[s] <= slot_timer_q[s] + 1'b1;
          if (expire[s]) slot_timed_out_q[s] <= 1'b1;
        end
        if (slot_launch[s]) begin
          slot_busy_q[s] <= 1'b1;
          slot_group_q[s] <= choice_group_q;
          slot_width_q[s] <= group_width[choice_group_q];
          slot_timeout_q[s] <= group_timeout[choice_group_q];
          slot_timer_q[s] <= '0;
          slot_timed_out_q[s] <= 1'b0;
          slot_timer_hit_q[s] <= 1'b0;
          slot_cycles_q[s] <= 32'd1;
        end
        if (slot_release[s]) slot_busy_q[s] <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign choice_valid = choice_valid_q;
  assign launch_group = choice_group_q;
  assign launch_slot = choice_slot_q;
  assign slot_busy = slot_busy_q;
  assign slot_group = slot_group_q;
  assign evt_timeout = evt_timeout_q;
  assign seq_launch = slot_launch[Slots-1:0];
  assign seq_release = slot_release[Slots-1:0];

  // ASSERTIONS
  logic [BUDGET_W-1:0] budget_in_use;

  always_comb begin
    budget_in_use = '0;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      if (slot_busy_q[s]) budget_in_use += slot_width_q[s];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) budget_in_use <= budget)
  else $error("amb_sched_start: budget in use exceeds the toggle budget");

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_phase |-> budget_in_use + budget_free_q == budget)
  else $error("amb_sched_start: free budget out of step with the running groups");

  assert property (@(posedge clk) disable iff (!rst_n) launch_fire |-> !slot_busy_q[choice_slot_q])
  else $error("amb_sched_start: group started on a busy slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      launch_fire |-> group_width[choice_group_q] <= budget_free_q)
  else $error("amb_sched_start: group started beyond the free budget");

endmodule
