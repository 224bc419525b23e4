// The SECDED decoder at every lane width, for the equivalence proof of a mutant in its tables.
module amb_ecc_dec_widths
  import amb_pkg::*;
(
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

  amb_ecc_dec #(
      .ECC  (ECC_D16),
      .LANES(2)
  ) u_dec16 (
      .code      (code16),
      .code_fixed(fixed16),
      .data      (data16),
      .lane_ce   (ce16),
      .lane_ue   (ue16),
      .syndrome  (syndrome16)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D32),
      .LANES(2)
  ) u_dec32 (
      .code      (code32),
      .code_fixed(fixed32),
      .data      (data32),
      .lane_ce   (ce32),
      .lane_ue   (ue32),
      .syndrome  (syndrome32)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D64),
      .LANES(2)
  ) u_dec64 (
      .code      (code64),
      .code_fixed(fixed64),
      .data      (data64),
      .lane_ce   (ce64),
      .lane_ue   (ue64),
      .syndrome  (syndrome64)
  );

  amb_ecc_dec #(
      .ECC  (ECC_D128),
      .LANES(2)
  ) u_dec128 (
      .code      (code128),
      .code_fixed(fixed128),
      .data      (data128),
      .lane_ce   (ce128),
      .lane_ue   (ue128),
      .syndrome  (syndrome128)
  );

endmodule
