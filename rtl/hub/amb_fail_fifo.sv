// Failure FIFO fed by a registered round-robin arbiter tree over every collar's fail stream.
module amb_fail_fifo
  import amb_pkg::*;
#(
    parameter int unsigned NUM_COLLARS = 16,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Collar fail streams
    input  logic      [NUM_COLLARS-1:0] fail_valid,
    output logic      [NUM_COLLARS-1:0] fail_ready,
    input  amb_fail_t [NUM_COLLARS-1:0] fail,
    input  logic      [NUM_COLLARS-1:0] diag_mask,
    input  logic      [NUM_COLLARS-1:0] local_drop,
    // Register side
    input  logic                        fifo_pop,
    input  logic                        fifo_clear,
    output amb_fail_t                   fifo_head,
    output logic                        fifo_head_valid,
    output logic      [            7:0] fifo_count,
    output logic      [           31:0] fifo_overflow,
    output logic                        evt_overflow
);

  // The tree has radix 4, so every level is one register stage on a four-way choice.
  localparam int unsigned Levels = (NUM_COLLARS <= 4) ? 1 : (NUM_COLLARS <= 16) ? 2 : 3;
  localparam int unsigned Leaves = 4 ** Levels;
  localparam int unsigned Nodes = (Leaves - 1) / 3;
  localparam int unsigned Links = Nodes + Leaves;
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned DropW = $clog2(NUM_COLLARS + 2);

  typedef struct packed {
    logic diag;  // collar was in diagnostic mode when the record entered
    amb_fail_t record;
  } entry_t;

  // ARBITER TREE
  // Link 0 is the root output, node n drives link n from links 4n+1 to 4n+4,
  // and links from Nodes upwards are the collar inputs.
  logic   [Links-1:0] link_valid;
  logic   [Links-1:0] link_ready;
  entry_t [Links-1:0] link_data;

  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < NUM_COLLARS) begin : g_collar
      always_comb begin
        link_data[Nodes+leaf] = '{diag: diag_mask[leaf], record: fail[leaf]};
        link_data[Nodes+leaf].record.collar = COLLAR_ID_W'(leaf);
      end
      assign link_valid[Nodes+leaf] = fail_valid[leaf];
      assign fail_ready[leaf] = link_ready[Nodes+leaf];
    end else begin : g_padding
      assign link_valid[Nodes+leaf] = 1'b0;
      assign link_data[Nodes+leaf]  = '0;
    end
  end

  for (genvar node = 0; node < Nodes; node++) begin : g_node
    localparam int unsigned First = 4 * node + 1;

    logic   [3:0] request;
    logic   [3:0] grant;
    logic   [1:0] last;
    logic         merged_valid;
    logic         merged_ready;
    entry_t       merged_data;

    assign request = link_valid[First+:4];

    // Round robin: the input after the last granted one comes first. The candidate index is kept
    // unsigned, because a size cast of an int sum stays signed and indexes out of range in Yosys.
    always_comb begin
      logic [1:0] candidate;
      grant = '0;
      for (int unsigned step = 1; step <= 4; step++) begin
        candidate = last + 2'(step);
        if (grant == '0 && request[candidate]) grant[candidate] = 1'b1;
      end
    end

    always_comb begin
      merged_data = '0;
      for (int k = 0; k < 4; k++) begin
        if (grant[k]) merged_data = link_data[First+k];
      end
    end

    assign merged_valid = |request;
    assign link_ready[First+:4] = grant & {4{merged_ready}};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last <= 2'd3;
      end else if (merged_valid && merged_ready) begin
        for (int k = 0; k < 4; k++) begin
          if (grant[k]) last <= 2'(k);
        end
      end
    end

    amb_skid #(
        .data_t(entry_t)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (merged_valid),
        .in_ready (merged_ready),
        .in_data  (merged_data),
        .out_valid(link_valid[node]),
        .out_ready(link_ready[node]),
        .out_data (link_data[node])
    );

    // Arbiter assertions
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
    a_grant_when_requested :
    assert property (@(posedge clk) disable iff (!rst_n) merged_valid |-> grant != '0);
  end

  // ROOT ACCEPT OR DROP
  // The FIFO holds ram_count words in the RAM, a word on its way out of the RAM, and up to two
  // in the head and spill registers. A full FIFO stalls diagnostic records and drops the rest.
  logic      [CountW-1:0] ram_count;
  logic      [       1:0] out_count;  // head and spill registers in use
  logic      [CountW-1:0] total_count;
  logic                   pop_taken;
  logic                   full;
  logic                   root_take;
  logic                   root_store;
  logic                   root_drop;
  logic                   ram_read;
  logic                   ram_rd_valid;
  logic                   bypass;
  logic      [  PtrW-1:0] wr_ptr;
  logic      [  PtrW-1:0] rd_ptr;
  amb_fail_t              ram_rd_data;
  logic                   head_valid;
  logic                   spill_valid;
  amb_fail_t              head;
  amb_fail_t              spill;

  assign total_count = ram_count + CountW'(out_count) + CountW'(ram_rd_valid);
  assign pop_taken = fifo_pop && head_valid && !fifo_clear;
  assign full = (total_count - CountW'(pop_taken)) >= CountW'(DEPTH);

  assign link_ready[0] = !fifo_clear && (!full || !link_data[0].diag);
  assign root_take = link_valid[0] && link_ready[0];
  assign root_store = root_take && !full;
  assign root_drop = root_take && full;

  // OUTPUT REGISTERS
  // A RAM read is issued only when the head and spill registers will have room for its word,
  // and a record skips the RAM while the RAM holds nothing.
  logic [1:0] kept_count;  // head and spill after this cycle's pop, plus the word arriving
  assign kept_count = out_count - 2'(pop_taken) + 2'(ram_rd_valid);
  assign ram_read = (ram_count != '0) && (kept_count < 2'd2) && !fifo_clear;
  assign bypass = root_store && (ram_count == '0) && (kept_count < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spill_valid <= 1'b0;
    end else if (fifo_clear) begin
      head_valid  <= 1'b0;
      spill_valid <= 1'b0;
    end else begin
      head_valid  <= (kept_count + 2'(bypass)) != 2'd0;
      spill_valid <= (kept_count + 2'(bypass)) == 2'd2;
    end
  end

  // Words enter in age order: spill, then the RAM word, then the bypassed record.
  always_ff @(posedge clk) begin
    if (!head_valid || pop_taken) begin
      if (spill_valid) begin
        head <= spill;
        if (ram_rd_valid) spill <= ram_rd_data;
        else if (bypass) spill <= link_data[0].record;
      end else if (ram_rd_valid) begin
        head <= ram_rd_data;
        if (bypass) spill <= link_data[0].record;
      end else if (bypass) begin
        head <= link_data[0].record;
      end
    end else if (!spill_valid) begin
      if (ram_rd_valid) spill <= ram_rd_data;
      else if (bypass) spill <= link_data[0].record;
    end
  end

  assign out_count = 2'(head_valid) + 2'(spill_valid);
  assign fifo_head = head;
  assign fifo_head_valid = head_valid;
  assign fifo_count = 8'(total_count);

  // RAM POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
    end else if (fifo_clear) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
    end else begin
      if (root_store && !bypass) wr_ptr <= wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      ram_count <= ram_count + CountW'(root_store && !bypass) - CountW'(ram_read);
    end
  end

  amb_ram_1r1w #(
      .WIDTH($bits(amb_fail_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (root_store && !bypass),
      .wr_addr (wr_ptr),
      .wr_data (link_data[0].record),
      .rd_en   (ram_read),
      .rd_addr (rd_ptr),
      .rd_valid(ram_rd_valid),
      .rd_data (ram_rd_data)
  );

  // OVERFLOW COUNT
  // Drops are registered, summed and then added, so the 64-input count spans two stages.
  logic [NUM_COLLARS-1:0] local_drop_q;
  logic                   root_drop_q;
  logic [      DropW-1:0] drop_sum;
  logic [           32:0] overflow_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_drop_q <= '0;
      root_drop_q  <= 1'b0;
      drop_sum     <= '0;
      evt_overflow <= 1'b0;
    end else if (fifo_clear) begin
      local_drop_q <= '0;
      root_drop_q  <= 1'b0;
      drop_sum     <= '0;
      evt_overflow <= 1'b0;
    end else begin
      local_drop_q <= local_drop;
      root_drop_q  <= root_drop;
      drop_sum     <= DropW'($countones(local_drop_q)) + DropW'(root_drop_q);
      evt_overflow <= (local_drop_q != '0) || root_drop_q;
    end
  end

  assign overflow_next = 33'(fifo_overflow) + 33'(drop_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_overflow <= '0;
    end else if (fifo_clear) begin
      fifo_overflow <= '0;
    end else if (overflow_next[32]) begin
      fifo_overflow <= '1;
    end else begin
      fifo_overflow <= overflow_next[31:0];
    end
  end

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 4 && DEPTH <= 128 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "amb_fail_fifo: depth must be a power of two from 4 to 128");
    assert (NUM_COLLARS >= 1 && NUM_COLLARS <= MAX_COLLARS)
    else $fatal(1, "amb_fail_fifo: collar count out of range");
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) total_count <= CountW'(DEPTH));
  a_no_ram_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    root_store && !bypass |-> ram_count < CountW'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != '0);
  a_head_when_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (total_count != '0) == head_valid);
  a_spill_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> head_valid);
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !fifo_pop && !fifo_clear |=> head_valid);
  a_head_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !fifo_pop |=> $stable(head));
  a_diag_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) root_drop |-> !link_data[0].diag);
  a_overflow_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_clear |=> fifo_overflow >= $past(
      fifo_overflow
  ));

endmodule
