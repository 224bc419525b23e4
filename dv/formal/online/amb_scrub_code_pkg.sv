// SECDED code of one 16-bit lane, for the scrub checker and its bench.
package amb_scrub_code_pkg;

  localparam int unsigned LANE_D = 16;
  localparam int unsigned LANE_K = 6;
  localparam int unsigned LANE_N = LANE_D + LANE_K;

  // Columns of the lane's stored bits from the package table, unit columns for the check bits
  function automatic logic [LANE_K-1:0] column(input int unsigned p);
    return (p < LANE_D) ? amb_ecc_pkg::ECC_H16[p] : LANE_K'(1) << (p - LANE_D);
  endfunction

  function automatic logic [LANE_K-1:0] syndrome(input logic [LANE_N-1:0] lane);
    logic [LANE_K-1:0] value;
    value = '0;
    for (int unsigned p = 0; p < LANE_N; p++) if (lane[p]) value ^= column(p);
    return value;
  endfunction

  function automatic logic [LANE_N-1:0] encode(input logic [LANE_D-1:0] data);
    return {syndrome(LANE_N'(data)), data};
  endfunction

  // Stored bit that the syndrome points at, 0 when it points at none
  function automatic logic [LANE_N-1:0] pointed(input logic [LANE_N-1:0] lane);
    logic [LANE_N-1:0] bits;
    logic [LANE_K-1:0] value;
    value = syndrome(lane);
    for (int unsigned p = 0; p < LANE_N; p++) bits[p] = (value == column(p));
    return bits;
  endfunction

  function automatic logic lane_ce(input logic [LANE_N-1:0] lane);
    return |pointed(lane);
  endfunction

  // Uncorrectable: a nonzero syndrome that is no column
  function automatic logic lane_ue(input logic [LANE_N-1:0] lane);
    return (syndrome(lane) != '0) && !lane_ce(lane);
  endfunction

  function automatic logic [LANE_N-1:0] lane_fixed(input logic [LANE_N-1:0] lane);
    return lane ^ pointed(lane);
  endfunction

endpackage
