// Pipelined read-data comparator: capture, XOR with partial OR, then the final reduction.
module amb_compare
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Read return from the port
    input  logic                         in_valid,
    input  amb_test_rd_t                 in_rd,
    input  logic                         in_raw,
    input  logic                         in_capture,
    // Result, three cycles later
    output logic                         out_valid,
    output logic                         out_cmp,
    output logic                         out_fail,
    output logic          [MAX_IO_W-1:0] out_bits,
    output amb_test_tag_t                out_tag,
    output logic                         out_capture
);

  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned GroupW = 16;
  localparam int unsigned Groups = (IoW + GroupW - 1) / GroupW;

  // Control that travels with each read
  typedef struct packed {
    logic valid;
    logic cmp;
    logic raw;
    logic capture;
    amb_test_tag_t tag;
  } ctl_t;

  ctl_t ctl_in;
  ctl_t ctl_q1;
  ctl_t ctl_q2;
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t ctl_q3;  // the mode flag ends at the XOR stage
  /* verilator lint_on UNUSEDSIGNAL */

  logic [IoW-1:0] rd_q1;
  logic [IoW-1:0] exp_q1;
  logic [IoW-1:0] mask;
  logic [IoW-1:0] diff;
  logic [Groups-1:0] group_fail;
  logic [IoW-1:0] diff_q2;
  logic [Groups-1:0] group_q2;
  logic [IoW-1:0] diff_q3;
  logic fail_q3;

  assign ctl_in.valid = in_valid;
  assign ctl_in.cmp = in_valid && in_rd.cmp;
  assign ctl_in.raw = in_raw;
  assign ctl_in.capture = in_capture;
  assign ctl_in.tag = in_rd.tag;

  // STAGE 1 CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q1 <= '0;
      rd_q1  <= '0;
      exp_q1 <= '0;
    end else begin
      ctl_q1 <= ctl_in;
      rd_q1  <= in_rd.rd_data[IoW-1:0];
      exp_q1 <= in_rd.exp_data[IoW-1:0];
    end
  end

  // STAGE 2 XOR AND PARTIAL OR
  // Repaired mode sees only the data bits, so the spare IOs are masked there.
  assign mask = ctl_q1.raw ? '1 : IoW'({DataW{1'b1}});
  assign diff = (rd_q1 ^ exp_q1) & mask & {IoW{ctl_q1.cmp}};

  always_comb begin
    group_fail = '0;
    for (int i = 0; i < IoW; i++) group_fail[i/GroupW] |= diff[i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q2   <= '0;
      diff_q2  <= '0;
      group_q2 <= '0;
    end else begin
      ctl_q2   <= ctl_q1;
      diff_q2  <= diff;
      group_q2 <= group_fail;
    end
  end

  // STAGE 3 REDUCTION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q3  <= '0;
      diff_q3 <= '0;
      fail_q3 <= 1'b0;
    end else begin
      ctl_q3  <= ctl_q2;
      diff_q3 <= diff_q2;
      fail_q3 <= |group_q2;
    end
  end

  assign out_valid = ctl_q3.valid;
  assign out_cmp = ctl_q3.cmp;
  assign out_fail = fail_q3;
  assign out_bits = MAX_IO_W'(diff_q3);
  assign out_tag = ctl_q3.tag;
  assign out_capture = ctl_q3.capture;

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) out_fail |-> out_cmp && (out_bits != '0));
  assert property (@(posedge clk) disable iff (!rst_n) out_cmp |-> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_cmp && !out_fail |-> out_bits == '0);
  if (IoW < MAX_IO_W) begin : g_upper_assert
    assert property (@(posedge clk) disable iff (!rst_n) out_bits[MAX_IO_W-1:IoW] == '0);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
