// Layout build on the ASAP7 platform macros: the subsystem with each collar's main and spare-row macros.
module amb_pnr_top
  import amb_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_LAYOUT,
    localparam amb_cfg_t CFG = amb_build(BUILD),
    localparam int unsigned N = int'(CFG.num_collars)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tck,
    input  logic                  trst_n,
    input  logic                  tms,
    input  logic                  tdi,
    output logic                  tdo,
    output logic                  tdo_en,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic          [ 15:0] paddr,
    input  logic          [ 31:0] pwdata,
    input  logic          [  3:0] pstrb,
    input  logic          [  2:0] pprot,
    output logic          [ 31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
    output logic                  fuse_req_valid,
    input  logic                  fuse_req_ready,
    output logic                  fuse_req_write,
    output logic          [  9:0] fuse_req_addr,
    output logic          [ 31:0] fuse_req_wdata,
    input  logic                  fuse_rsp_valid,
    input  logic          [ 31:0] fuse_rsp_rdata,
    input  logic                  keyon_req,
    output logic                  keyon_done,
    output logic                  keyon_pass,
    input  amb_func_req_t [N-1:0] func_req,
    output amb_func_rsp_t [N-1:0] func_rsp
);

  // CONFIGURATION CHECK
  if (BUILD != BUILD_LAYOUT) begin : g_build_error
    $error("amb_pnr_top: the macros are chosen for build %0d only", BUILD_LAYOUT);
  end

  // SUBSYSTEM
  amb_mem_req_t [N-1:0] mem_req;
  amb_mem_rsp_t [N-1:0] mem_rsp;
  amb_mem_req_t [N-1:0] spare_req;
  amb_mem_rsp_t [N-1:0] spare_rsp;

  amb_top #(
      .BUILD(BUILD)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .func_req      (func_req),
      .func_rsp      (func_rsp),
      .mem_req       (mem_req),
      .mem_rsp       (mem_rsp),
      .spare_req     (spare_req),
      .spare_rsp     (spare_rsp)
  );

  // MACROS
  for (genvar i = 0; i < N; i++) begin : g_collar
    amb_pnr_macros #(
        .SHAPE    (CFG.shape[i]),
        .COLLAR_ID(i)
    ) u_macros (
        .clk      (clk),
        .mem_req  (mem_req[i]),
        .mem_rsp  (mem_rsp[i]),
        .spare_req(spare_req[i]),
        .spare_rsp(spare_rsp[i])
    );
  end

endmodule
