// Formal harness of the SECDED encoder and decoder with free data, lane, error kind and positions.
module amb_ecc_formal
  import amb_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned LANES = 2,
    localparam amb_ecc_e    ECC   = (WIDTH == 16) ? ECC_D16 : (WIDTH == 32) ? ECC_D32 :
                                    (WIDTH == 64) ? ECC_D64 : ECC_D128,
    localparam int unsigned D = ecc_data_w(ECC),
    localparam int unsigned K = ecc_check_w(ECC),
    localparam int unsigned N = D + K,
    localparam int unsigned LaneW = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic                 clk,
    input logic [  LANES*D-1:0] data,
    input logic [          2:0] kind,
    input logic [    LaneW-1:0] lane,
    input logic [ECC_POS_W-1:0] pos0,
    input logic [ECC_POS_W-1:0] pos1,
    input logic [  LANES*N-1:0] error
);

  // DESIGN UNDER PROOF
  logic [LANES*N-1:0] code;
  logic [LANES*N-1:0] stored;
  logic [LANES*N-1:0] code_fixed;
  logic [LANES*D-1:0] data_out;
  logic [LANES-1:0] lane_ce;
  logic [LANES-1:0] lane_ue;
  logic [LANES-1:0][K-1:0] syndrome;

  assign stored = code ^ error;

  amb_ecc_enc #(
      .ECC  (ECC),
      .LANES(LANES)
  ) u_enc (
      .data(data),
      .code(code)
  );

  amb_ecc_dec #(
      .ECC  (ECC),
      .LANES(LANES)
  ) u_dec (
      .code      (stored),
      .code_fixed(code_fixed),
      .data      (data_out),
      .lane_ce   (lane_ce),
      .lane_ue   (lane_ue),
      .syndrome  (syndrome)
  );

  // PROPERTIES
  logic legal;

  amb_ecc_check #(
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_check (
      .clk       (clk),
      .data      (data),
      .kind      (kind),
      .lane      (lane),
      .pos0      (pos0),
      .pos1      (pos1),
      .error     (error),
      .code      (code),
      .stored    (stored),
      .code_fixed(code_fixed),
      .data_out  (data_out),
      .lane_ce   (lane_ce),
      .lane_ue   (lane_ue),
      .syndrome  (syndrome),
      .legal     (legal)
  );

endmodule
