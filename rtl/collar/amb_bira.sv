// Built-in redundancy analysis of one collar: the scheme is fixed by the shape.
module amb_bira
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             fail_valid,
    input  logic        [MAX_RAW_ADDR_W-1:0] fail_addr,
    input  logic        [      MAX_IO_W-1:0] fail_bits,
    input  logic                             analyse,
    output logic                             busy,
    output logic                             result_valid,
    output logic                             repairable,
    output logic                             overflow,
    output amb_repair_t                      result
);

  localparam int unsigned AddrW = shape_addr_w(SHAPE);
  localparam int unsigned Words = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1;
  localparam int unsigned WordIdxW = (Words > 1) ? clog2u(Words) : 1;
  localparam int unsigned WordCountW = clog2u(Words + 1);

  if (SHAPE.bira == BIRA_ESP || SHAPE.bira == BIRA_RM) begin : g_rowcol

    amb_bira_rowcol #(
        .SHAPE(SHAPE)
    ) u_rowcol (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .fail_valid  (fail_valid),
        .fail_addr   (fail_addr),
        .fail_bits   (fail_bits),
        .analyse     (analyse),
        .busy        (busy),
        .result_valid(result_valid),
        .repairable  (repairable),
        .overflow    (overflow),
        .result      (result)
    );

  end else if (SHAPE.bira == BIRA_WORD) begin : g_word

    // WORD ENTRIES
    // Distinct failing words take entries in first-fail order. A word is compared against the
    // entries in the same cycle that appends it, so back-to-back fails need no forwarding.
    logic in_valid_q;
    logic [AddrW-1:0] in_addr_q;
    logic [Words-1:0] word_valid_q;
    logic [Words-1:0][AddrW-1:0] word_q;
    logic [WordCountW-1:0] count_q;
    logic overflow_q;
    logic pending_q;
    logic result_valid_q;
    logic word_hit;
    logic append;

    /* verilator lint_off UNUSEDSIGNAL */
    // A WORD collar has no spare rows and no spare IOs, so only the word address counts.
    logic [MAX_RAW_ADDR_W-1:0] unused_addr;
    logic [MAX_IO_W-1:0] unused_bits;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_addr = fail_addr;
    assign unused_bits = fail_bits;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid_q <= 1'b0;
        in_addr_q  <= '0;
      end else begin
        in_valid_q <= fail_valid;
        if (fail_valid) in_addr_q <= fail_addr[AddrW-1:0];
      end
    end

    always_comb begin
      word_hit = 1'b0;
      for (int k = 0; k < Words; k++) word_hit |= word_valid_q[k] && (word_q[k] == in_addr_q);
    end

    assign append = in_valid_q && !word_hit && (int'(count_q) < int'(SHAPE.spare_words));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_valid_q <= '0;
        word_q <= '0;
        count_q <= '0;
        overflow_q <= 1'b0;
      end else if (clear) begin
        word_valid_q <= '0;
        count_q <= '0;
        overflow_q <= 1'b0;
      end else if (in_valid_q && !word_hit) begin
        if (append) begin
          word_valid_q[WordIdxW'(count_q)] <= 1'b1;
          word_q[WordIdxW'(count_q)] <= in_addr_q;
          count_q <= count_q + 1'b1;
        end else begin
          overflow_q <= 1'b1;
        end
      end
    end

    // RESULT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
        result_valid_q <= 1'b0;
      end else if (clear) begin
        pending_q <= 1'b0;
        result_valid_q <= 1'b0;
      end else if (pending_q && !in_valid_q) begin
        pending_q <= 1'b0;
        result_valid_q <= 1'b1;
      end else if (analyse && !result_valid_q) begin
        pending_q <= 1'b1;
      end
    end

    assign busy = analyse || pending_q || in_valid_q;
    assign result_valid = result_valid_q;
    assign repairable = result_valid_q && !overflow_q;
    assign overflow = result_valid_q && overflow_q;

    always_comb begin
      result = '0;
      if (result_valid_q && !overflow_q) begin
        for (int k = 0; k < Words; k++) begin
          result.word_valid[k] = word_valid_q[k];
          result.word[k] = MAX_WORD_ADDR_W'(word_q[k]);
        end
      end
    end

    // ASSERTIONS
    /* verilator lint_off SYNCASYNCNET */
    a_word_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= int'(SHAPE.spare_words));
    a_word_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        fail_valid |-> int'(fail_addr) < int'(SHAPE.words));
    a_word_fail_before_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        fail_valid |-> clear || !(pending_q || result_valid_q));
    /* verilator lint_on SYNCASYNCNET */

  end else begin : g_none

    // NO SPARES
    // Any fail makes the collar not repairable.
    logic fail_seen_q;
    logic result_valid_q;

    /* verilator lint_off UNUSEDSIGNAL */
    // Without spares the place of a fail does not matter.
    logic [MAX_RAW_ADDR_W-1:0] unused_addr;
    logic [MAX_IO_W-1:0] unused_bits;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_addr = fail_addr;
    assign unused_bits = fail_bits;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fail_seen_q <= 1'b0;
        result_valid_q <= 1'b0;
      end else if (clear) begin
        fail_seen_q <= fail_valid;
        result_valid_q <= 1'b0;
      end else begin
        if (fail_valid) fail_seen_q <= 1'b1;
        if (analyse) result_valid_q <= 1'b1;
      end
    end

    assign busy = analyse;
    assign result_valid = result_valid_q;
    assign repairable = result_valid_q && !fail_seen_q;
    assign overflow = 1'b0;
    assign result = '0;

    // ASSERTIONS
    /* verilator lint_off SYNCASYNCNET */
    a_none_fail_before_result :
    assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> clear || !result_valid_q);
    /* verilator lint_on SYNCASYNCNET */

  end

endmodule
