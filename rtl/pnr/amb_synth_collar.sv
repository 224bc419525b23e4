// One collar of any build with its link, synthesized alone with its macro ports at the boundary.
module amb_synth_collar
  import amb_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    parameter int unsigned COLLAR_ID = 0,
    localparam amb_cfg_t CFG = amb_build(BUILD)
) (
    input  logic          clk,
    input  logic          rst_n,           // core reset from the hub
    // Hub side of the link
    input  amb_cmd_t      hub_cmd,
    output amb_rsp_t      hub_rsp,
    output logic          hub_fail_valid,
    input  logic          hub_fail_ready,
    output amb_fail_t     hub_fail,
    // Functional side
    input  amb_func_req_t func_req,
    output amb_func_rsp_t func_rsp,
    // Main and spare-row macros
    output amb_mem_req_t  mem_req,
    input  amb_mem_rsp_t  mem_rsp,
    output amb_mem_req_t  spare_req,
    input  amb_mem_rsp_t  spare_rsp
);

  // LINK
  amb_cmd_t collar_cmd;
  amb_rsp_t collar_rsp;
  logic collar_fail_valid;
  logic collar_fail_ready;
  amb_fail_t collar_fail;

  amb_link #(
      .STAGES(int'(CFG.link_stages))
  ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .hub_cmd          (hub_cmd),
      .hub_rsp          (hub_rsp),
      .hub_fail_valid   (hub_fail_valid),
      .hub_fail_ready   (hub_fail_ready),
      .hub_fail         (hub_fail),
      .collar_cmd       (collar_cmd),
      .collar_rsp       (collar_rsp),
      .collar_fail_valid(collar_fail_valid),
      .collar_fail_ready(collar_fail_ready),
      .collar_fail      (collar_fail)
  );

  // COLLAR
  amb_collar #(
      .SHAPE    (CFG.shape[COLLAR_ID]),
      .COLLAR_ID(COLLAR_ID)
  ) u_collar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (collar_cmd),
      .rsp       (collar_rsp),
      .fail_valid(collar_fail_valid),
      .fail      (collar_fail),
      .fail_ready(collar_fail_ready),
      .func_req  (func_req),
      .func_rsp  (func_rsp),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .spare_req (spare_req),
      .spare_rsp (spare_rsp)
  );

  // CONFIGURATION CHECK
  if (!cfg_ok(CFG) || COLLAR_ID >= int'(CFG.num_collars)) begin : g_collar_error
    $error("amb_synth_collar: build %0d has no collar %0d", BUILD, COLLAR_ID);
  end

endmodule
