// SECDED decoder: syndrome per lane, single-bit correction and the uncorrectable flag.
module amb_ecc_dec
  import amb_pkg::*;
  import amb_ecc_pkg::*;
#(
    parameter amb_ecc_e ECC = ECC_D16,
    parameter int unsigned LANES = 1,
    localparam int unsigned D = ecc_data_w(ECC),
    localparam int unsigned K = ecc_check_w(ECC),
    localparam int unsigned N = D + K
) (
    input  logic [LANES*N-1:0]         code,
    output logic [LANES*N-1:0]         code_fixed,  // correctable lanes corrected, others as read
    output logic [LANES*D-1:0]         data,
    output logic [  LANES-1:0]         lane_ce,
    output logic [  LANES-1:0]         lane_ue,
    output logic [  LANES-1:0][K-1:0] syndrome
);

  function automatic logic [ECC_SYN_W-1:0] column(input int unsigned i);
    case (ECC)
      ECC_D16: return ECC_SYN_W'(ECC_H16[i%16]);
      ECC_D32: return ECC_SYN_W'(ECC_H32[i%32]);
      ECC_D64: return ECC_SYN_W'(ECC_H64[i%64]);
      default: return ECC_SYN_W'(ECC_H128[i%128]);
    endcase
  endfunction

  // Column of stored bit i: the data columns, then a unit column per check bit
  function automatic logic [K-1:0] stored_column(input int unsigned i);
    return (i < D) ? K'(column(i)) : K'(1) << (i - D);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [N-1:0] row(input int unsigned j);
    logic [N-1:0] mask;
    for (int unsigned i = 0; i < N; i++) mask[i] = stored_column(i)[j];
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [N-1:0] stored;
    logic [K-1:0] lane_syndrome;
    logic [N-1:0] flip;

    assign stored = code[l*N+:N];

    for (genvar j = 0; j < K; j++) begin : g_syndrome
      assign lane_syndrome[j] = ^(stored & row(j));
    end

    // A syndrome equal to a column points at that bit. Columns are distinct and nonzero.
    for (genvar i = 0; i < N; i++) begin : g_flip
      assign flip[i] = lane_syndrome == stored_column(i);
    end

    assign lane_ce[l] = |flip;
    assign lane_ue[l] = (lane_syndrome != '0) && !(|flip);
    assign syndrome[l] = lane_syndrome;
    assign code_fixed[l*N+:N] = stored ^ flip;
    assign data[l*D+:D] = stored[D-1:0] ^ flip[D-1:0];
  end

  // ASSERTIONS
  if (!((ECC == ECC_D16) || (ECC == ECC_D32) || (ECC == ECC_D64) || (ECC == ECC_D128))) begin : g_bad
    $error("amb_ecc_dec: ECC must be one of the lane widths");
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      assert (!(lane_ce[l] && lane_ue[l]));
      assert (!((lane_ce[l] || lane_ue[l]) && (syndrome[l] == '0)));
    end
  end

endmodule
