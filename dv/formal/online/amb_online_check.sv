// Checker of functional reads, the held word restore and the wait bound under online test.
module amb_online_check
  import amb_pkg::*;
#(
    parameter int unsigned LATENCY = 1,
    parameter bit ECC = 1'b0,
    parameter logic [15:0][5:0] COLUMNS = '0,  // check bits of each data bit with ECC
    localparam int unsigned DataW = 16,
    localparam int unsigned StoredW = ECC ? 22 : 16,
    localparam int unsigned ReadLat = LATENCY + (ECC ? 1 : 0),
    localparam int unsigned AddrW = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  amb_func_req_t               func_req,
    input  amb_func_rsp_t               func_rsp,
    input  logic                        online_busy,
    // Tracked word: its address and what the macro holds there
    input  logic          [  AddrW-1:0] track_addr,
    input  logic          [StoredW-1:0] stored,
    output logic                        port_open
);

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] base,
                                             input logic [DataW-1:0] data, input logic [1:0] be);
    return {be[1] ? data[15:8] : base[15:8], be[0] ? data[7:0] : base[7:0]};
  endfunction

  // Stored bits of a data word
  function automatic logic [StoredW-1:0] code(input logic [DataW-1:0] data);
    logic [5:0] check;
    check = '0;
    for (int i = 0; i < int'(DataW); i++) if (data[i]) check ^= COLUMNS[i];
    return ECC ? StoredW'({check, data}) : StoredW'(data);
  endfunction

  // ACCEPTED REQUESTS
  logic rd_take;
  logic rd_tracked;
  logic wr_tracked;

  assign rd_take = func_req.rd_valid && func_rsp.rd_ready;
  assign rd_tracked = rd_take && func_req.rd_addr[AddrW-1:0] == track_addr;
  assign wr_tracked = func_req.wr_valid && func_rsp.wr_ready
      && func_req.wr_addr[AddrW-1:0] == track_addr;

  // PLAIN MEMORY
  // The tracked word as a memory without online test would hold it: loaded from the macro in
  // reset, when nothing writes, then changed only by functional writes in the order taken.
  logic [DataW-1:0] golden;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      golden <= stored[DataW-1:0];
    end else if (wr_tracked) begin
      golden <= merge(golden, func_req.wr_data[DataW-1:0], func_req.wr_be[1:0]);
    end
  end

  // EXPECTED READ RETURNS
  // A read returns what a plain memory held when it was taken, before a write taken with it.
  logic [ReadLat-1:0] exp_valid_q;
  logic [ReadLat-1:0] exp_tracked_q;
  logic [ReadLat-1:0][DataW-1:0] exp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid_q   <= '0;
      exp_tracked_q <= '0;
    end else begin
      exp_valid_q[0]   <= rd_take;
      exp_tracked_q[0] <= rd_tracked;
      for (int s = 1; s < int'(ReadLat); s++) begin
        exp_valid_q[s]   <= exp_valid_q[s-1];
        exp_tracked_q[s] <= exp_tracked_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    exp_data_q[0] <= golden;
    for (int s = 1; s < int'(ReadLat); s++) exp_data_q[s] <= exp_data_q[s-1];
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

  // A functional write reached the tracked word while the macro held something else there
  logic merged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merged_q <= 1'b0;
    else if (wr_tracked && online_busy && stored != code(golden)) merged_q <= 1'b1;
  end

  // PROPERTIES
  // Each property is an immediate assertion for the proof and the same rule as concurrent SVA for
  // simulation.
`ifdef FORMAL
  // p_read_timing: every taken read returns exactly ReadLat cycles later, and nothing else does
  // p_read_value: a read of the tracked word returns the plain memory's value, with no ECC flag
  // p_restored: with the engine idle the macro holds the plain memory's value (its codeword)
  // p_wait_read, p_wait_write: a request presented in cycle t is taken by t + 2
  logic p_read_timing;
  logic p_read_value;
  logic p_restored;
  logic p_wait_read;
  logic p_wait_write;

  assign p_read_timing = func_rsp.rd_valid == exp_valid_q[ReadLat-1];
  assign p_read_value = !exp_tracked_q[ReadLat-1] || (func_rsp.rd_data[DataW-1:0] ==
      exp_data_q[ReadLat-1] && !func_rsp.rd_corrected && !func_rsp.rd_uncorrectable);
  assign p_restored = online_busy || stored == code(golden);
  assign p_wait_read = !(func_req.rd_valid && !func_rsp.rd_ready && rd_wait_q == 2'd2);
  assign p_wait_write = !(func_req.wr_valid && !func_rsp.wr_ready && wr_wait_q == 2'd2);

  // One group per proof keeps each cone small.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_WAIT
      assert (p_wait_read);
      assert (p_wait_write);
`elsif CHECK_RESTORE
      assert (p_restored);
`elsif CHECK_COVER
      // Reachability of the cases the assertions are about
      cover (func_req.rd_valid && func_rsp.rd_ready && rd_wait_q == 2'd2);
      cover (func_req.wr_valid && func_rsp.wr_ready && wr_wait_q == 2'd2);
      cover (exp_tracked_q[ReadLat-1] && online_busy && stored != code(golden));
      cover (wr_tracked && online_busy && stored != code(golden));
      cover (!online_busy && merged_q && stored == code(golden));
`else
      assert (p_read_timing);
      assert (p_read_value);
`endif
    end
  end
`else
  // ASSERTIONS
  a_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n) func_rsp.rd_valid == exp_valid_q[ReadLat-1]);
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    exp_tracked_q[ReadLat-1] |-> func_rsp.rd_data[DataW-1:0] == exp_data_q[ReadLat-1] &&
      !func_rsp.rd_corrected && !func_rsp.rd_uncorrectable);
  a_restored :
  assert property (@(posedge clk) disable iff (!rst_n) !online_busy |-> stored == code(golden));
  a_wait_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    func_req.rd_valid && !func_rsp.rd_ready && rd_wait_q == 2'd2 |-> 1'b0);
  a_wait_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    func_req.wr_valid && !func_rsp.wr_ready && wr_wait_q == 2'd2 |-> 1'b0);
`endif

endmodule
