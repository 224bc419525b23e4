// SECDED encoder: each lane of data bits becomes {check bits, data bits}.
module amb_ecc_enc
  import amb_pkg::*;
  import amb_ecc_pkg::*;
#(
    parameter amb_ecc_e ECC = ECC_D16,
    parameter int unsigned LANES = 1,
    localparam int unsigned D = ecc_data_w(ECC),
    localparam int unsigned K = ecc_check_w(ECC),
    localparam int unsigned N = D + K
) (
    input  logic [LANES*D-1:0] data,
    output logic [LANES*N-1:0] code
);

  function automatic logic [ECC_SYN_W-1:0] column(input int unsigned i);
    case (ECC)
      ECC_D16: return ECC_SYN_W'(ECC_H16[i%16]);
      ECC_D32: return ECC_SYN_W'(ECC_H32[i%32]);
      ECC_D64: return ECC_SYN_W'(ECC_H64[i%64]);
      default: return ECC_SYN_W'(ECC_H128[i%128]);
    endcase
  endfunction

  // Data bits feeding each check bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [D-1:0] row(input int unsigned j);
    logic [D-1:0] mask;
    for (int unsigned i = 0; i < D; i++) mask[i] = column(i)[j];
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [D-1:0] lane_data;
    logic [K-1:0] check;

    assign lane_data = data[l*D+:D];

    for (genvar j = 0; j < K; j++) begin : g_check
      assign check[j] = ^(lane_data & row(j));
    end

    assign code[l*N+:N] = {check, lane_data};
  end

  // ASSERTIONS
  if (!((ECC == ECC_D16) || (ECC == ECC_D32) || (ECC == ECC_D64) || (ECC == ECC_D128))) begin : g_bad
    $error("amb_ecc_enc: ECC must be one of the lane widths");
  end

endmodule
