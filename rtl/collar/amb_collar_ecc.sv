// Encoder, error injection, decoder and decoded read register of an ECC collar's functional port.
module amb_collar_ecc
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = with_ecc(
        make_shape(64, 22, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0), ECC_D16
    ),
    parameter type rd_ret_t = struct packed {
      logic func;
      logic first;
      logic [MAX_WORD_ADDR_W-1:0] addr;
    },
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned FuncW = shape_func_w(SHAPE),
    localparam int unsigned FuncBeW = shape_func_be_w(SHAPE),
    localparam int unsigned Lanes = shape_lanes(SHAPE)
) (
    input logic clk,
    input logic rst_n,
    // Accepted functional write
    input logic [FuncW-1:0] wr_data,
    input logic [FuncBeW-1:0] wr_be,
    input logic wr_go,
    output logic [Lanes-1:0] wr_lane_en,
    output logic [DataW-1:0] wr_mask,
    output logic [DataW-1:0] wr_code,  // codeword, injection applied
    // Error injection
    input amb_ecc_inject_t inject,
    input logic inject_armed,
    output logic inject_taken,  // pulse: an accepted functional write took the injection
    // Read return, after the steering and the held-word select
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_ret_t rd_ret,  // only func, first and addr are read here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DataW-1:0] rd_code,
    output logic [DataW-1:0] rd_fixed,  // correctable lanes corrected
    output logic [Lanes-1:0] rd_lane_ce,  // lanes of the return that were corrected
    output logic [Lanes-1:0] rd_lane_ue,
    // Decoded functional read, one cycle after the return
    output logic rd_valid,
    output logic [FuncW-1:0] rd_data,
    output logic rd_corrected,
    output logic rd_uncorrectable,
    output amb_ecc_event_t ecc_event  // registered together with the read data
);

  localparam amb_ecc_e Code = SHAPE.ecc;
  localparam int unsigned LaneW = ecc_data_w(Code);
  localparam int unsigned LaneBytes = LaneW / 8;
  localparam int unsigned CheckW = ecc_check_w(Code);
  localparam int unsigned GranW = shape_gran_w(SHAPE);

  logic [DataW-1:0] code;
  logic [Lanes-1:0] lane_en;
  logic [Lanes-1:0] inject_hit;
  logic [Lanes-1:0][GranW-1:0] inject_sel;
  logic [Lanes-1:0][GranW-1:0] inject_bits;

  logic [FuncW-1:0] ret_func;
  logic [Lanes-1:0] lane_ce;
  logic [Lanes-1:0] lane_ue;
  logic [Lanes-1:0][CheckW-1:0] lane_syndrome;
  amb_ecc_event_t event_d;

  logic rd_valid_q;
  logic [FuncW-1:0] rd_data_q;
  logic rd_corrected_q;
  logic rd_uncorrectable_q;
  amb_ecc_event_t event_q;

  // ENCODE AND INJECT
  // The lane enable is the byte enable of the lane's lowest byte. The armed injection inverts its
  // positions in the next accepted functional write of its lane. The mask bits of a data byte take
  // that byte's own enable and the check bits take the lane's enables in turn, which gives the same
  // mask because a lane's enables are all equal (asserted below). One lane enable would otherwise
  // drive every mask bit of a 137-bit lane in both macro requests and miss timing.
  amb_ecc_enc #(
      .ECC  (Code),
      .LANES(Lanes)
  ) u_enc (
      .data(wr_data),
      .code(code)
  );

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign lane_en[l] = SHAPE.whole_word || wr_be[l*LaneBytes];
    assign inject_hit[l] = inject_armed && (inject.lane == ECC_LANE_W'(l)) && lane_en[l];

    for (genvar b = 0; b < GranW; b++) begin : g_bit
      localparam int unsigned LaneByte = (b < LaneW) ? b / 8 : (b - LaneW) % LaneBytes;

      assign wr_mask[l*GranW+b] = SHAPE.whole_word || wr_be[l*LaneBytes+LaneByte];
      assign inject_sel[l][b] = inject_armed && (inject.lane == ECC_LANE_W'(l)) &&
          ((inject.pos_valid[0] && (inject.pos[0] == ECC_POS_W'(b))) ||
           (inject.pos_valid[1] && (inject.pos[1] == ECC_POS_W'(b))));
      assign inject_bits[l][b] = inject_sel[l][b] && wr_mask[l*GranW+b];
    end
  end

  assign wr_lane_en = lane_en;
  assign wr_code = code ^ inject_bits;
  assign inject_taken = wr_go && (|inject_hit);

  // DECODE
  // The online first read shares the decoder, and its save register takes the corrected code.
  amb_ecc_dec #(
      .ECC  (Code),
      .LANES(Lanes)
  ) u_dec (
      .code      (rd_code),
      .code_fixed(rd_fixed),
      .data      (ret_func),
      .lane_ce   (lane_ce),
      .lane_ue   (lane_ue),
      .syndrome  (lane_syndrome)
  );

  // The scrub takes the lane flags of its own read in the return cycle.
  assign rd_lane_ce = lane_ce;
  assign rd_lane_ue = lane_ue;

  // Lowest lane of the reported class
  always_comb begin
    event_d = '0;
    event_d.valid = (rd_ret.func || rd_ret.first) && ((|lane_ce) || (|lane_ue));
    event_d.online = rd_ret.first;
    event_d.ue = |lane_ue;
    event_d.addr = MAX_WORD_ADDR_W'(rd_ret.addr);
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (event_d.ue ? lane_ue[l] : lane_ce[l]) begin
        event_d.lane = ECC_LANE_W'(l);
        event_d.syndrome = ECC_SYN_W'(lane_syndrome[l]);
      end
    end
  end

  // READ REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_data_q <= '0;
      rd_corrected_q <= 1'b0;
      rd_uncorrectable_q <= 1'b0;
      event_q <= '0;
    end else begin
      rd_valid_q <= rd_ret.func;
      rd_corrected_q <= rd_ret.func && (|lane_ce);
      rd_uncorrectable_q <= rd_ret.func && (|lane_ue);
      if (rd_ret.func) rd_data_q <= ret_func;
      event_q <= event_d;
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_data = rd_data_q;
  assign rd_corrected = rd_corrected_q;
  assign rd_uncorrectable = rd_uncorrectable_q;
  assign ecc_event = event_q;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // Whole lanes written
  for (genvar l = 0; l < Lanes; l++) begin : g_lane_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_go && !SHAPE.whole_word |->
        (wr_be[l*LaneBytes+:LaneBytes] == '0) || (wr_be[l*LaneBytes+:LaneBytes] == '1))
    else $error("amb_collar_ecc: byte enables of lane %0d neither all set nor all clear", l);
  end

  // One decoded return per cycle, injection only by functional writes
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ret.func && rd_ret.first));
  assert property (@(posedge clk) disable iff (!rst_n) inject_taken |-> wr_go && inject_armed);
  assert property (@(posedge clk) disable iff (!rst_n) ecc_event.valid |-> $past(
      rd_ret.func || rd_ret.first
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_corrected || rd_uncorrectable |-> rd_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
