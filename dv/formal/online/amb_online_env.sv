// Environment assumptions of the online port proofs: reset, held functional requests and held controls.
module amb_online_env
  import amb_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  bit          DUAL   = 1'b0,
    parameter  bit          LANES  = 1'b0,  // byte enables of a 16-bit lane are equal
    localparam int unsigned AddrW  = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic          [     15:0] online_rate,
    input  logic          [      7:0] online_threshold,
    input  amb_func_req_t             func_req,
    input  amb_func_rsp_t             func_rsp,
    input  logic          [AddrW-1:0] track_addr,
    output logic                      started
);

  // Reset in the first cycle only. Rate, threshold and the tracked address hold. A functional
  // request stays presented, unchanged, until it is taken, and an SP port never sees a read and a
  // write together. Rate and threshold are kept small so that windows come within the depth.
  logic                      started_q = 1'b0;
  logic                      rd_held;
  logic                      wr_held;
  amb_func_req_t             func_req_q;
  logic          [     15:0] rate_q;
  logic          [      7:0] threshold_q;
  logic          [AddrW-1:0] track_addr_q;

  assign started = started_q;

  always @(posedge clk) begin
    started_q    <= 1'b1;
    rd_held      <= func_req.rd_valid && !func_rsp.rd_ready;
    wr_held      <= func_req.wr_valid && !func_rsp.wr_ready;
    func_req_q   <= func_req;
    rate_q       <= online_rate;
    threshold_q  <= online_threshold;
    track_addr_q <= track_addr;
  end

  always @(*) begin
    if (!started_q) begin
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
    assume (func_req.wr_data < 144'(64'd1 << DATA_W));
    assume (func_req.wr_be < 18'(1 << (DATA_W / 8)));
    for (int l = 0; l < int'(DATA_W / 16); l++) begin
      if (LANES) assume (func_req.wr_be[2*l] == func_req.wr_be[2*l+1]);
    end
    if (!DUAL) assume (!(func_req.rd_valid && func_req.wr_valid));
  end

endmodule
