// Online test controller: collar enables, stop drain, error and pass roll-up.
module amb_online
  import amb_pkg::*;
#(
    parameter amb_cfg_t CFG = amb_build(BUILD_DEFAULT)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cmd_start,
    input  logic                              cmd_stop,
    input  logic            [           15:0] rate,
    input  logic            [            7:0] steal_threshold,
    input  logic                              scrub,
    input  logic            [MAX_COLLARS-1:0] mask,
    output logic                              enabled,
    output logic            [MAX_COLLARS-1:0] collar_en,
    output amb_online_ctl_t                   ctl,
    input  logic            [MAX_COLLARS-1:0] collar_busy,
    input  logic            [MAX_COLLARS-1:0] collar_err,
    input  logic            [MAX_COLLARS-1:0] collar_pass,
    output logic                              error,
    output logic            [COLLAR_ID_W-1:0] first_collar,
    output logic            [           15:0] passes,
    output logic                              evt_online_err
);

  localparam int unsigned N = int'(CFG.num_collars);
  localparam logic [MAX_COLLARS-1:0] BuildMask = (N >= MAX_COLLARS) ? '1 :
      MAX_COLLARS'((65'd1 << N) - 65'd1);
  // Cycles before the collars' busy flags can be trusted after a stop: the enable's way out and
  // the busy flag's way back over the link, plus the collar's own registers
  localparam int unsigned DrainCycles = 2 * int'(CFG.link_stages) + 8;
  localparam int unsigned DrainW = clog2u(DrainCycles + 1);
  localparam int unsigned Groups = MAX_COLLARS / 8;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_RUN   = 2'd1,
    ST_DRAIN = 2'd2
  } state_e;

  state_e state_q;
  logic [MAX_COLLARS-1:0] mask_q;
  logic [15:0] rate_q;
  logic [7:0] threshold_q;
  logic scrub_q;
  logic [DrainW-1:0] drain_q;
  logic start;
  logic released;

  // RUN CONTROL
  // A start is taken only when idle, and a stop only while running.
  assign start = cmd_start && (state_q == ST_IDLE);
  assign released = (drain_q == '0) && ((collar_busy & mask_q) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mask_q <= '0;
      rate_q <= '0;
      threshold_q <= '0;
      scrub_q <= 1'b0;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_RUN;
            mask_q <= mask & BuildMask;
            rate_q <= rate;
            threshold_q <= steal_threshold;
            scrub_q <= scrub;
          end
        end
        ST_RUN: begin
          if (cmd_stop) begin
            state_q <= ST_DRAIN;
            drain_q <= DrainW'(DrainCycles);
          end
        end
        ST_DRAIN: begin
          if (drain_q != '0) drain_q <= drain_q - 1'b1;
          if (released) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign enabled   = (state_q != ST_IDLE);
  assign collar_en = (state_q == ST_RUN) ? mask_q : '0;

  always_comb begin
    ctl = '0;
    ctl.enable = (state_q == ST_RUN);
    ctl.rate = rate_q;
    ctl.steal_threshold = threshold_q;
    ctl.scrub = scrub_q;
  end

  // ERRORS
  // A collar's error is sticky there, so its rising edge marks its first error. The lowest
  // collar wins when several rise together.
  logic [MAX_COLLARS-1:0] err_prev_q;
  logic [MAX_COLLARS-1:0] err_rise;
  logic error_q;
  logic [COLLAR_ID_W-1:0] first_q;
  logic evt_q;
  logic [COLLAR_ID_W-1:0] rise_index;

  assign err_rise = collar_err & ~err_prev_q & mask_q;

  always_comb begin
    rise_index = '0;
    for (int c = MAX_COLLARS - 1; c >= 0; c--) begin
      if (err_rise[c]) rise_index = COLLAR_ID_W'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_prev_q <= '0;
      error_q <= 1'b0;
      first_q <= '0;
      evt_q <= 1'b0;
    end else begin
      err_prev_q <= collar_err;
      evt_q <= (err_rise != '0) && (state_q != ST_IDLE);
      if (start) begin
        error_q <= 1'b0;
        first_q <= '0;
      end else if ((err_rise != '0) && (state_q != ST_IDLE) && !error_q) begin
        error_q <= 1'b1;
        first_q <= rise_index;
      end
    end
  end

  assign error = error_q;
  assign first_collar = first_q;
  assign evt_online_err = evt_q;

  // PASS COUNT
  // Pass pulses are counted in eight-collar groups, then summed, one register stage each.
  logic [MAX_COLLARS-1:0] pass_q;
  logic [Groups-1:0][3:0] group_q;
  logic [Groups-1:0][3:0] group_d;
  logic [6:0] total_q;
  logic [6:0] total_d;
  logic [15:0] passes_q;
  logic [16:0] passes_sum;

  always_comb begin
    for (int g = 0; g < int'(Groups); g++) begin
      group_d[g] = '0;
      for (int b = 0; b < 8; b++) group_d[g] = group_d[g] + 4'(pass_q[8*g+b]);
    end
    total_d = '0;
    for (int g = 0; g < int'(Groups); g++) total_d = total_d + 7'(group_q[g]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q  <= '0;
      group_q <= '0;
      total_q <= '0;
    end else if (start) begin
      pass_q  <= '0;
      group_q <= '0;
      total_q <= '0;
    end else begin
      pass_q  <= collar_pass & mask_q;
      group_q <= group_d;
      total_q <= total_d;
    end
  end

  assign passes_sum = {1'b0, passes_q} + 17'(total_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) passes_q <= '0;
    else if (start) passes_q <= '0;
    else passes_q <= passes_sum[16] ? 16'hFFFF : passes_sum[15:0];
  end

  assign passes = passes_q;

  // ASSERTIONS
  // Checked at the clock edge, so a random state before the first reset is never judged.
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((collar_en & ~BuildMask) == '0);
      assert (!(state_q == ST_IDLE) || (collar_en == '0));
    end
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_DRAIN) |-> collar_en == '0);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_stop && (state_q == ST_RUN) |=>
                   (state_q == ST_DRAIN));
  /* verilator lint_on SYNCASYNCNET */

endmodule
