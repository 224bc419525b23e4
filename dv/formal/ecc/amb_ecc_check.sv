// Checker of the SECDED encoder and decoder against the column tables.
module amb_ecc_check
  import amb_pkg::*;
  import amb_ecc_pkg::*;
#(
    parameter int unsigned WIDTH = 16,  // data bits of a lane: 16, 32, 64 or 128
    parameter int unsigned LANES = 2,
    localparam int unsigned D = WIDTH,
    localparam int unsigned K = (WIDTH == 16) ? 6 : (WIDTH == 32) ? 7 : (WIDTH == 64) ? 8 : 9,
    localparam int unsigned N = D + K,
    localparam int unsigned LaneW = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                        clk,
    // Stimulus
    input  logic [  LANES*D-1:0]        data,
    input  logic [          2:0]        kind,        // ERR_NONE to ERR_ANY
    input  logic [    LaneW-1:0]        lane,        // lane that takes the errors
    input  logic [ECC_POS_W-1:0]        pos0,
    input  logic [ECC_POS_W-1:0]        pos1,
    input  logic [  LANES*N-1:0]        error,       // stored bits to invert
    // Encoder
    input  logic [  LANES*N-1:0]        code,
    // Decoder
    input  logic [  LANES*N-1:0]        stored,
    input  logic [  LANES*N-1:0]        code_fixed,
    input  logic [  LANES*D-1:0]        data_out,
    input  logic [    LANES-1:0]        lane_ce,
    input  logic [    LANES-1:0]        lane_ue,
    input  logic [    LANES-1:0][K-1:0] syndrome,
    // Stimulus within the stated range, its error matching its kind
    output logic                        legal
);

  localparam logic [2:0] ERR_NONE = 3'd0;
  localparam logic [2:0] ERR_SINGLE = 3'd1;  // stored bit pos0 of the lane
  localparam logic [2:0] ERR_DOUBLE = 3'd2;  // stored bits pos0 and pos1 of the lane
  localparam logic [2:0] ERR_ALL = 3'd3;  // every stored bit of the lane
  localparam logic [2:0] ERR_ANY = 3'd4;  // any pattern over every lane

  // TABLE
  // Column of stored bit p of a lane: the package table for a data bit, a unit column for check
  // bit p - D. Written here apart from the encoder and decoder, which derive their own.
  function automatic logic [K-1:0] table_column(input int unsigned p);
    logic [K-1:0] value;
    value = '0;
    if (p < D) begin
      case (WIDTH)
        16: value = K'(ECC_H16[p]);
        32: value = K'(ECC_H32[p]);
        64: value = K'(ECC_H64[p]);
        default: value = K'(ECC_H128[p]);
      endcase
    end else if (p < N) begin
      value[p-D] = 1'b1;
    end
    return value;
  endfunction

  // Columns of the stored bits, and the stored bits of each syndrome bit, as constants
  function automatic logic [N-1:0][K-1:0] table_columns();
    logic [N-1:0][K-1:0] columns;
    for (int unsigned p = 0; p < N; p++) columns[p] = table_column(p);
    return columns;
  endfunction

  function automatic logic [K-1:0][N-1:0] table_rows();
    logic [K-1:0][N-1:0] rows;
    for (int unsigned j = 0; j < K; j++) begin
      for (int unsigned p = 0; p < N; p++) rows[j][p] = table_column(p) [j];
    end
    return rows;
  endfunction

  localparam logic [N-1:0][K-1:0] COLUMNS = table_columns();
  localparam logic [K-1:0][N-1:0] ROWS = table_rows();

  // STIMULUS
  logic [N-1:0] pattern;
  logic [LANES*N-1:0] error_expected;
  logic positions_ok;

  always_comb begin
    pattern = '0;
    case (kind)
      ERR_SINGLE: pattern[pos0] = 1'b1;
      ERR_DOUBLE: begin
        pattern[pos0] = 1'b1;
        pattern[pos1] = 1'b1;
      end
      ERR_ALL: pattern = '1;
      default: pattern = '0;
    endcase
    error_expected = '0;
    for (int l = 0; l < int'(LANES); l++) begin
      if (l == int'(lane)) error_expected[l*N+:N] = pattern;
    end
    case (kind)
      ERR_SINGLE: positions_ok = int'(pos0) < int'(N);
      ERR_DOUBLE: positions_ok = int'(pos0) < int'(N) && int'(pos1) < int'(N) && pos0 != pos1;
      default: positions_ok = 1'b1;
    endcase
  end

  assign legal = int'(lane) < int'(LANES) && int'(kind) <= int'(ERR_ANY) && positions_ok &&
      (kind == ERR_ANY || error == error_expected);

  // EXPECTED VALUES
  // Check bit j of a lane is the parity of the data bits whose column has bit j set, and syndrome
  // bit j the parity of the inverted stored bits whose column has it set.
  logic [LANES-1:0][K-1:0] check_expected;
  logic [LANES-1:0][K-1:0] syndrome_expected;
  logic [K-1:0] column_expected;  // column of pos0

  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      for (int j = 0; j < int'(K); j++) begin
        check_expected[l][j] = ^(data[l*D+:D] & ROWS[j][D-1:0]);
        syndrome_expected[l][j] = ^(error[l*N+:N] & ROWS[j]);
      end
    end
    column_expected = '0;
    for (int p = 0; p < int'(N); p++) begin
      if (int'(pos0) == p) column_expected = COLUMNS[p];
    end
  end

  // PROPERTIES
  // p_encode: every lane's codeword is {table parity, data}
  // p_syndrome: for any error pattern, each lane's syndrome is the sum of the columns of its
  //   inverted bits
  // p_clean: without errors every lane passes unflagged, its data and codeword unchanged
  // p_other: with errors in one lane every other lane passes unflagged and unchanged
  // p_single: a single error is corrected and its syndrome is the column of the inverted bit
  // p_double: two distinct errors flag uncorrectable and the lane comes back as stored
  // p_all: the whole lane inverted flags uncorrectable and comes back as stored
  logic p_encode;
  logic p_syndrome;
  logic p_clean;
  logic p_other;
  logic p_single;
  logic p_double;
  logic p_all;
  logic [LANES-1:0] lane_encode;
  logic [LANES-1:0] lane_clean;
  logic hit_corrected;
  logic hit_as_stored;

  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      lane_encode[l] = code[l*N+:N] == {check_expected[l], data[l*D+:D]};
      lane_clean[l] = !lane_ce[l] && !lane_ue[l] && syndrome[l] == '0 &&
          data_out[l*D+:D] == data[l*D+:D] && code_fixed[l*N+:N] == code[l*N+:N];
    end
    hit_corrected = 1'b1;
    hit_as_stored = 1'b1;
    p_other = 1'b1;
    for (int l = 0; l < int'(LANES); l++) begin
      if (l == int'(lane)) begin
        hit_corrected = lane_ce[l] && !lane_ue[l] && data_out[l*D+:D] == data[l*D+:D] &&
            code_fixed[l*N+:N] == code[l*N+:N];
        hit_as_stored = lane_ue[l] && !lane_ce[l] && data_out[l*D+:D] == stored[l*N+:D] &&
            code_fixed[l*N+:N] == stored[l*N+:N];
      end else if (kind != ERR_NONE && kind != ERR_ANY) begin
        p_other &= lane_clean[l];
      end
    end
  end

  assign p_encode = &lane_encode;
  assign p_syndrome = syndrome == syndrome_expected && stored == (code ^ error);
  assign p_clean = kind != ERR_NONE || &lane_clean;
  assign p_single = kind != ERR_SINGLE || (hit_corrected && syndrome[lane] == column_expected);
  assign p_double = kind != ERR_DOUBLE || hit_as_stored;
  assign p_all = kind != ERR_ALL || hit_as_stored;

  // Each property is an immediate assertion for the proof and the same rule as concurrent SVA for
  // simulation. The proof is split in two. The codeword proof takes any error pattern and proves the
  // encoder and the syndrome against the table. The flags proof assumes p_syndrome, which the
  // codeword proof holds for every input, so that the solver need not cancel the data out of the
  // syndrome again for every pair of positions. Proved in one piece, 64-bit lanes kept yices busy
  // for over 10 minutes.
`ifdef FORMAL
  always_comb begin
    assume (legal);
`ifdef CHECK_CODEWORD
    assert (p_encode);
    assert (p_syndrome);
`elsif CHECK_FLAGS
    assume (p_syndrome);
    assert (p_clean);
    assert (p_other);
    assert (p_single);
    assert (p_double);
    assert (p_all);
`elsif CHECK_COVER
    cover (kind == ERR_NONE && data != '0);
    cover (kind == ERR_SINGLE && int'(pos0) == int'(N) - 1 && int'(lane) == int'(LANES) - 1);
    cover (kind == ERR_DOUBLE && int'(pos0) == 0 && int'(pos1) == int'(N) - 1);
    cover (kind == ERR_ALL && int'(lane) == int'(LANES) - 1);
    cover (kind == ERR_ANY && error[N-1] && error[LANES*N-1]);
`else
    assert (p_encode);
    assert (p_syndrome);
    assert (p_clean);
    assert (p_other);
    assert (p_single);
    assert (p_double);
    assert (p_all);
`endif
  end
`else
  // ASSERTIONS
  a_legal :
  assert property (@(posedge clk) legal);
  a_encode :
  assert property (@(posedge clk) p_encode);
  a_syndrome :
  assert property (@(posedge clk) p_syndrome);
  a_clean :
  assert property (@(posedge clk) kind == ERR_NONE |-> &lane_clean);
  a_other :
  assert property (@(posedge clk) p_other);
  a_single :
  assert property (@(posedge clk)
    kind == ERR_SINGLE |-> hit_corrected && syndrome[lane] == column_expected);
  a_double :
  assert property (@(posedge clk) kind == ERR_DOUBLE |-> hit_as_stored);
  a_all :
  assert property (@(posedge clk) kind == ERR_ALL |-> hit_as_stored);
`endif

  // clk clocks the concurrent assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = clk;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
