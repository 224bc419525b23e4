// One-time-programmable fuse array model, 1,024 words of 32 bits behind a request and response port.
module amb_fuse_model #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned READ_LATENCY = 4,
    parameter int unsigned PROGRAM_LATENCY = 16,
    parameter int unsigned OUTSTANDING = 4
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input logic req_write,
    input logic [9:0] req_addr,
    input logic [31:0] req_wdata,
    output logic rsp_valid,
    output logic [31:0] rsp_rdata
);

  // Latencies and backpressure, changeable by tests at any time
  int unsigned read_latency;
  int unsigned program_latency;
  int unsigned stall_percent;

  logic [31:0] fuse[WORDS];
  logic [31:0] program_fail[WORDS];  // bits that fail to program and stay 0

  // Pending responses in order, each with its due cycle
  longint due[$];
  logic [31:0] data[$];
  longint cycle;
  longint reads;
  longint programs;
  bit ready_now;

  initial begin
    read_latency = READ_LATENCY;
    program_latency = PROGRAM_LATENCY;
    stall_percent = 0;
    cycle = 0;
    reads = 0;
    programs = 0;
    ready_now = 1'b0;
    blank();
    clear_program_faults();
  end

  // BACKDOOR
  function automatic void blank();
    for (int w = 0; w < int'(WORDS); w++) fuse[w] = '0;
  endfunction

  function automatic void burn(int unsigned addr, logic [31:0] value);
    fuse[addr] = fuse[addr] | value;
  endfunction

  function automatic logic [31:0] peek(int unsigned addr);
    return fuse[addr];
  endfunction

  // Programming faults act on the port only; burn() still sets every bit
  function automatic void program_fault(int unsigned addr, logic [31:0] bits);
    program_fail[addr] = program_fail[addr] | bits;
  endfunction

  function automatic void clear_program_faults();
    for (int w = 0; w < int'(WORDS); w++) program_fail[w] = '0;
  endfunction

  // PORT
  assign req_ready = ready_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due.delete();
      data.delete();
      ready_now <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
    end else begin
      longint last_due;

      // Request
      if (req_valid && ready_now) begin
        int unsigned latency;
        if (int'(req_addr) >= int'(WORDS)) $error("fuse: address %0d out of range", req_addr);
        if (req_write) begin
          fuse[req_addr] = fuse[req_addr] | (req_wdata & ~program_fail[req_addr]);
          programs++;
          latency = program_latency;
        end else begin
          reads++;
          latency = read_latency;
        end
        last_due = due.size() != 0 ? due[$] + 1 : cycle + 1;
        if (cycle + latency > last_due) last_due = cycle + latency;
        due.push_back(last_due);
        data.push_back(fuse[req_addr]);
      end

      // Response, one per cycle in order
      if (due.size() != 0 && due[0] <= cycle + 1) begin
        rsp_valid <= 1'b1;
        rsp_rdata <= data.pop_front();
        void'(due.pop_front());
      end else begin
        rsp_valid <= 1'b0;
        rsp_rdata <= '0;
      end

      ready_now <= due.size() < int'(OUTSTANDING) && ($urandom_range(99) >= stall_percent);
    end
    cycle <= cycle + 1;
  end

endmodule
