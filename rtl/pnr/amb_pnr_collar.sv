// One layout-build collar with its link and macros, laid out as a unit of its own.
module amb_pnr_collar
  import amb_pkg::*;
#(
    parameter int unsigned COLLAR_ID = 0,
    localparam amb_cfg_t CFG = amb_build(BUILD_LAYOUT)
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
    output amb_func_rsp_t func_rsp
);

  // LINK AND COLLAR
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  amb_mem_req_t spare_req;
  amb_mem_rsp_t spare_rsp;

  amb_synth_collar #(
      .BUILD    (BUILD_LAYOUT),
      .COLLAR_ID(COLLAR_ID)
  ) u_synth_collar (
      .clk           (clk),
      .rst_n         (rst_n),
      .hub_cmd       (hub_cmd),
      .hub_rsp       (hub_rsp),
      .hub_fail_valid(hub_fail_valid),
      .hub_fail_ready(hub_fail_ready),
      .hub_fail      (hub_fail),
      .func_req      (func_req),
      .func_rsp      (func_rsp),
      .mem_req       (mem_req),
      .mem_rsp       (mem_rsp),
      .spare_req     (spare_req),
      .spare_rsp     (spare_rsp)
  );

  // MACROS
  amb_pnr_macros #(
      .SHAPE    (CFG.shape[COLLAR_ID]),
      .COLLAR_ID(COLLAR_ID)
  ) u_macros (
      .clk      (clk),
      .mem_req  (mem_req),
      .mem_rsp  (mem_rsp),
      .spare_req(spare_req),
      .spare_rsp(spare_rsp)
  );

endmodule
