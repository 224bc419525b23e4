// The SECDED decoder at every lane width with registered outputs, for the equivalence proof of a
// mutant in its tables.
module amb_ecc_dec_widths
  import amb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [43:0] code16,
    input logic [77:0] code32,
    input logic [143:0] code64,
    input logic [273:0] code128,
    output logic [43:0] fixed16,
    output logic [77:0] fixed32,
    output logic [143:0] fixed64,
    output logic [273:0] fixed128,
    output logic [31:0] data16,
    output logic [63:0] data32,
    output logic [127:0] data64,
    output logic [255:0] data128,
    output logic [1:0][5:0] syndrome16,
    output logic [1:0][6:0] syndrome32,
    output logic [1:0][7:0] syndrome64,
    output logic [1:0][8:0] syndrome128,
    output logic [1:0] ce16,
    output logic [1:0] ue16,
    output logic [1:0] ce32,
    output logic [1:0] ue32,
    output logic [1:0] ce64,
    output logic [1:0] ue64,
    output logic [1:0] ce128,
    output logic [1:0] ue128
);

  logic [43:0] fixed16_d;
  logic [31:0] data16_d;
  logic [1:0][5:0] syndrome16_d;
  logic [1:0] ce16_d;
  logic [1:0] ue16_d;

  logic [77:0] fixed32_d;
  logic [63:0] data32_d;
  logic [1:0][6:0] syndrome32_d;
  logic [1:0] ce32_d;
  logic [1:0] ue32_d;

  logic [143:0] fixed64_d;
  logic [127:0] data64_d;
  logic [1:0][7:0] syndrome64_d;
  logic [1:0] ce64_d;
  logic [1:0] ue64_d;

  logic [273:0] fixed128_d;
  logic [255:0] data128_d;
  logic [1:0][8:0] syndrome128_d;
  logic [1:0] ce128_d;
  logic [1:0] ue128_d;

  amb_ecc_dec #(
      .ECC  (ECC_D16),
      .LANES(2)
  ) u_dec16 (
      .code      (code16),
      .code_fixed(fixed16_d),
      .data      (data16_d),
      .lane_ce   (ce16_d),
      .lane_ue   (ue16_d),
      .syndrome  (syndrome16_d)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D32),
      .LANES(2)
  ) u_dec32 (
      .code      (code32),
      .code_fixed(fixed32_d),
      .data      (data32_d),
      .lane_ce   (ce32_d),
      .lane_ue   (ue32_d),
      .syndrome  (syndrome32_d)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D64),
      .LANES(2)
  ) u_dec64 (
      .code      (code64),
      .code_fixed(fixed64_d),
      .data      (data64_d),
      .lane_ce   (ce64_d),
      .lane_ue   (ue64_d),
      .syndrome  (syndrome64_d)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D128),
      .LANES(2)
  ) u_dec128 (
      .code      (code128),
      .code_fixed(fixed128_d),
      .data      (data128_d),
      .lane_ce   (ce128_d),
      .lane_ue   (ue128_d),
      .syndrome  (syndrome128_d)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed16 <= '0;
      data16 <= '0;
      syndrome16 <= '0;
      ce16 <= '0;
      ue16 <= '0;
      fixed32 <= '0;
      data32 <= '0;
      syndrome32 <= '0;
      ce32 <= '0;
      ue32 <= '0;
      fixed64 <= '0;
      data64 <= '0;
      syndrome64 <= '0;
      ce64 <= '0;
      ue64 <= '0;
      fixed128 <= '0;
      data128 <= '0;
      syndrome128 <= '0;
      ce128 <= '0;
      ue128 <= '0;
    end else begin
      fixed16 <= fixed16_d;
      data16 <= data16_d;
      syndrome16 <= syndrome16_d;
      ce16 <= ce16_d;
      ue16 <= ue16_d;
      fixed32 <= fixed32_d;
      data32 <= data32_d;
      syndrome32 <= syndrome32_d;
      ce32 <= ce32_d;
      ue32 <= ue32_d;
      fixed64 <= fixed64_d;
      data64 <= data64_d;
      syndrome64 <= syndrome64_d;
      ce64 <= ce64_d;
      ue64 <= ue64_d;
      fixed128 <= fixed128_d;
      data128 <= data128_d;
      syndrome128 <= syndrome128_d;
      ce128 <= ce128_d;
      ue128 <= ue128_d;
    end
  end

endmodule
