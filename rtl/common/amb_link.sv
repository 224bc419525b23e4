// Hub-to-collar link: register stages on commands and responses, skid buffers on fail records.
module amb_link
  import amb_pkg::*;
#(
    parameter int unsigned STAGES = 1,
    parameter type cmd_t = amb_cmd_t,
    parameter type rsp_t = amb_rsp_t,
    parameter type fail_t = amb_fail_t
) (
    input  logic  clk,
    input  logic  rst_n,
    // Hub side
    input  cmd_t  hub_cmd,
    output rsp_t  hub_rsp,
    output logic  hub_fail_valid,
    input  logic  hub_fail_ready,
    output fail_t hub_fail,
    // Collar side
    output cmd_t  collar_cmd,
    input  rsp_t  collar_rsp,
    input  logic  collar_fail_valid,
    output logic  collar_fail_ready,
    input  fail_t collar_fail
);

  // The command and response flops have arrays of their own, apart from the link inputs, so the
  // linter sees no path from a link input to its output.
  cmd_t  cmd_q     [  STAGES];
  rsp_t  rsp_q     [  STAGES];
  cmd_t  cmd_in    [  STAGES];
  rsp_t  rsp_in    [  STAGES];
  logic  fail_valid[STAGES+1];
  logic  fail_ready[STAGES+1];
  fail_t fail_stage[STAGES+1];

  // Stage 0 sits at the source of each direction.
  assign collar_cmd         = cmd_q[STAGES-1];
  assign hub_rsp            = rsp_q[STAGES-1];
  assign fail_valid[0]      = collar_fail_valid;
  assign fail_stage[0]      = collar_fail;
  assign collar_fail_ready  = fail_ready[0];
  assign hub_fail_valid     = fail_valid[STAGES];
  assign hub_fail           = fail_stage[STAGES];
  assign fail_ready[STAGES] = hub_fail_ready;

  // STAGES
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    if (s == 0) begin : g_first
      assign cmd_in[s] = hub_cmd;
      assign rsp_in[s] = collar_rsp;
    end else begin : g_next
      assign cmd_in[s] = cmd_q[s-1];
      assign rsp_in[s] = rsp_q[s-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_q[s] <= '0;
        rsp_q[s] <= '0;
      end else begin
        cmd_q[s] <= cmd_in[s];
        rsp_q[s] <= rsp_in[s];
      end
    end

    amb_skid #(
        .data_t(fail_t)
    ) u_fail_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fail_valid[s]),
        .in_ready (fail_ready[s]),
        .in_data  (fail_stage[s]),
        .out_valid(fail_valid[s+1]),
        .out_ready(fail_ready[s+1]),
        .out_data (fail_stage[s+1])
    );
  end

  // ASSERTIONS
  initial begin
    assert (STAGES >= 1 && STAGES <= 4)
    else $fatal(1, "amb_link: stage count out of range");
  end

  a_fail_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hub_fail_valid && !hub_fail_ready |=> hub_fail_valid && $stable(
      hub_fail
  ));

endmodule
