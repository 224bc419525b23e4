// Random functional requests on the collar port of an online SVA twin, each held until it is taken.
module amb_online_traffic
  import amb_pkg::*;
#(
    parameter bit DUAL = 1'b0,
    parameter bit LANES = 1'b0,  // two 16-bit ECC lanes, each written whole
    parameter int unsigned WRITE_SHARE = 1,  // writes start this many times less often than reads
    localparam int unsigned AddrW = 6,
    localparam int unsigned Words = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  int unsigned               busy_pct,
    input  logic          [AddrW-1:0] track_addr,
    input  amb_func_rsp_t             func_rsp,
    output amb_func_req_t             func_req
);

  // Half the accesses go to the tracked word, so that the word under test meets functional
  // traffic in every cycle.
  logic rd_taken;
  logic wr_taken;

  always @(posedge clk) begin
    rd_taken <= func_req.rd_valid && func_rsp.rd_ready;
    wr_taken <= func_req.wr_valid && func_rsp.wr_ready;
  end

  function automatic logic [AddrW-1:0] pick_addr();
    return ($urandom_range(1)) ? track_addr : AddrW'($urandom_range(Words - 1));
  endfunction

  always @(negedge clk) begin
    bit rd_busy;
    bit wr_busy;
    bit rd_start;
    logic [1:0] lanes;
    if (!rst_n) begin
      func_req <= '0;
    end else begin
      rd_busy  = func_req.rd_valid && !rd_taken;
      wr_busy  = func_req.wr_valid && !wr_taken;
      rd_start = 1'b0;
      if (!rd_busy) func_req.rd_valid <= 1'b0;
      if (!wr_busy) func_req.wr_valid <= 1'b0;
      // An SP port never sees a read and a write together
      if (!rd_busy && (DUAL || !wr_busy) && $urandom_range(99) < busy_pct) begin
        rd_start = 1'b1;
        func_req.rd_valid <= 1'b1;
        func_req.rd_addr  <= MAX_WORD_ADDR_W'(pick_addr());
      end
      if (!wr_busy && (DUAL || (!rd_busy && !rd_start))) begin
        if ($urandom_range(99) < busy_pct / WRITE_SHARE) begin
          if (LANES) lanes = 2'($urandom_range(1, 3));
          func_req.wr_valid <= 1'b1;
          func_req.wr_addr  <= MAX_WORD_ADDR_W'(pick_addr());
          if (LANES) begin
            func_req.wr_data <= MAX_DATA_W'($urandom());
            func_req.wr_be   <= MAX_BE_W'({{2{lanes[1]}}, {2{lanes[0]}}});
          end else begin
            func_req.wr_data <= MAX_DATA_W'($urandom_range(16'hFFFF));
            func_req.wr_be   <= MAX_BE_W'($urandom_range(1, 3));
          end
        end
      end
    end
  end

endmodule
