// Failure capture: one record per failing read operation into the collar's local fail queue.
module amb_fail_capture
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned COLLAR_ID = 0,
    parameter int unsigned DEPTH = 12,
    localparam int unsigned PtrW = (DEPTH > 1) ? clog2u(DEPTH) : 1,
    localparam int unsigned CountW = clog2u(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic diag,
    input logic clear,  // run start
    // Compare results
    input logic in_valid,
    input logic in_cmp,
    input logic in_fail,
    input logic [MAX_IO_W-1:0] in_bits,
    input amb_test_tag_t in_tag,
    input logic in_capture,
    // Fail stream
    output logic fail_valid,
    output amb_fail_t fail,
    input logic fail_ready,
    // Engine credit and collar counters
    output logic [7:0] queue_free,
    output logic cmp_resolved,  // pulse per compared read operation
    output logic op_failed,  // pulse per failing operation, kept or dropped
    output logic [MAX_RAW_ADDR_W-1:0] op_failed_addr,
    output logic [MAX_IO_W-1:0] op_failed_bits,
    output logic fail_drop  // pulse per record dropped at a full queue
);

  // HAMMER MERGE
  // Repeats of one operation arrive back to back. Their failing IOs and first failing repeat
  // are held until the access that ends the operation.
  logic acc_any_q;
  logic [MAX_IO_W-1:0] acc_bits_q;
  logic [HAMMER_W-1:0] acc_first_q;

  logic cmp_access;
  logic resolve;
  logic total_any;
  logic [MAX_IO_W-1:0] total_bits;
  logic [HAMMER_W-1:0] total_first;
  logic push_req;

  assign cmp_access = in_valid && in_cmp;
  assign resolve = cmp_access && in_tag.op_last;
  assign total_any = acc_any_q || in_fail;
  assign total_bits = acc_bits_q | in_bits;
  assign total_first = acc_any_q ? acc_first_q : in_tag.repeat_idx;
  assign push_req = resolve && total_any && in_capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_any_q   <= 1'b0;
      acc_bits_q  <= '0;
      acc_first_q <= '0;
    end else if (clear || resolve) begin
      acc_any_q   <= 1'b0;
      acc_bits_q  <= '0;
      acc_first_q <= '0;
    end else if (cmp_access) begin
      acc_any_q   <= total_any;
      acc_bits_q  <= total_bits;
      acc_first_q <= total_first;
    end
  end

  // LOCAL FAIL QUEUE
  // Entries hold only the shape's own address and IO bits, and the collar index is a constant.
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned RawAddrW = shape_raw_addr_w(SHAPE);

  typedef struct packed {
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0] op;
    logic [RawAddrW-1:0] addr;
    logic [HAMMER_W-1:0] first_repeat;
    logic [IoW-1:0] fail_bits;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q;
  entry_t head;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  entry_t record;
  logic pop;
  logic full;
  logic push;
  logic drop;

  always_comb begin
    record.elem = in_tag.elem;
    record.op = in_tag.op;
    record.addr = in_tag.addr[RawAddrW-1:0];
    record.first_repeat = total_first;
    record.fail_bits = total_bits[IoW-1:0];
  end

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // A record meeting a pop in the same cycle takes the freed entry.
  assign pop  = fail_valid && fail_ready;
  assign full = int'(count_q) == DEPTH;
  assign push = push_req && (!full || pop);
  assign drop = push_req && full && !pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        entry_q[wr_ptr_q] <= record;
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  assign fail_valid = count_q != '0;
  assign head = entry_q[rd_ptr_q];

  always_comb begin
    fail = '0;
    fail.collar = COLLAR_ID_W'(COLLAR_ID);
    fail.elem = head.elem;
    fail.op = head.op;
    fail.addr = MAX_RAW_ADDR_W'(head.addr);
    fail.first_repeat = head.first_repeat;
    fail.fail_bits = MAX_IO_W'(head.fail_bits);
  end
  assign queue_free   = 8'(DEPTH - int'(count_q));

  // EVENTS
  // The resolve pulse leads the queue_free change by one cycle, so the engine never counts a
  // read both as owed and as a taken entry.
  assign cmp_resolved = resolve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_failed <= 1'b0;
      fail_drop <= 1'b0;
    end else begin
      op_failed <= push_req;
      fail_drop <= drop;
    end
  end

  // Address and failing IOs of the failed operation, for the fail counters
  logic [RawAddrW-1:0] failed_addr_q;
  logic [IoW-1:0] failed_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_addr_q <= '0;
      failed_bits_q <= '0;
    end else if (push_req) begin
      failed_addr_q <= record.addr;
      failed_bits_q <= record.fail_bits;
    end
  end

  assign op_failed_addr = MAX_RAW_ADDR_W'(failed_addr_q);
  assign op_failed_bits = MAX_IO_W'(failed_bits_q);

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  assert property (@(posedge clk) disable iff (!rst_n) push |-> resolve && total_any);
  assert property (@(posedge clk) disable iff (!rst_n) !(push && drop));
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !diag);
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid && !fail_ready |=> fail_valid && $stable(fail));
  // verilog_format: on
  assert property (@(posedge clk) disable iff (!rst_n) in_cmp |-> in_valid);
  assert property (@(posedge clk) disable iff (!rst_n) op_failed |-> op_failed_bits != '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
