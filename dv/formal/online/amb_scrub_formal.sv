// Formal harness of scrub mode on a two-lane ECC collar port with free traffic, controls, macro data and misreads.
module amb_scrub_formal
  import amb_pkg::*;
#(
    parameter  int unsigned LATENCY = 1,
    parameter  bit          DUAL    = 1'b0,
    parameter  bit          WHOLE   = 1'b0,
    localparam int unsigned Lanes   = 2,
    localparam int unsigned LaneN   = 22,
    localparam int unsigned DataW   = 32,
    localparam int unsigned StoredW = Lanes * LaneN,
    localparam int unsigned AddrW   = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        online_enable,
    input logic          [       15:0] online_rate,
    input logic          [        7:0] online_threshold,
    input amb_func_req_t               func_req,
    input logic          [StoredW-1:0] other_data,        // macro read data of every other word
    input logic          [StoredW-1:0] misread,           // bits a read of the tracked word inverts
    input logic          [  AddrW-1:0] track_addr,
    // Tracked word: data and stored errors at the start, and bits upset later
    input logic          [  DataW-1:0] init_data,
    input logic          [StoredW-1:0] init_error,
    input logic          [  Lanes-1:0] init_bad,
    input logic          [StoredW-1:0] upset
);

  // DESIGN UNDER PROOF
  amb_online_ctl_t        online;
  amb_func_rsp_t          func_rsp;
  amb_mem_req_t           mem_req;
  amb_mem_rsp_t           mem_rsp;
  logic                   online_busy;
  logic                   online_err;
  logic            [15:0] scrub_writes;
  logic            [15:0] scrub_demands;
  logic            [15:0] scrub_drops;

  always_comb begin
    online = '0;
    online.enable = online_enable;
    online.scrub = 1'b1;
    online.rate = online_rate;
    online.steal_threshold = online_threshold;
  end

  // The shell is elaborated on its own with the same parameters, so it is named bare here.
  amb_online_shell dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .online       (online),
      .func_req     (func_req),
      .func_rsp     (func_rsp),
      .mem_req      (mem_req),
      .mem_rsp      (mem_rsp),
      .online_busy  (online_busy),
      .online_err   (online_err),
      .scrub_writes (scrub_writes),
      .scrub_demands(scrub_demands),
      .scrub_drops  (scrub_drops)
  );

  // MACRO
  // Only the tracked word is stored. A read of any other word returns free data, which the proof
  // treats as any value the macro might hold. A read of the tracked word returns its stored bits
  // with the misread bits inverted, and a read of the word written in the same cycle returns the
  // old word. A whole-word macro has no write mask.
  logic [StoredW-1:0] stored;
  logic [LATENCY-1:0][StoredW-1:0] rd_data_q;
  logic [StoredW-1:0] stored_mask;

  assign stored_mask = WHOLE ? '1 : mem_req.wr_mask[StoredW-1:0];

  always @(posedge clk) begin
    if (mem_req.wr_en && mem_req.wr_addr == MAX_WORD_ADDR_W'(track_addr)) begin
      stored <= ((stored & ~stored_mask) | (mem_req.wr_data[StoredW-1:0] & stored_mask)) ^ upset;
    end else begin
      stored <= stored ^ upset;
    end
    rd_data_q[0] <= (mem_req.rd_addr == MAX_WORD_ADDR_W'(track_addr)) ? stored ^ misread :
        other_data;
    for (int s = 1; s < int'(LATENCY); s++) rd_data_q[s] <= rd_data_q[s-1];
  end

  always_comb begin
    mem_rsp = '0;
    mem_rsp.rd_data[StoredW-1:0] = rd_data_q[LATENCY-1];
  end

  // PROPERTIES
  logic [StoredW-1:0] init_code;
  logic [StoredW-1:0] lane_error;
  logic [Lanes-1:0] lane_bad;
  logic port_open;

  amb_scrub_check #(
      .LATENCY(LATENCY),
      .WHOLE  (WHOLE)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .func_req   (func_req),
      .func_rsp   (func_rsp),
      .mem_req    (mem_req),
      .mem_rd_data(mem_rsp.rd_data[StoredW-1:0]),
      .demands    (scrub_demands),
      .track_addr (track_addr),
      .stored     (stored),
      .init_data  (init_data),
      .init_error (init_error),
      .init_bad   (init_bad),
      .upset      (upset),
      .init_code  (init_code),
      .lane_error (lane_error),
      .lane_bad   (lane_bad),
      .port_open  (port_open)
  );

  // ENVIRONMENT
  logic started;

  amb_online_env #(
      .DATA_W(DataW),
      .DUAL  (DUAL),
      .LANES (1'b1)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .online_rate     (online_rate),
      .online_threshold(online_threshold),
      .func_req        (func_req),
      .func_rsp        (func_rsp),
      .track_addr      (track_addr),
      .started         (started)
  );

  // The data proofs start the tracked word as codewords with at most one stored error per lane,
  // or two on a bad lane, and limit misreads and upsets to what SECDED answers for: at most one
  // bit per lane, none on a bad lane, and an upset only on a lane without error. The other proofs
  // take any stored word and any misread, and no upset. The covers run in the data proofs'
  // environment, which shows that it reaches the cases.
  // The data of a lane is all zeros or all ones. With free data bits the solver must show that
  // a codeword's syndrome is 0, parity reasoning that it does badly (over 400 s at depth 10 with
  // four free bits per lane), and the ECC proofs already cover every data value. One free bit per
  // lane still tells the two lanes, and old data from new, apart.
`ifdef CHECK_DATA
  `define AMB_DATA_ENV
`endif
`ifdef CHECK_COVER
  `define AMB_DATA_ENV
`endif
`ifdef AMB_DATA_ENV
  function automatic logic at_most_one(input logic [LaneN-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic lanes_solid(input logic [DataW-1:0] data);
    logic equal;
    equal = 1'b1;
    for (int i = 0; i < int'(DataW); i++) if (data[i] != data[(i/16)*16]) equal = 1'b0;
    return equal;
  endfunction

  always @(*) begin
    assume (lanes_solid(init_data));
    assume (lanes_solid(func_req.wr_data[DataW-1:0]));
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_errors
    logic [LaneN-1:0] start;
    logic [LaneN-1:0] flips;
    logic [LaneN-1:0] hits;

    assign start = init_error[l*LaneN+:LaneN];
    assign flips = misread[l*LaneN+:LaneN];
    assign hits  = upset[l*LaneN+:LaneN];

    always @(*) begin
      if (!started) begin
        assume (stored[l*LaneN+:LaneN] == init_code[l*LaneN+:LaneN]);
        if (init_bad[l])
          assume ((start != '0) && at_most_one(start & (start - 1'b1)) && !at_most_one(start));
          else assume (at_most_one(start));
      end
      if (lane_bad[l])
        assume (flips == '0);
        else assume (at_most_one(flips));
      if (!started || lane_bad[l] || (lane_error[l*LaneN+:LaneN] != '0))
        assume (hits == '0);
        else assume (at_most_one(hits));
    end
  end
`else
  always @(*) assume (upset == '0);
`endif

endmodule
