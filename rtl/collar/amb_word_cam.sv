// Spare-word CAM: repaired word addresses with their data held in flops.
module amb_word_cam
  import amb_pkg::*;
#(
    parameter  amb_shape_t  SHAPE   = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter  int unsigned LOOKUPS = 1,
    localparam int unsigned Entries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1,
    localparam int unsigned DataW   = int'(SHAPE.data_bits)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Entries, registered outside
    input  logic [Entries-1:0]                      entry_valid,
    input  logic [Entries-1:0][MAX_WORD_ADDR_W-1:0] entry_addr,
    // Lookups, one per source address
    input  logic [LOOKUPS-1:0][MAX_WORD_ADDR_W-1:0] look_addr,
    output logic [LOOKUPS-1:0]                      look_hit,
    output logic [LOOKUPS-1:0][        Entries-1:0] look_entry,
    // Read of one entry picked from the lookups, or none
    input  logic [Entries-1:0]                      rd_entry,
    output logic [  DataW-1:0]                      rd_data,
    // Masked write of one entry picked from the lookups, or none
    input  logic                                    wr_en,
    input  logic [Entries-1:0]                      wr_entry,
    input  logic [  DataW-1:0]                      wr_data,
    input  logic [  DataW-1:0]                      wr_mask
);

  localparam int unsigned SpareWords = int'(SHAPE.spare_words);

  if (SpareWords == 0) begin : g_none
    // Without spare words nothing hits, and the inputs have no load.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = ^{clk, rst_n, entry_valid, entry_addr, look_addr, rd_entry, wr_en, wr_entry,
                      wr_data, wr_mask};
    /* verilator lint_on UNUSEDSIGNAL */
    assign look_hit = '0;
    assign look_entry = '0;
    assign rd_data = '0;

  end else begin : g_cam
    logic [Entries-1:0][DataW-1:0] word_q;

    // MATCH
    // Every lookup compares its own address with all entries in parallel. Entries should hold
    // distinct words. Should two match, the lowest one is picked.
    for (genvar k = 0; k < LOOKUPS; k++) begin : g_lookup
      logic [Entries-1:0] equal;

      for (genvar j = 0; j < Entries; j++) begin : g_match
        assign equal[j] = entry_valid[j] && (entry_addr[j] == look_addr[k]);
      end

      assign look_hit[k]   = |equal;
      assign look_entry[k] = equal & (~equal + Entries'(1));  // lowest set bit
    end

    // READ
    always_comb begin
      rd_data = '0;
      for (int j = 0; j < Entries; j++) begin
        if (rd_entry[j]) rd_data = word_q[j];
      end
    end

    // WORD STORE
    // A read in the same cycle still sees the old word.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
      end else begin
        for (int j = 0; j < Entries; j++) begin
          if (wr_en && wr_entry[j]) word_q[j] <= (word_q[j] & ~wr_mask) | (wr_data & wr_mask);
        end
      end
    end

    // ASSERTIONS
    // The reset also disables the assertions, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    for (genvar k = 0; k < LOOKUPS; k++) begin : g_look_assert
      a_look_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(look_entry[k]));
      a_look_hit :
      assert property (@(posedge clk) disable iff (!rst_n) look_hit[k] == |look_entry[k]);
    end
    a_rd_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_entry));
    a_wr_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_entry));
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
