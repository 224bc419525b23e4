// Behavioural macro for the online bench: read latency, read-first 1R1W, stuck and flipped cells, counters.
module amb_online_tb_sram
  import amb_pkg::*;
#(
    parameter int unsigned WORDS = 64,
    parameter int unsigned IO_W  = 8,
    parameter int unsigned LAT   = 1,
    parameter amb_port_e   PORT  = PORT_SP
) (
    input  logic         clk,
    input  amb_mem_req_t req,
    output amb_mem_rsp_t rsp
);

  // Driven while no read is due, so that data taken at the wrong time shows up
  localparam logic [MAX_IO_W-1:0] Idle = {(MAX_IO_W / 4) {4'b0110}};

  logic [IO_W-1:0] cells[WORDS];
  logic [IO_W-1:0] stuck_mask[WORDS];
  logic [IO_W-1:0] stuck_value[WORDS];
  logic [LAT-1:0] due;
  logic [LAT-1:0][IO_W-1:0] pipe;

  int unsigned reads;
  int unsigned writes;
  int unsigned errors;

  function automatic void fill(int unsigned seed);
    int unsigned h;
    h = seed | 1;
    for (int a = 0; a < int'(WORDS); a++) begin
      for (int i = 0; i < int'(IO_W); i++) begin
        h ^= h << 13;
        h ^= h >> 17;
        h ^= h << 5;
        cells[a][i] = h[3];
      end
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
    reads  = 0;
    writes = 0;
  endfunction

  function automatic void clear_faults();
    for (int a = 0; a < int'(WORDS); a++) begin
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
  endfunction

  function automatic void stick(int unsigned addr, int unsigned index, logic value);
    stuck_mask[addr][index] = 1'b1;
    stuck_value[addr][index] = value;
    cells[addr][index] = value;
  endfunction

  // A soft error: the cell holds the other value until it is written
  function automatic void flip(int unsigned addr, int unsigned index);
    cells[addr][index] = !cells[addr][index];
  endfunction

  function automatic logic [IO_W-1:0] sense(int unsigned addr);
    return (cells[addr] & ~stuck_mask[addr]) | (stuck_value[addr] & stuck_mask[addr]);
  endfunction

  function automatic logic [IO_W-1:0] peek(int unsigned addr);
    return sense(addr);
  endfunction

  initial begin
    fill(1);
    errors = 0;
  end

  // ACCESS
  // A read sees the word as it was before a write of the same cycle.
  always @(posedge clk) begin
    logic [IO_W-1:0] word;
    word = '0;
    if (req.rd_en) begin
      if (int'(req.rd_addr) >= int'(WORDS)) begin
        errors++;
        $display("ERROR %m: read address %0d out of range", req.rd_addr);
`ifdef AMB_FAIL_FAST
        $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
      end else begin
        word = sense(int'(req.rd_addr));
      end
      reads++;
    end
    if (req.wr_en) begin
      if (int'(req.wr_addr) >= int'(WORDS)) begin
        errors++;
        $display("ERROR %m: write address %0d out of range", req.wr_addr);
`ifdef AMB_FAIL_FAST
        $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
      end else begin
        for (int i = 0; i < int'(IO_W); i++) begin
          if (req.wr_mask[i]) cells[int'(req.wr_addr)][i] = req.wr_data[i];
        end
      end
      writes++;
    end
    if ((PORT == PORT_SP) && req.rd_en && req.wr_en) begin
      errors++;
      $display("ERROR %m: single-port macro read and written in one cycle");
`ifdef AMB_FAIL_FAST
      $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
    end
    due[0]  <= req.rd_en;
    pipe[0] <= word;
    for (int s = 1; s < int'(LAT); s++) begin
      due[s]  <= due[s-1];
      pipe[s] <= pipe[s-1];
    end
  end

  assign rsp.rd_data = due[LAT-1] ? MAX_IO_W'(pipe[LAT-1]) : Idle;

endmodule
