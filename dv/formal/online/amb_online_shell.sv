// Collar port of one small shape in online mode with its test side tied off, for the online proofs.
module amb_online_shell
  import amb_pkg::*;
#(
    parameter int unsigned LATENCY = 1,
    parameter bit          DUAL    = 1'b0,
    parameter bit          ECC     = 1'b0,
    parameter int unsigned LANES   = 1,     // 16-bit lanes with ECC
    parameter bit          WHOLE   = 1'b0   // macro without write mask
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  amb_online_ctl_t        online,
    input  amb_func_req_t          func_req,
    output amb_func_rsp_t          func_rsp,
    output amb_mem_req_t           mem_req,
    input  amb_mem_rsp_t           mem_rsp,
    output logic                   online_busy,
    output logic                   online_err,
    output logic            [15:0] scrub_writes,
    output logic            [15:0] scrub_demands,
    output logic            [15:0] scrub_drops
);

  // 64 words of 16 data bits, two byte enables, no spares and no scramble. With ECC the word is
  // LANES 16-bit lanes of 22 stored bits each.
  localparam amb_shape_t Plain = make_shape(
      64, ECC ? 22 * LANES : 16, DUAL ? PORT_1R1W : PORT_SP, 1, LATENCY, 0, 0, 0, BIRA_NONE, 0
  );
  localparam amb_shape_t Masked = ECC ? with_ecc(Plain, ECC_D16) : Plain;
  localparam amb_shape_t Shape = WHOLE ? with_whole_word(Masked) : Masked;

  amb_mem_req_t                      spare_req;
  logic                              test_busy;
  logic                              test_rd_valid;
  amb_test_rd_t                      test_rd;
  logic                              test_rd_raw;
  logic                              test_rd_capture;
  logic                              online_pass;
  logic         [              15:0] online_passes;
  logic                              online_err_valid;
  logic         [MAX_RAW_ADDR_W-1:0] online_err_addr;
  logic         [              31:0] online_misr_exp;
  logic         [              31:0] online_misr_obs;

  amb_collar_port #(
      .SHAPE(Shape)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (MODE_ONLINE),
      .func_en         (1'b1),
      .test_hold       (1'b0),
      .spare_row_valid ('0),
      .spare_row_addr  ('0),
      .io_rd_shift     ('0),
      .io_wr_shift     ('0),
      .cam_valid       ('0),
      .cam_addr        ('0),
      .test_valid      (1'b0),
      .test_op         ('0),
      .test_capture    (1'b0),
      .test_busy       (test_busy),
      .test_rd_valid   (test_rd_valid),
      .test_rd         (test_rd),
      .test_rd_raw     (test_rd_raw),
      .test_rd_capture (test_rd_capture),
      .func_req        (func_req),
      .func_rsp        (func_rsp),
      .mem_req         (mem_req),
      .mem_rsp         (mem_rsp),
      .spare_req       (spare_req),
      .spare_rsp       ('0),
      .online          (online),
      .repair_hold     (1'b0),
      .online_busy     (online_busy),
      .online_err      (online_err),
      .online_pass     (online_pass),
      .online_passes   (online_passes),
      .online_err_valid(online_err_valid),
      .online_err_addr (online_err_addr),
      .online_misr_exp (online_misr_exp),
      .online_misr_obs (online_misr_obs),
      .scrub_writes    (scrub_writes),
      .scrub_demands   (scrub_demands),
      .scrub_drops     (scrub_drops),
      .inject          ('0),
      .inject_armed    (1'b0),
      .inject_taken    (),
      .ecc_event       ()
  );

endmodule
