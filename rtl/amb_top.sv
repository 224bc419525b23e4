// Top level of the memory BIST and repair subsystem: one hub, and a link and a collar per memory.
module amb_top
  import amb_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    parameter amb_cfg_t CFG = amb_build(BUILD),
    parameter type func_req_t = amb_func_req_t,
    parameter type func_rsp_t = amb_func_rsp_t,
    parameter type mem_req_t = amb_mem_req_t,
    parameter type mem_rsp_t = amb_mem_rsp_t,
    localparam int unsigned N = int'(CFG.num_collars)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              tck,
    input  logic              trst_n,
    input  logic              tms,
    input  logic              tdi,
    output logic              tdo,
    output logic              tdo_en,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic      [ 15:0] paddr,
    input  logic      [ 31:0] pwdata,
    input  logic      [  3:0] pstrb,
    input  logic      [  2:0] pprot,
    output logic      [ 31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq,
    output logic              fuse_req_valid,
    input  logic              fuse_req_ready,
    output logic              fuse_req_write,
    output logic      [  9:0] fuse_req_addr,
    output logic      [ 31:0] fuse_req_wdata,
    input  logic              fuse_rsp_valid,
    input  logic      [ 31:0] fuse_rsp_rdata,
    input  logic              keyon_req,
    output logic              keyon_done,
    output logic              keyon_pass,
    input  func_req_t [N-1:0] func_req,
    output func_rsp_t [N-1:0] func_rsp,
    output mem_req_t  [N-1:0] mem_req,
    input  mem_rsp_t  [N-1:0] mem_rsp,
    output mem_req_t  [N-1:0] spare_req,
    input  mem_rsp_t  [N-1:0] spare_rsp
);

  // CONFIGURATION CHECK
  if (!cfg_ok(CFG)) begin : g_cfg_error
    $error("amb_top: configuration of build %0d is out of range", BUILD);
  end

  // HUB
  logic              core_rst_n;
  amb_cmd_t  [N-1:0] hub_cmd;
  amb_rsp_t  [N-1:0] hub_rsp;
  logic      [N-1:0] hub_fail_valid;
  logic      [N-1:0] hub_fail_ready;
  amb_fail_t [N-1:0] hub_fail;

  amb_hub #(
      .CFG(CFG)
  ) u_hub (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_write(fuse_req_write),
      .fuse_req_addr (fuse_req_addr),
      .fuse_req_wdata(fuse_req_wdata),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_rdata(fuse_rsp_rdata),
      .keyon_req     (keyon_req),
      .keyon_done    (keyon_done),
      .keyon_pass    (keyon_pass),
      .cmd           (hub_cmd),
      .rsp           (hub_rsp),
      .fail_valid    (hub_fail_valid),
      .fail_ready    (hub_fail_ready),
      .fail          (hub_fail)
  );

  // COLLARS
  for (genvar i = 0; i < N; i++) begin : g_collar
    amb_cmd_t  collar_cmd;
    amb_rsp_t  collar_rsp;
    logic      collar_fail_valid;
    logic      collar_fail_ready;
    amb_fail_t collar_fail;

    amb_link #(
        .STAGES(int'(CFG.link_stages))
    ) u_link (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .hub_cmd          (hub_cmd[i]),
        .hub_rsp          (hub_rsp[i]),
        .hub_fail_valid   (hub_fail_valid[i]),
        .hub_fail_ready   (hub_fail_ready[i]),
        .hub_fail         (hub_fail[i]),
        .collar_cmd       (collar_cmd),
        .collar_rsp       (collar_rsp),
        .collar_fail_valid(collar_fail_valid),
        .collar_fail_ready(collar_fail_ready),
        .collar_fail      (collar_fail)
    );

    amb_collar #(
        .SHAPE     (CFG.shape[i]),
        .COLLAR_ID (i),
        .func_req_t(func_req_t),
        .func_rsp_t(func_rsp_t),
        .mem_req_t (mem_req_t),
        .mem_rsp_t (mem_rsp_t)
    ) u_collar (
        .clk       (clk),
        .rst_n     (core_rst_n),
        .cmd       (collar_cmd),
        .rsp       (collar_rsp),
        .fail_valid(collar_fail_valid),
        .fail      (collar_fail),
        .fail_ready(collar_fail_ready),
        .func_req  (func_req[i]),
        .func_rsp  (func_rsp[i]),
        .mem_req   (mem_req[i]),
        .mem_rsp   (mem_rsp[i]),
        .spare_req (spare_req[i]),
        .spare_rsp (spare_rsp[i])
    );
  end

  // ASSERTIONS
  initial begin
    assert (cfg_ok(CFG))
    else $fatal(1, "amb_top: configuration of build %0d is out of range", BUILD);
  end

  a_tdo_known :
  assert property (@(posedge tck) disable iff (!trst_n) tdo_en |-> !$isunknown(tdo));
  a_apb_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready));

endmodule
