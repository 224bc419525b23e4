// Behavioural SRAM macro for the collar unit testbench, with stuck-at cells and access counters.
module amb_collar_tb_sram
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

  // Pattern driven while no read is due, so that a read from the wrong macro shows up
  localparam logic [MAX_IO_W-1:0] Idle = {(MAX_IO_W / 4) {4'b1010}};

  logic [IO_W-1:0] mem[WORDS];
  logic [IO_W-1:0] stuck_mask[WORDS];
  logic [IO_W-1:0] stuck_value[WORDS];
  logic [LAT-1:0] due;
  logic [LAT-1:0][IO_W-1:0] data_pipe;

  int unsigned rd_count;
  int unsigned wr_count;

  // BACKDOOR
  function automatic void clear_all();
    for (int a = 0; a < int'(WORDS); a++) begin
      mem[a] = '0;
      stuck_mask[a] = '0;
      stuck_value[a] = '0;
    end
    rd_count = 0;
    wr_count = 0;
  endfunction

  function automatic void clear_faults();
    for (int a = 0; a < int'(WORDS); a++) begin
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
  endfunction

  function automatic void inject_stuck(int unsigned addr, int unsigned bit_index, logic value);
    stuck_mask[addr][bit_index]  = 1'b1;
    stuck_value[addr][bit_index] = value;
  endfunction

  function automatic logic [IO_W-1:0] read_cell(int unsigned addr);
    return (mem[addr] & ~stuck_mask[addr]) | (stuck_value[addr] & stuck_mask[addr]);
  endfunction

  function automatic logic [IO_W-1:0] peek(int unsigned addr);
    return mem[addr];
  endfunction

  initial clear_all();

  // ACCESS
  // A read sees the word before a write in the same cycle.
  always @(posedge clk) begin
    logic [IO_W-1:0] read_word;
    read_word = '0;
    if (req.rd_en) begin
      assert (int'(req.rd_addr) < int'(WORDS))
      else $error("%m: read address %0d out of range", req.rd_addr);
      read_word = read_cell(int'(req.rd_addr) % int'(WORDS));
      rd_count++;
    end
    if (req.wr_en) begin
      assert (int'(req.wr_addr) < int'(WORDS))
      else $error("%m: write address %0d out of range", req.wr_addr);
      for (int i = 0; i < int'(IO_W); i++) begin
        if (req.wr_mask[i]) mem[int'(req.wr_addr)%int'(WORDS)][i] = req.wr_data[i];
      end
      wr_count++;
    end
    if (PORT == PORT_SP) begin
      assert (!(req.rd_en && req.wr_en))
      else $error("%m: single-port macro read and written in one cycle");
    end
    if (req.wr_en && (IO_W < MAX_IO_W)) begin
      assert ((req.wr_mask >> IO_W) == '0)
      else $error("%m: write mask above the macro width");
    end
    due[0] <= req.rd_en;
    data_pipe[0] <= read_word;
    for (int s = 1; s < int'(LAT); s++) begin
      due[s] <= due[s-1];
      data_pipe[s] <= data_pipe[s-1];
    end
  end

  assign rsp.rd_data = due[LAT-1] ? MAX_IO_W'(data_pipe[LAT-1]) : Idle;

endmodule
