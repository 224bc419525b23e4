// Spare-word CAM: repaired word addresses with their data held in flops.
module amb_word_cam
  import amb_pkg::*;
#(
    parameter  amb_shape_t  SHAPE   = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    localparam int unsigned Entries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1,
    localparam int unsigned DataW   = int'(SHAPE.data_bits)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Entries, registered outside
    input  logic [        Entries-1:0]                      entry_valid,
    input  logic [        Entries-1:0][MAX_WORD_ADDR_W-1:0] entry_addr,
    // Read lookup
    input  logic                                            rd_lookup,
    input  logic [MAX_WORD_ADDR_W-1:0]                      rd_addr,
    output logic                                            rd_hit,
    output logic [          DataW-1:0]                      rd_data,
    // Write lookup
    input  logic                                            wr_lookup,
    input  logic                                            wr_en,
    input  logic [MAX_WORD_ADDR_W-1:0]                      wr_addr,
    input  logic [          DataW-1:0]                      wr_data,
    input  logic [          DataW-1:0]                      wr_mask,
    output logic                                            wr_hit
);

  localparam int unsigned SpareWords = int'(SHAPE.spare_words);

  if (SpareWords == 0) begin : g_none
    // Without spare words nothing hits, and the inputs have no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{clk, rst_n, entry_valid, entry_addr, rd_lookup, rd_addr, wr_lookup, wr_en,
                      wr_addr, wr_data, wr_mask};
    /* verilator lint_on UNUSEDSIGNAL */
    assign rd_hit = 1'b0;
    assign rd_data = '0;
    assign wr_hit = 1'b0;

  end else begin : g_cam
    logic [Entries-1:0] rd_match;
    logic [Entries-1:0] wr_match;
    logic [Entries-1:0][DataW-1:0] word_q;

    // MATCH
    // Entries should hold distinct words. Should two match, the lowest one serves both ports.
    logic [Entries-1:0] rd_equal;
    logic [Entries-1:0] wr_equal;

    for (genvar j = 0; j < Entries; j++) begin : g_match
      assign rd_equal[j] = entry_valid[j] && (entry_addr[j] == rd_addr);
      assign wr_equal[j] = entry_valid[j] && (entry_addr[j] == wr_addr);
    end

    always_comb begin
      rd_match = '0;
      wr_match = '0;
      for (int j = Entries - 1; j >= 0; j--) begin
        if (rd_equal[j]) rd_match = Entries'(1) << j;
        if (wr_equal[j]) wr_match = Entries'(1) << j;
      end
      if (!rd_lookup) rd_match = '0;
      if (!(wr_lookup && wr_en)) wr_match = '0;
    end

    assign rd_hit = |rd_match;
    assign wr_hit = |wr_match;

    // READ
    always_comb begin
      rd_data = '0;
      for (int j = 0; j < Entries; j++) begin
        if (rd_match[j]) rd_data = word_q[j];
      end
    end

    // WORD STORE
    // Masked write of the matching entry. A read in the same cycle still sees the old word.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
      end else begin
        for (int j = 0; j < Entries; j++) begin
          if (wr_match[j]) word_q[j] <= (word_q[j] & ~wr_mask) | (wr_data & wr_mask);
        end
      end
    end

    // ASSERTIONS
    // The reset also disables the assertions, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    a_rd_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_match));
    a_wr_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_match));
    a_wr_hit_writes :
    assert property (@(posedge clk) disable iff (!rst_n) wr_hit |-> wr_en && wr_lookup);
    a_rd_hit_looks_up :
    assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> rd_lookup);
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
