// Formal harness of the online transparent test with free functional traffic, controls and macro data.
module amb_online_formal
  import amb_pkg::*;
#(
    parameter  int unsigned LATENCY = 1,
    parameter  bit          DUAL    = 1'b0,
    parameter  bit          ECC     = 1'b0,
    localparam int unsigned DataW   = 16,
    localparam int unsigned StoredW = ECC ? 22 : 16,
    localparam int unsigned AddrW   = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        online_enable,
    input logic          [       15:0] online_rate,
    input logic          [        7:0] online_threshold,
    input amb_func_req_t               func_req,
    input logic          [StoredW-1:0] other_data,        // macro read data of every other word
    input logic          [  AddrW-1:0] track_addr
);

  // DESIGN UNDER PROOF
  amb_online_ctl_t online;
  amb_func_rsp_t   func_rsp;
  amb_mem_req_t    mem_req;
  amb_mem_rsp_t    mem_rsp;
  logic            online_busy;
  logic            online_err;

  always_comb begin
    online = '0;
    online.enable = online_enable;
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
      .scrub_writes (),
      .scrub_demands(),
      .scrub_drops  ()
  );

  // MACRO
  // Only the tracked word is stored. A read of any other word returns free data, which the proof
  // treats as any value the macro might hold. A read of the word written in the same cycle returns
  // the old word.
  logic [StoredW-1:0] stored;
  logic [LATENCY-1:0][StoredW-1:0] rd_data_q;
  logic [StoredW-1:0] stored_mask;

  assign stored_mask = mem_req.wr_mask[StoredW-1:0];

  always @(posedge clk) begin
    if (mem_req.wr_en && mem_req.wr_addr[AddrW-1:0] == track_addr) begin
      stored <= (stored & ~stored_mask) | (mem_req.wr_data[StoredW-1:0] & stored_mask);
    end
    rd_data_q[0] <= (mem_req.rd_addr[AddrW-1:0] == track_addr) ? stored : other_data;
    for (int s = 1; s < int'(LATENCY); s++) rd_data_q[s] <= rd_data_q[s-1];
  end

  always_comb begin
    mem_rsp = '0;
    mem_rsp.rd_data[StoredW-1:0] = rd_data_q[LATENCY-1];
  end

  // PROPERTIES
  logic port_open;

  amb_online_check #(
      .LATENCY(LATENCY),
      .ECC    (ECC),
      .COLUMNS(amb_ecc_pkg::ECC_H16)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .func_req   (func_req),
      .func_rsp   (func_rsp),
      .online_busy(online_busy),
      .track_addr (track_addr),
      .stored     (stored),
      .port_open  (port_open)
  );

  // ENVIRONMENT
  // Reset in the first cycle only. Rate, threshold and the tracked address hold. A functional
  // request stays presented, unchanged, until it is taken, and an SP port never sees a read and a
  // write together. Rate and threshold are kept small so that windows come within the depth.
  logic                      started = 1'b0;
  logic                      rd_held;
  logic                      wr_held;
  amb_func_req_t             func_req_q;
  logic          [     15:0] rate_q;
  logic          [      7:0] threshold_q;
  logic          [AddrW-1:0] track_addr_q;

  always @(posedge clk) begin
    started      <= 1'b1;
    rd_held      <= func_req.rd_valid && !func_rsp.rd_ready;
    wr_held      <= func_req.wr_valid && !func_rsp.wr_ready;
    func_req_q   <= func_req;
    rate_q       <= online_rate;
    threshold_q  <= online_threshold;
    track_addr_q <= track_addr;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (online_rate == rate_q);
      assume (online_threshold == threshold_q);
      assume (track_addr == track_addr_q);
      if (rd_held) begin
        assume (func_req.rd_valid);
        assume (func_req.rd_addr == func_req_q.rd_addr);
      end
      if (wr_held) begin
        assume (func_req.wr_valid);
        assume (func_req.wr_addr == func_req_q.wr_addr);
        assume (func_req.wr_data == func_req_q.wr_data);
        assume (func_req.wr_be == func_req_q.wr_be);
      end
    end
    assume (online_rate <= 16'd2);
    assume (online_threshold <= 8'd3);
    assume (func_req.rd_addr < 16'(1 << AddrW));
    assume (func_req.wr_addr < 16'(1 << AddrW));
    assume (func_req.wr_data < 144'(1 << DataW));
    assume (func_req.wr_be < 18'(4));
    if (ECC) assume (func_req.wr_be[0] == func_req.wr_be[1]);
    if (!DUAL) assume (!(func_req.rd_valid && func_req.wr_valid));
  end

  // With ECC the tracked word starts as a codeword, as software or the key-on test leaves it.
  if (ECC) begin : g_codeword
    function automatic logic [5:0] check_bits(input logic [DataW-1:0] data);
      logic [5:0] check;
      check = '0;
      for (int i = 0; i < int'(DataW); i++) if (data[i]) check ^= amb_ecc_pkg::ECC_H16[i];
      return check;
    endfunction

    always @(*) begin
      if (!started) assume (stored == StoredW'({check_bits(stored[DataW-1:0]), stored[DataW-1:0]}));
    end
  end

endmodule
