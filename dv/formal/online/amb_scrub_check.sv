// Checker of the scrub write-back lanes, undiverted functional writes, word data and the wait bound in scrub mode.
module amb_scrub_check
  import amb_pkg::*;
  import amb_scrub_code_pkg::*;
#(
    parameter int unsigned LATENCY = 1,
    parameter bit WHOLE = 1'b0,  // macro without write mask
    localparam int unsigned Lanes = 2,
    localparam int unsigned LaneD = LANE_D,
    localparam int unsigned LaneN = LANE_N,
    localparam int unsigned DataW = Lanes * LaneD,
    localparam int unsigned StoredW = Lanes * LaneN,
    localparam int unsigned AddrW = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  amb_func_req_t               func_req,
    input  amb_func_rsp_t               func_rsp,
    input  amb_mem_req_t                mem_req,
    input  logic          [StoredW-1:0] mem_rd_data,  // macro read data in this cycle
    input  logic          [       15:0] demands,      // demand word scrubs ended
    // Tracked word: its address and what the macro holds there
    input  logic          [  AddrW-1:0] track_addr,
    input  logic          [StoredW-1:0] stored,
    // Its contents as codewords and errors: the start, upsets, and the model's state
    input  logic          [  DataW-1:0] init_data,
    input  logic          [StoredW-1:0] init_error,
    input  logic          [  Lanes-1:0] init_bad,
    input  logic          [StoredW-1:0] upset,
    output logic          [StoredW-1:0] init_code,
    output logic          [StoredW-1:0] lane_error,
    output logic          [  Lanes-1:0] lane_bad,
    output logic                        port_open
);

  function automatic logic [LaneN-1:0] lane_of(input logic [StoredW-1:0] word,
                                               input int unsigned l);
    return word[l*LaneN+:LaneN];
  endfunction

  // ACCEPTED FUNCTIONAL ACCESSES
  logic               rd_go;
  logic               wr_go;
  logic [  Lanes-1:0] wr_lanes;  // lanes the write enables
  logic [  Lanes-1:0] wr_tracked;  // lanes of the tracked word it writes
  logic [StoredW-1:0] wr_code;
  logic [StoredW-1:0] wr_bits;

  assign rd_go = func_req.rd_valid && func_rsp.rd_ready;
  assign wr_go = func_req.wr_valid && func_rsp.wr_ready;

  for (genvar l = 0; l < Lanes; l++) begin : g_func_lane
    assign wr_lanes[l] = WHOLE || func_req.wr_be[2*l];
    assign wr_tracked[l] = wr_go && wr_lanes[l] && (func_req.wr_addr[AddrW-1:0] == track_addr);
    assign wr_code[l*LaneN+:LaneN] = encode(func_req.wr_data[l*LaneD+:LaneD]);
    assign wr_bits[l*LaneN+:LaneN] = {LaneN{wr_lanes[l]}};
  end

  // ENGINE ACCESSES
  // A macro access that is not an accepted functional one is the engine's, since the two never
  // share a port.
  logic eng_rd_tracked;
  logic eng_wr_tracked;

  assign eng_rd_tracked = mem_req.rd_en && !rd_go &&
      (mem_req.rd_addr == MAX_WORD_ADDR_W'(track_addr));
  assign eng_wr_tracked = mem_req.wr_en && !wr_go &&
      (mem_req.wr_addr == MAX_WORD_ADDR_W'(track_addr));

  // WRITE-BACK LANES
  // From the scrub read of the tracked word in cycle t, the lanes that functional writes have
  // written since t. When its data returns, the lanes it corrected less those are the lanes the
  // write-back may carry. A later functional write takes its lanes out. Their data is the data
  // proof's part.
  // A whole-word shape may write back only a word with a corrected lane, no uncorrectable lane
  // and no functional write since t.
  logic [LATENCY-1:0] ret_q;
  logic               open_q;
  logic [  Lanes-1:0] since_q;
  logic [  Lanes-1:0] since;
  logic [  Lanes-1:0] allow_q;
  logic [  Lanes-1:0] allow_d;
  logic [  Lanes-1:0] ret_ce;
  logic [  Lanes-1:0] ret_ue;
  logic               scrub_ret;

  assign scrub_ret = ret_q[LATENCY-1];
  assign since = since_q | wr_tracked;

  for (genvar l = 0; l < Lanes; l++) begin : g_ret_lane
    assign ret_ce[l] = lane_ce(lane_of(mem_rd_data, l));
    assign ret_ue[l] = lane_ue(lane_of(mem_rd_data, l));
  end

  always_comb begin
    allow_d = allow_q & ~wr_tracked;
    if (WHOLE && (wr_tracked != '0)) allow_d = '0;
    if (scrub_ret) begin
      if (WHOLE) allow_d = ((ret_ce != '0) && (ret_ue == '0) && (since == '0)) ? '1 : '0;
      else allow_d = ret_ce & ~since;
    end
    if (eng_wr_tracked || eng_rd_tracked) allow_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_q   <= '0;
      open_q  <= 1'b0;
      since_q <= '0;
      allow_q <= '0;
    end else begin
      ret_q[0] <= eng_rd_tracked;
      for (int s = 1; s < int'(LATENCY); s++) ret_q[s] <= ret_q[s-1];
      if (eng_rd_tracked) begin
        open_q  <= 1'b1;
        since_q <= wr_tracked;
      end else if (open_q) begin
        since_q <= since;
        if (scrub_ret) open_q <= 1'b0;
      end
      allow_q <= allow_d;
    end
  end

  // Every lane of an engine write of the tracked word is written whole or left alone, and a
  // written lane is an allowed one. A whole-word macro writes every lane whatever the mask.
  logic [Lanes-1:0] wb_lane_ok;

  for (genvar l = 0; l < Lanes; l++) begin : g_wb_lane
    logic [LaneN-1:0] mask;

    assign mask = WHOLE ? '1 : mem_req.wr_mask[l*LaneN+:LaneN];
    assign wb_lane_ok[l] = (mask == '0) || ((mask == '1) && allow_q[l]);
  end

  // PLAIN MEMORY
  // Each lane as a memory without scrubbing would hold it: its codeword, set in reset and then
  // only by functional writes in the order taken, and the stored bits that differ from it. A lane
  // starts with at most one such bit, or with two (bad, uncorrectable), and a clean lane may be
  // upset in one bit at any time. A write-back of a lane that is not bad clears its error.
  // The macro holding exactly codeword and error keeps a bad lane's stored bits, and every
  // other lane decodes to its codeword.
  logic [Lanes-1:0][LaneN-1:0] golden;
  logic [Lanes-1:0][LaneN-1:0] error;
  logic [Lanes-1:0]            bad;
  logic [Lanes-1:0]            data_ok;
  logic [Lanes-1:0]            decoded_ok;
  logic [Lanes-1:0]            eng_lanes;

  for (genvar l = 0; l < Lanes; l++) begin : g_data_lane
    logic [LaneN-1:0] lane;

    assign lane = lane_of(stored, l);
    assign eng_lanes[l] = eng_wr_tracked && (WHOLE || (mem_req.wr_mask[l*LaneN] != 1'b0));
    assign data_ok[l] = (lane == (golden[l] ^ error[l]));
    assign decoded_ok[l] = bad[l] || (lane_fixed(lane) == golden[l]);
    assign init_code[l*LaneN+:LaneN] = encode(
        init_data[l*LaneD+:LaneD]
    ) ^ init_error[l*LaneN+:LaneN];
    assign lane_error[l*LaneN+:LaneN] = error[l];
    assign lane_bad[l] = bad[l];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        golden[l] <= encode(init_data[l*LaneD+:LaneD]);
        error[l]  <= init_error[l*LaneN+:LaneN];
        bad[l]    <= init_bad[l];
      end else if (wr_tracked[l]) begin
        golden[l] <= encode(func_req.wr_data[l*LaneD+:LaneD]);
        error[l]  <= upset[l*LaneN+:LaneN];
        bad[l]    <= 1'b0;
      end else if (eng_lanes[l] && !bad[l]) begin
        error[l] <= upset[l*LaneN+:LaneN];
      end else begin
        error[l] <= error[l] ^ upset[l*LaneN+:LaneN];
      end
    end
  end

  // FUNCTIONAL WAIT
  logic [1:0] rd_wait_q;
  logic [1:0] wr_wait_q;

  amb_online_wait u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .func_req (func_req),
      .func_rsp (func_rsp),
      .port_open(port_open),
      .rd_wait  (rd_wait_q),
      .wr_wait  (wr_wait_q)
  );

  // COVER EVENTS
  // A scrub read of the tracked word that corrected a lane and left nothing to write back
  // because of functional writes, and a whole-word write-back refused for an uncorrectable lane.
  logic wb_dropped;
  logic wb_refused_ue;

  assign wb_dropped = (scrub_ret && (ret_ce != '0) && (allow_d == '0) && (since != '0)) ||
      (!scrub_ret && (allow_q != '0) && (allow_d == '0) && !eng_wr_tracked && !eng_rd_tracked);
  assign wb_refused_ue = scrub_ret && (ret_ce != '0) && (ret_ue != '0);

  // PROPERTIES
  // Each property is an immediate assertion for the proof and the same rule as concurrent SVA for
  // simulation.
`ifdef FORMAL
  // p_lanes: an engine write of the tracked word writes only allowed lanes, whole, corrected
  // p_direct: an accepted functional write reaches the macro in its cycle, encoded, lane-masked
  // p_data: each lane holds its plain codeword with its own stored error, no other bits
  // p_decoded: each lane but a bad one decodes to its plain codeword
  // p_wait_read, p_wait_write: a request presented in cycle t is taken by t + 2
  logic p_lanes;
  logic p_direct;
  logic p_data;
  logic p_decoded;
  logic p_wait_read;
  logic p_wait_write;

  assign p_lanes = !eng_wr_tracked || (wb_lane_ok == '1);
  assign p_direct = !wr_go || (mem_req.wr_en &&
      (mem_req.wr_addr == MAX_WORD_ADDR_W'(func_req.wr_addr[AddrW-1:0])) &&
      (WHOLE || (mem_req.wr_mask[StoredW-1:0] == wr_bits)) &&
      ((mem_req.wr_data[StoredW-1:0] & wr_bits) == (wr_code & wr_bits)));
  assign p_data = (data_ok == '1);
  assign p_decoded = (decoded_ok == '1);
  assign p_wait_read = !(func_req.rd_valid && !func_rsp.rd_ready && rd_wait_q == 2'd2);
  assign p_wait_write = !(func_req.wr_valid && !func_rsp.wr_ready && wr_wait_q == 2'd2);

  // Two groups, so that the data proof's cone stays apart from the others.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_COVER
      // A write-back, one dropped by functional writes, a demand scrub and a two-cycle wait
      cover (eng_wr_tracked);
      cover (wb_dropped);
      cover (demands != '0);
      cover (func_req.wr_valid && func_rsp.wr_ready && wr_wait_q == 2'd2);
`elsif CHECK_DATA
      assert (p_data);
      assert (p_decoded);
`else
      assert (p_lanes);
      assert (p_direct);
      assert (p_wait_read);
      assert (p_wait_write);
`endif
    end
  end

  // A write-back that clears a stored error, and lane masking: a write-back of one lane while
  // the other is bad, or on a whole-word shape a word left as stored for its uncorrectable lane
`ifdef CHECK_COVER
  logic [Lanes-1:0] erred;

  for (genvar l = 0; l < Lanes; l++) begin : g_erred
    assign erred[l] = (error[l] != '0) && !bad[l];
  end

  always @(posedge clk) if (rst_n) cover ((eng_lanes & erred) != '0);

  if (WHOLE) begin : g_cover_whole
    always @(posedge clk) if (rst_n) cover (wb_refused_ue);
  end else begin : g_cover_lanes
    always @(posedge clk) if (rst_n) cover (eng_wr_tracked && (bad != '0));
  end
`endif
`else
  // ASSERTIONS
  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_tracked |-> wb_lane_ok == '1);
  a_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_go |-> mem_req.wr_en &&
      mem_req.wr_addr == MAX_WORD_ADDR_W'(func_req.wr_addr[AddrW-1:0]) &&
      (WHOLE || mem_req.wr_mask[StoredW-1:0] == wr_bits) &&
      (mem_req.wr_data[StoredW-1:0] & wr_bits) == (wr_code & wr_bits));
  a_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok == '1);
  a_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) decoded_ok == '1);
  a_wait_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    func_req.rd_valid && !func_rsp.rd_ready && rd_wait_q == 2'd2 |-> 1'b0);
  a_wait_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    func_req.wr_valid && !func_rsp.wr_ready && wr_wait_q == 2'd2 |-> 1'b0);
`endif

endmodule
