// Scrub side of the online engine: write-back lanes, demand queue, word choice and window counts.
module amb_scrub
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = with_ecc(
        make_shape(64, 22, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0), ECC_D16
    ),
    localparam int unsigned Lanes = shape_lanes(SHAPE),
    localparam int unsigned AddrW = shape_addr_w(SHAPE)
) (
    input  logic             clk,
    input  logic             rst_n,
    // Control
    input  logic             start,          // enable rise
    input  logic             active,         // enabled in scrub mode
    input  logic             clear,          // engine released with the enable low
    // Engine
    input  logic             choose,         // next word wanted from the next cycle
    input  logic             read_go,        // scrub read reaches the macro
    input  logic             read_ret,       // its data reaches the save register
    input  logic             wb_go,          // write-back reaches the macro
    input  logic [AddrW-1:0] word_addr,
    input  logic [Lanes-1:0] ret_ce,         // lanes the scrub read corrected
    input  logic [Lanes-1:0] ret_ue,
    // Functional writes taken
    input  logic             wr_accept,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Lanes-1:0] wr_lanes,
    // Functional read responses
    input  logic             rsp_corrected,
    input  logic [AddrW-1:0] rsp_addr,
    // Word choice
    output logic             pick_demand,    // next word is the queue head
    output logic [AddrW-1:0] head_addr,      // queue head from the next cycle
    output logic             demand_word,    // word chosen last came from the queue
    // Write-back
    output logic [Lanes-1:0] wb_lanes,
    output logic             wb_pending,
    output logic             wb_next,        // write-back pending in the next cycle
    output logic             wb_done,        // write-back slot closes this cycle
    output logic             word_end,       // word scrub ends this cycle
    // Window counts
    output logic [     15:0] writebacks,
    output logic [     15:0] demands,
    output logic [     15:0] drops
);

  localparam int unsigned Entries = 4;
  localparam bit Whole = SHAPE.whole_word;

  // WRITE-BACK LANES
  // Lanes written by functional writes to the word, from the scrub read's cycle on, leave the
  // write-back. A whole-word shape writes back only an untouched word with a corrected lane and
  // no uncorrectable one.
  logic [Lanes-1:0] written_q;
  logic [Lanes-1:0] written_d;
  logic [Lanes-1:0] wr_hit_lanes;
  logic [Lanes-1:0] wb_q;
  logic [Lanes-1:0] wb_d;
  logic [Lanes-1:0] wb_ret;
  logic [Lanes-1:0] wb_left;
  logic reading_q;
  logic scrubbing;

  assign wr_hit_lanes = (wr_accept && (wr_addr == word_addr)) ? wr_lanes : '0;
  assign written_d = (read_go ? '0 : written_q) | wr_hit_lanes;

  if (Whole) begin : g_whole
    assign wb_ret = ((ret_ce != '0) && (ret_ue == '0) && (written_d == '0)) ? '1 : '0;
  end else begin : g_lanes
    assign wb_ret = ret_ce & ~written_d;
  end

  assign wb_left = wb_q & ~wr_hit_lanes;

  always_comb begin
    if (read_ret) wb_d = wb_ret;
    else if (wb_go) wb_d = '0;
    else wb_d = wb_left;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      wb_q <= '0;
      reading_q <= 1'b0;
    end else begin
      written_q <= written_d;
      wb_q <= wb_d;
      if (read_go) reading_q <= 1'b1;
      else if (read_ret) reading_q <= 1'b0;
    end
  end

  assign wb_lanes = wb_q;
  assign wb_pending = wb_q != '0;
  assign wb_next = wb_d != '0;
  assign wb_done = wb_go || (wb_left == '0);
  assign word_end = (read_ret && (wb_ret == '0)) || (wb_pending && wb_done);

  // The word is being scrubbed from its read through the end of its scrub.
  assign scrubbing = read_go || reading_q || wb_pending;

  // DEMAND QUEUE
  // Entry 0 is the head and valid entries are contiguous from it. A corrected read response
  // is compared with every entry and the word being scrubbed at once.
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_live;  // valid_q with a start or clear applied
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0][AddrW-1:0] addr_q;
  logic [Entries-1:0][AddrW-1:0] addr_d;
  logic [Entries-1:0] match;
  logic take;
  logic duplicate;
  logic ignore;
  logic insert;
  logic drop;
  logic pop;
  logic demand_q;

  // A start or clear empties the queue in its own cycle, so a response in that cycle meets
  // an empty queue.
  assign valid_live = (start || clear) ? '0 : valid_q;

  for (genvar e = 0; e < Entries; e++) begin : g_match
    assign match[e] = valid_live[e] && (addr_q[e] == rsp_addr);
  end

  assign take = active && rsp_corrected;
  assign duplicate = (match != '0) || (scrubbing && (rsp_addr == word_addr));
  assign ignore = take && duplicate;
  assign insert = take && !duplicate && !valid_live[Entries-1];
  assign drop = take && !duplicate && valid_live[Entries-1];
  assign pop = read_go && demand_q;

  always_comb begin
    logic [Entries-1:0] valid;
    logic [Entries:0] below;  // entry below is valid, or the head
    logic [Entries-1:0][AddrW-1:0] addr;
    valid = valid_live;
    addr  = addr_q;
    if (pop) begin
      valid = valid >> 1;
      for (int e = 0; e < Entries - 1; e++) addr[e] = addr[e+1];
    end
    below = {valid, 1'b1};
    for (int e = 0; e < Entries; e++) begin
      if (insert && !valid[e] && below[e]) begin
        valid[e] = 1'b1;
        addr[e]  = rsp_addr;
      end
    end
    valid_d = valid;
    addr_d  = addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      addr_q  <= '0;
    end else begin
      valid_q <= valid_d;
      addr_q  <= addr_d;
    end
  end

  // WORD CHOICE
  // A demand word is taken only after a patrol word, or as the first word, so demand and patrol
  // words alternate while both are pending. The choice sees the queue as it will stand in the
  // next cycle. No scrub read goes in a choice cycle, so the head there is found without the pop
  // and without the read's own compare, which keeps the functional request out of the path.
  logic head_kept;
  logic head_new;

  assign head_kept = valid_live[0];
  assign head_new = take && (match == '0) && !((reading_q || wb_pending) && (rsp_addr == word_addr));
  assign pick_demand = (head_kept || head_new) && !(demand_q && !start);
  assign head_addr = head_kept ? addr_q[0] : rsp_addr;
  assign demand_word = demand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) demand_q <= 1'b0;
    else if (clear) demand_q <= 1'b0;
    else if (choose) demand_q <= pick_demand;
    else if (start) demand_q <= 1'b0;
  end

  // COUNTS
  logic [15:0] writebacks_q;
  logic [15:0] demands_q;
  logic [15:0] drops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writebacks_q <= '0;
      demands_q <= '0;
      drops_q <= '0;
    end else if (start) begin
      writebacks_q <= '0;
      demands_q <= '0;
      drops_q <= '0;
    end else begin
      if (wb_go && (writebacks_q != '1)) writebacks_q <= writebacks_q + 16'd1;
      if (word_end && demand_q && (demands_q != '1)) demands_q <= demands_q + 16'd1;
      if (drop && (drops_q != '1)) drops_q <= drops_q + 16'd1;
    end
  end

  assign writebacks = writebacks_q;
  assign demands = demands_q;
  assign drops = drops_q;

  // ASSERTIONS
  // Lane flags of the last scrub read, kept for the checks below only
  logic [Lanes-1:0] ret_ce_q;
  logic [Lanes-1:0] ret_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_ce_q <= '0;
      ret_ue_q <= '0;
    end else if (read_ret) begin
      ret_ce_q <= ret_ce;
      ret_ue_q <= ret_ue;
    end
  end

  function automatic logic queue_unique(input logic [Entries-1:0] valid,
                                        input logic [Entries-1:0][AddrW-1:0] addr);
    logic unique_addr;
    unique_addr = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      for (int j = i + 1; j < Entries; j++) begin
        if (valid[i] && valid[j] && (addr[i] == addr[j])) unique_addr = 1'b0;
      end
    end
    return unique_addr;
  endfunction

  // Each property is a single expression, so the formal wrapper can reuse it as it stands.
  // Checked at the clock edge, so a random state before the first reset is never judged.
  always @(posedge clk) begin
    if (rst_n) begin
      // Write-back lanes: corrected by the scrub read and not written since
      assert (Whole || ((wb_q & ~ret_ce_q) == '0));
      assert ((wb_q & written_q) == '0);
      // Whole word: all lanes, only with a corrected lane, no uncorrectable lane and no write
      // since the read
      assert (!Whole || (wb_q == '0) ||
              ((wb_q == '1) && (ret_ce_q != '0) && (ret_ue_q == '0) && (written_q == '0)));
      assert (!(Whole && wb_go && ((ret_ue_q != '0) || (written_q != '0))));
      // A write-back only while one is pending, and never with the read in flight
      assert (!(wb_go && !wb_pending));
      assert (!(reading_q && wb_pending));
      // Queue: no address twice, entries contiguous from the head, one outcome per response
      assert (queue_unique(valid_q, addr_q));
      assert ((valid_q & (valid_q >> 1)) == (valid_q >> 1));
      assert ($onehot0({ignore, insert, drop}));
      assert (!(pop && !valid_q[0]));
      assert (!(pop && (addr_q[0] != word_addr)));
      // The choice's own head is the queue's next head
      assert (!(choose && read_go));
      assert (!choose || ((head_kept || head_new) == valid_d[0]));
      assert (!(choose && valid_d[0] && (head_addr != addr_d[0])));
    end
  end

  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) (wb_q & written_q) == '0);
  if (Whole) begin : g_whole_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_go |-> (ret_ce_q != '0) && (ret_ue_q == '0) && (written_q == '0) && (wb_q == '1));
  end else begin : g_lane_assert
    assert property (@(posedge clk) disable iff (!rst_n) (wb_q & ~ret_ce_q) == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n) wb_go |-> wb_pending);
  assert property (@(posedge clk) disable iff (!rst_n) queue_unique(valid_q, addr_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_q & (valid_q >> 1)) == (valid_q >> 1));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ignore, insert, drop}));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid_q[0] && (addr_q[0] == word_addr));
  assert property (@(posedge clk) disable iff (!rst_n) insert |=> valid_q != '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
