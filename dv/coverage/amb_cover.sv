// Cover points of the verification plan, bound into the hub and collar modules.

// COMMANDS, POPS AND GROUP END STATES
module amb_cover_access
  import amb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_decode,     // a command write is decoded
    input logic                         from_tap,
    input logic        [           3:0] command,
    input logic                         rejected,
    input logic                         apb_collision,  // APB command lost to a TAP one
    input logic                         pop_perform,
    input amb_gstate_e [MAX_GROUPS-1:0] group_state
);

  // Sampled values, zero when nothing happened
  logic [3:0] apb_accepted;
  logic [3:0] apb_rejected;
  logic [3:0] tap_accepted;
  logic [3:0] tap_rejected;
  logic [1:0] pop_master;  // 1 APB, 2 TAP
  logic collision;
  amb_gstate_e end_state;
  amb_gstate_e [MAX_GROUPS-1:0] previous;

  // Every command from each master, taken and turned away. ABORT is never rejected.
  covergroup command_cg;
    apb_accepted_cp: coverpoint apb_accepted {
      bins run = {CMD_RUN};
      bins abort = {CMD_ABORT};
      bins keyon = {CMD_KEYON};
      bins fifo_clear = {CMD_FIFO_CLEAR};
      bins repair_apply = {CMD_REPAIR_APPLY};
      bins fuse_program = {CMD_FUSE_PROGRAM};
      bins fuse_load = {CMD_FUSE_LOAD};
      bins online_start = {CMD_ONLINE_START};
      bins online_stop = {CMD_ONLINE_STOP};
    }
    apb_rejected_cp: coverpoint apb_rejected {
      bins run = {CMD_RUN};
      bins keyon = {CMD_KEYON};
      bins fifo_clear = {CMD_FIFO_CLEAR};
      bins repair_apply = {CMD_REPAIR_APPLY};
      bins fuse_program = {CMD_FUSE_PROGRAM};
      bins fuse_load = {CMD_FUSE_LOAD};
      bins online_start = {CMD_ONLINE_START};
      bins online_stop = {CMD_ONLINE_STOP};
    }
    tap_accepted_cp: coverpoint tap_accepted {
      bins run = {CMD_RUN};
      bins abort = {CMD_ABORT};
      bins keyon = {CMD_KEYON};
      bins fifo_clear = {CMD_FIFO_CLEAR};
      bins repair_apply = {CMD_REPAIR_APPLY};
      bins fuse_program = {CMD_FUSE_PROGRAM};
      bins fuse_load = {CMD_FUSE_LOAD};
      bins online_start = {CMD_ONLINE_START};
      bins online_stop = {CMD_ONLINE_STOP};
    }
    tap_rejected_cp: coverpoint tap_rejected {
      bins run = {CMD_RUN};
      bins keyon = {CMD_KEYON};
      bins fifo_clear = {CMD_FIFO_CLEAR};
      bins repair_apply = {CMD_REPAIR_APPLY};
      bins fuse_program = {CMD_FUSE_PROGRAM};
      bins fuse_load = {CMD_FUSE_LOAD};
      bins online_start = {CMD_ONLINE_START};
      bins online_stop = {CMD_ONLINE_STOP};
    }
    same_cycle_cp: coverpoint collision {bins apb_lost = {1'b1};}
    pop_cp: coverpoint pop_master {bins apb = {2'd1}; bins tap = {2'd2};}
  endgroup

  // Every group end state
  covergroup group_end_cg;
    end_state_cp: coverpoint end_state {
      bins pass = {GSTATE_PASS};
      bins fail = {GSTATE_FAIL};
      bins timeout = {GSTATE_TIMEOUT};
      bins skipped = {GSTATE_SKIPPED};
      bins aborted = {GSTATE_ABORTED};
    }
  endgroup

  command_cg   command_cover = new;
  group_end_cg group_end_cover = new;

  always_comb begin
    apb_accepted = '0;
    apb_rejected = '0;
    tap_accepted = '0;
    tap_rejected = '0;
    if (cmd_decode && !from_tap && !rejected) apb_accepted = command;
    if (cmd_decode && !from_tap && rejected) apb_rejected = command;
    if (cmd_decode && from_tap && !rejected) tap_accepted = command;
    if (cmd_decode && from_tap && rejected) tap_rejected = command;
    collision  = apb_collision;
    pop_master = !pop_perform ? 2'd0 : from_tap ? 2'd2 : 2'd1;
  end

  always @(posedge clk) begin
    if (rst_n && (cmd_decode || apb_collision || pop_perform)) command_cover.sample();
  end

  // A group end is its first cycle in an end state
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (group_state[g] != previous[g] && group_state[g] > GSTATE_RUNNING) begin
          end_state = group_state[g];
          group_end_cover.sample();
        end
      end
    end
    previous <= group_state;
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

  covergroup fifo_cg;
    production_drop_cp: coverpoint root_drop {bins hit = {1'b1};}
    diagnostic_wait_cp: coverpoint diag_wait {bins hit = {1'b1};}
    local_drop_cp: coverpoint local_drop {bins hit = {1'b1};}
    both_cp: coverpoint (diag_wait && (root_drop || local_drop)) {bins hit = {1'b1};}
    pop_arrive_cp: coverpoint pop_arrive {bins hit = {1'b1};}
  endgroup

  fifo_cg fifo_cover = new;

  always @(posedge clk) begin
    if (rst_n && (root_drop || diag_wait || local_drop || pop_arrive)) fifo_cover.sample();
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

  covergroup steal_cg;
    run_cp: coverpoint run {bins first = {2'd1}; bins second = {2'd2};}
    waiting_cp: coverpoint waiting {bins idle = {1'b0}; bins blocked = {1'b1};}
    run_waiting_cross: cross run_cp, waiting_cp;
  endgroup

  covergroup held_cg;
    write_cp: coverpoint wr_held_hit {bins merged = {1'b1};}
    read_cp: coverpoint rd_held_hit {bins answered = {1'b1};}
  endgroup

  steal_cg steal_cover = new;
  held_cg  held_cover = new;

  always @(posedge clk) begin
    if (rst_n && steal) steal_cover.sample();
    if (rst_n && (wr_held_hit || rd_held_hit)) held_cover.sample();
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
    .pop_perform(perform && (region == REGION_FIFO_POP)),
    .group_state(group_state)
);

bind amb_fail_fifo amb_cover_fifo u_cover_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .root_drop(root_drop),
    .diag_wait(link_valid[0] && link_data[0].diag && full && !fifo_clear),
    .local_drop(|local_drop),
    .pop_arrive(pop_taken && root_store)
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
