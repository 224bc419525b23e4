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
  logic started;

  amb_online_env #(
      .DATA_W(DataW),
      .DUAL  (DUAL),
      .LANES (ECC)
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
