// Every error position of the SECDED encoder and decoder on random data, under the proof's properties.
module tb_amb_ecc;
  import amb_pkg::*;

  parameter int unsigned WIDTH = 16;
  parameter int unsigned LANES = 2;
  parameter int unsigned SEED = 1;
  parameter int unsigned CLEAN_WORDS = 256;  // error-free words per lane
  parameter int unsigned ANY_WORDS = 512;  // words with random error patterns over every lane

  localparam amb_ecc_e ECC = (WIDTH == 16) ? ECC_D16 : (WIDTH == 32) ? ECC_D32 :
                             (WIDTH == 64) ? ECC_D64 : ECC_D128;
  localparam int unsigned D = ecc_data_w(ECC);
  localparam int unsigned K = ecc_check_w(ECC);
  localparam int unsigned N = D + K;
  localparam int unsigned LaneW = (LANES > 1) ? $clog2(LANES) : 1;

  localparam logic [2:0] ERR_NONE = 3'd0;
  localparam logic [2:0] ERR_SINGLE = 3'd1;
  localparam logic [2:0] ERR_DOUBLE = 3'd2;
  localparam logic [2:0] ERR_ALL = 3'd3;
  localparam logic [2:0] ERR_ANY = 3'd4;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DESIGN AND CHECKER
  logic [LANES*D-1:0] data;
  logic [2:0] kind;
  logic [LaneW-1:0] lane;
  logic [ECC_POS_W-1:0] pos0;
  logic [ECC_POS_W-1:0] pos1;
  logic [LANES*N-1:0] error;
  logic [LANES*N-1:0] code;
  logic [LANES*N-1:0] stored;
  logic [LANES*N-1:0] code_fixed;
  logic [LANES*D-1:0] data_out;
  logic [LANES-1:0] lane_ce;
  logic [LANES-1:0] lane_ue;
  logic [LANES-1:0][K-1:0] syndrome;
  logic legal;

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

  // SAMPLED CASES
  // Counted at the clock edge where the assertions sample, so that the totals show every case
  // reached an assertion.
  int unsigned seen[5];
  int unsigned seen_lane[LANES];
  int unsigned flagged_ce;
  int unsigned flagged_ue;

  always @(posedge clk) begin
    seen[kind]++;
    if (kind != ERR_ANY) begin
      seen_lane[lane]++;
      if (lane_ce[lane]) flagged_ce++;
      if (lane_ue[lane]) flagged_ue++;
    end
  end

  // Each lane took its clean words and every error case
  function automatic bit lanes_even();
    for (int l = 0; l < int'(LANES); l++) begin
      if (seen_lane[l] < CLEAN_WORDS + N + N * (N - 1) / 2 + 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // STIMULUS
  int unsigned words;

  // Random data, with all zeros and all ones now and then
  task automatic next_data();
    for (int i = 0; i < int'(LANES * D); i += 32) data[i+:32] = $urandom;
    case ($urandom_range(
        15
    ))
      0: data = '0;
      1: data = '1;
      default: ;
    endcase
    words++;
  endtask

  // The error pattern of one kind, placed in lane l
  function automatic logic [LANES*N-1:0] pattern(input logic [2:0] k, input int unsigned l,
                                                 input int unsigned p0, input int unsigned p1);
    logic [LANES*N-1:0] value;
    value = '0;
    case (k)
      ERR_SINGLE: value[l*N+p0] = 1'b1;
      ERR_DOUBLE: begin
        value[l*N+p0] = 1'b1;
        value[l*N+p1] = 1'b1;
      end
      ERR_ALL: value[l*N+:N] = '1;
      default: ;
    endcase
    return value;
  endfunction

  task automatic apply(input logic [2:0] k, input int unsigned l, input int unsigned p0,
                       input int unsigned p1);
    @(negedge clk);
    next_data();
    kind  = k;
    lane  = LaneW'(l);
    pos0  = ECC_POS_W'(p0);
    pos1  = ECC_POS_W'(p1);
    error = pattern(k, l, p0, p1);
  endtask

  // Any pattern over every lane, for the syndrome rule alone
  task automatic apply_any();
    @(negedge clk);
    next_data();
    kind = ERR_ANY;
    lane = '0;
    for (int i = 0; i < int'(LANES * N); i++) error[i] = ($urandom_range(7) == 0);
  endtask

  int unsigned singles;
  int unsigned doubles;

  initial begin
    void'($urandom(SEED));
    data = '0;
    kind = ERR_NONE;
    lane = '0;
    pos0 = '0;
    pos1 = '0;
    error = '0;
    words = 0;
    flagged_ce = 0;
    flagged_ue = 0;
    foreach (seen[i]) seen[i] = 0;
    foreach (seen_lane[i]) seen_lane[i] = 0;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned w = 0; w < CLEAN_WORDS; w++) apply(ERR_NONE, l, 0, 0);
      for (int unsigned p = 0; p < N; p++) apply(ERR_SINGLE, l, p, 0);
      for (int unsigned p0 = 0; p0 < N; p0++) begin
        for (int unsigned p1 = p0 + 1; p1 < N; p1++) apply(ERR_DOUBLE, l, p0, p1);
      end
      apply(ERR_ALL, l, 0, 0);
    end
    for (int unsigned w = 0; w < ANY_WORDS; w++) apply_any();
    @(negedge clk);
    kind  = ERR_NONE;
    error = '0;
    @(negedge clk);

    // Every case reached the sampling edge once, and the flags came up as often as expected
    singles = LANES * N;
    doubles = LANES * N * (N - 1) / 2;
    if (seen[ERR_SINGLE] != singles || seen[ERR_DOUBLE] != doubles || seen[ERR_ALL] != LANES ||
        seen[ERR_NONE] < LANES * CLEAN_WORDS || seen[ERR_ANY] != ANY_WORDS || flagged_ce != singles ||
        flagged_ue != doubles + LANES || !lanes_even()) begin
      $display(
          "TEST FAILED tb_amb_ecc d=%0d lanes=%0d: single %0d/%0d, double %0d/%0d, all %0d/%0d, clean %0d, ce %0d, ue %0d",
          D, LANES, seen[ERR_SINGLE], singles, seen[ERR_DOUBLE], doubles, seen[ERR_ALL], LANES,
          seen[ERR_NONE], flagged_ce, flagged_ue);
    end else begin
      $display(
          "TEST PASSED tb_amb_ecc d=%0d lanes=%0d: %0d words, %0d clean, %0d single, %0d double, %0d full inversions, %0d random patterns",
          D, LANES, words, seen[ERR_NONE], seen[ERR_SINGLE], seen[ERR_DOUBLE], seen[ERR_ALL],
          seen[ERR_ANY]);
    end
    $finish;
  end

endmodule
