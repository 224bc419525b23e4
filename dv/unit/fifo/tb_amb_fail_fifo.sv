// Unit testbench of the failure FIFO and its round-robin arbiter tree.
module tb_amb_fail_fifo;
  import amb_pkg::*;

  parameter int unsigned NUM_COLLARS = 16;
  parameter int unsigned DEPTH = 64;
  parameter int unsigned SEED = 1;

  localparam int unsigned N = NUM_COLLARS;
  localparam int unsigned Leaves = (N <= 4) ? 4 : (N <= 16) ? 16 : 64;
  localparam bit FullTree = (N == 4) || (N == 16) || (N == 64);

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic      [N-1:0] fail_valid;
  logic      [N-1:0] fail_ready;
  amb_fail_t [N-1:0] fail;
  logic      [N-1:0] diag_mask;
  logic      [N-1:0] local_drop;
  logic              fifo_pop;
  logic              fifo_clear;
  amb_fail_t         fifo_head;
  logic              fifo_head_valid;
  logic      [  7:0] fifo_count;
  logic      [ 31:0] fifo_overflow;
  logic              evt_overflow;

  amb_fail_fifo #(
      .NUM_COLLARS(N),
      .DEPTH      (DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .fail           (fail),
      .diag_mask      (diag_mask),
      .local_drop     (local_drop),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .fifo_head      (fifo_head),
      .fifo_head_valid(fifo_head_valid),
      .fifo_count     (fifo_count),
      .fifo_overflow  (fifo_overflow),
      .evt_overflow   (evt_overflow)
  );

  // RECORDS
  // The sequence number sits in the address and the repeat field, and the failing bits carry a
  // pattern of both, so a torn or mixed-up record shows. The collar field is sent wrong on purpose
  // because the FIFO numbers records by the port they came in on.
  function automatic amb_fail_t make_record(input int unsigned collar, input int unsigned seq,
                                            input bit as_sent);
    amb_fail_t r;
    r.collar = as_sent ? COLLAR_ID_W'(~collar) : COLLAR_ID_W'(collar);
    r.elem = ELEM_IDX_W'(seq * 7);
    r.op = OP_IDX_W'(seq * 3);
    r.addr = MAX_RAW_ADDR_W'(seq);
    r.first_repeat = HAMMER_W'(seq >> MAX_RAW_ADDR_W);
    r.fail_bits = MAX_IO_W'({collar[7:0], seq, ~seq, collar, seq * 32'h9E37_79B9});
    return r;
  endfunction

  // TRAFFIC CONTROL
  int unsigned valid_pct;  // chance a source with records raises valid
  int unsigned pop_pct;  // chance of a pop in a cycle
  int unsigned drop_pct;  // chance of a local drop pulse per collar and cycle
  bit sources_on;
  bit clear_now;

  // SCOREBOARD
  int unsigned next_seq[N];  // next record each source sends
  int unsigned last_seq[N];  // last record received, plus one
  int unsigned wait_cycles[N];
  int unsigned max_wait_prod;
  longint unsigned sent_total;
  longint unsigned received_total;
  longint unsigned gap_total;
  longint unsigned local_drops_sent;
  longint unsigned overflow_events;
  int unsigned errors;
  bit lossless;  // a gap in any collar's sequence is an error
  bit clearing;  // a clear may discard diagnostic records
  bit saw_full;
  int unsigned pops_in_row;
  int unsigned max_pops_in_row;
  int unsigned grant_history[$];
  amb_fail_t last_head;
  bit last_head_valid;
  bit last_pop;
  bit last_clear;

  task automatic error(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  // Sources, pops and checks, all at the clock edge on the values of the cycle that ends
  always @(posedge clk) begin
    if (rst_n) begin
      // Head stability
      if (last_head_valid && !last_pop && !last_clear) begin
        if (!fifo_head_valid) error("head lost its valid without a pop");
        else if (fifo_head != last_head) error("head changed without a pop");
      end
      if ((fifo_count != 0) != fifo_head_valid) error("count and head valid disagree");
      if (int'(fifo_count) > DEPTH) error($sformatf("count %0d above depth", fifo_count));
      if (int'(fifo_count) == DEPTH) saw_full = 1'b1;
      if (evt_overflow) overflow_events++;

      // Pops
      if (fifo_pop && fifo_head_valid) begin
        automatic int unsigned c = int'(fifo_head.collar);
        automatic
        int unsigned
        seq = int'(fifo_head.addr) | (int'(fifo_head.first_repeat) << MAX_RAW_ADDR_W);
        received_total++;
        pops_in_row++;
        if (pops_in_row > max_pops_in_row) max_pops_in_row = pops_in_row;
        grant_history.push_back(c);
        if (c >= N) begin
          error($sformatf("record from collar %0d out of range", c));
        end else begin
          if (fifo_head != make_record(c, seq, 1'b0))
            error($sformatf("collar %0d record %0d corrupt", c, seq));
          if (seq < last_seq[c])
            error($sformatf("collar %0d record %0d repeated or out of order", c, seq));
          else if (seq >= next_seq[c]) error($sformatf("collar %0d record %0d never sent", c, seq));
          else begin
            if (seq != last_seq[c]) begin
              if (lossless || (diag_mask[c] && !clearing))
                error($sformatf("collar %0d lost records %0d to %0d", c, last_seq[c], seq - 1));
              gap_total += 64'(seq) - 64'(last_seq[c]);
            end
            last_seq[c] = seq + 1;
          end
        end
      end else begin
        pops_in_row = 0;
      end

      // Handshakes
      for (int c = 0; c < N; c++) begin
        if (fail_valid[c] && fail_ready[c]) begin
          next_seq[c]++;
          sent_total++;
          wait_cycles[c] = 0;
        end else if (fail_valid[c]) begin
          wait_cycles[c]++;
          if (!diag_mask[c] && wait_cycles[c] > max_wait_prod) max_wait_prod = wait_cycles[c];
        end
        if (local_drop[c]) local_drops_sent++;
      end
    end

    last_head = fifo_head;
    last_head_valid = fifo_head_valid && rst_n;
    last_pop = fifo_pop;
    last_clear = fifo_clear;

    // Drive the next cycle; a raised valid holds until taken
    for (int c = 0; c < N; c++) begin
      automatic bit keep = fail_valid[c] && !fail_ready[c] && rst_n;
      automatic bit start = sources_on && ($urandom_range(99) < valid_pct);
      fail_valid[c] <= keep || start;
      fail[c] <= make_record(c, next_seq[c], 1'b1);
      local_drop[c] <= sources_on && ($urandom_range(999) < drop_pct * 10);
    end
    fifo_pop   <= $urandom_range(99) < pop_pct;
    fifo_clear <= clear_now;
  end

  // PHASES
  task automatic settle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Stop the sources, pop everything, then account for records that never arrived
  task automatic drain();
    int unsigned quiet;
    sources_on = 1'b0;
    drop_pct = 0;
    pop_pct = 100;
    quiet = 0;
    while (quiet < 50) begin
      settle(1);
      quiet = (fifo_head_valid || (fail_valid != '0)) ? 0 : quiet + 1;
    end
    for (int c = 0; c < N; c++) begin
      if (next_seq[c] != last_seq[c]) begin
        if (lossless || (diag_mask[c] && !clearing))
          error($sformatf("collar %0d lost its last %0d records", c, next_seq[c] - last_seq[c]));
        gap_total += 64'(next_seq[c]) - 64'(last_seq[c]);
        last_seq[c] = next_seq[c];
      end
    end
  endtask

  task automatic check_fairness();
    int unsigned last_grant[N];
    int unsigned worst;
    bit          seen      [N];
    worst = 0;
    foreach (seen[c]) seen[c] = 1'b0;
    // Skip the start of the window, where the tree fills
    for (int k = 4 * N; k < grant_history.size(); k++) begin
      automatic int unsigned c = grant_history[k];
      if (seen[c] && (k - last_grant[c]) > worst) worst = k - last_grant[c];
      seen[c] = 1'b1;
      last_grant[c] = k;
    end
    foreach (seen[c]) if (!seen[c]) error($sformatf("collar %0d never served under saturation", c));
    if (FullTree && worst != N)
      error($sformatf("saturated round robin gap %0d, expected %0d", worst, N));
    if (worst > Leaves) error($sformatf("saturated round robin gap %0d above %0d", worst, Leaves));
    $display("fairness: worst gap between grants of one collar %0d over %0d grants", worst,
             grant_history.size());
  endtask

  initial begin
    longint unsigned overflow_before;
    longint unsigned gaps_before;
    longint unsigned drops_before;
    int unsigned count_at_clear;
    longint unsigned events_at_clear;

    void'($urandom(SEED));
    fail_valid = '0;
    foreach (fail[c]) fail[c] = '0;
    diag_mask = '0;
    local_drop = '0;
    fifo_pop = 1'b0;
    fifo_clear = 1'b0;
    sources_on = 1'b0;
    clear_now = 1'b0;
    valid_pct = 0;
    pop_pct = 0;
    drop_pct = 0;
    lossless = 1'b1;
    clearing = 1'b0;
    foreach (next_seq[c]) begin
      next_seq[c] = 0;
      last_seq[c] = 0;
      wait_cycles[c] = 0;
    end
    overflow_events = 0;
    rst_n = 1'b0;
    settle(5);
    rst_n = 1'b1;
    settle(5);
    if (fifo_head_valid || fifo_count != 0 || fifo_overflow != 0) error("not empty after reset");
    if (overflow_events != 0) error("overflow event after reset with no record dropped");

    // One record per cycle and round-robin order with every source always ready
    $display("phase: saturation, pop every cycle");
    valid_pct = 100;
    pop_pct = 100;
    sources_on = 1'b1;
    settle(40 * N + 200);
    check_fairness();
    if (max_pops_in_row < 40 * N)
      error($sformatf("longest run of back-to-back pops %0d", max_pops_in_row));
    $display("throughput: %0d back-to-back pops", max_pops_in_row);
    drain();

    // Diagnostic collars under slow, random pops: nothing lost or repeated
    $display("phase: diagnostic, random backpressure");
    diag_mask = '1;
    valid_pct = 40;
    pop_pct = 12;
    saw_full = 1'b0;
    sources_on = 1'b1;
    settle(30000);
    drain();
    if (!saw_full) error("FIFO never filled in the diagnostic phase");
    if (fifo_overflow != 0) error($sformatf("diagnostic phase counted %0d drops", fifo_overflow));
    if (gap_total != 0) error("diagnostic phase lost records");
    $display("diagnostic: %0d records received, FIFO filled %0s", received_total,
             saw_full ? "yes" : "no");

    // Production collars with a full FIFO: records dropped and counted, never held up
    $display("phase: production, slow pops, local drops");
    lossless = 1'b0;
    diag_mask = '0;
    overflow_before = longint'(fifo_overflow);
    gaps_before = gap_total;
    drops_before = local_drops_sent;
    overflow_events = 0;
    max_wait_prod = 0;
    valid_pct = 50;
    pop_pct = 5;
    drop_pct = 1;
    sources_on = 1'b1;
    settle(20000);
    drain();
    if (gap_total == gaps_before) error("production phase dropped nothing");
    if (longint'(fifo_overflow) - overflow_before !=
        (gap_total - gaps_before) + (local_drops_sent - drops_before))
      error($sformatf(
            "overflow count %0d, expected %0d FIFO drops and %0d local drops",
            longint'(fifo_overflow) - overflow_before,
            gap_total - gaps_before,
            local_drops_sent - drops_before
            ));
    if (overflow_events == 0) error("no overflow event");
    if (max_wait_prod > 2 * Leaves)
      error($sformatf("production record waited %0d cycles", max_wait_prod));
    $display("production: %0d FIFO drops, %0d local drops, overflow %0d, longest wait %0d cycles",
             gap_total - gaps_before, local_drops_sent - drops_before, fifo_overflow,
             max_wait_prod);

    // Mixed modes: diagnostic records wait at a full FIFO while production records are dropped
    $display("phase: production and diagnostic mixed");
    for (int c = 0; c < N; c++) diag_mask[c] = c[0];
    overflow_before = longint'(fifo_overflow);
    gaps_before = gap_total;
    drops_before = local_drops_sent;
    valid_pct = 50;
    pop_pct = 8;
    drop_pct = 0;
    sources_on = 1'b1;
    settle(20000);
    sources_on = 1'b0;
    drain();
    if (longint'(fifo_overflow) - overflow_before != gap_total - gaps_before)
      error($sformatf(
            "mixed overflow count %0d, expected %0d",
            longint'(fifo_overflow) - overflow_before,
            gap_total - gaps_before
            ));
    if (N > 1 && gap_total == gaps_before) error("mixed phase dropped nothing");

    // Clear a full FIFO: its entries and the count go, records in flight survive
    $display("phase: clear");
    clearing = 1'b1;
    diag_mask = '1;
    valid_pct = 100;
    pop_pct = 0;
    gaps_before = gap_total;
    sources_on = 1'b1;
    while (int'(fifo_count) != DEPTH) settle(1);
    settle(5);
    @(negedge clk);
    count_at_clear = int'(fifo_count);
    events_at_clear = overflow_events;
    clear_now = 1'b1;
    @(negedge clk);
    clear_now  = 1'b0;
    sources_on = 1'b0;
    @(negedge clk);
    if (fifo_count != 0 || fifo_head_valid || fifo_overflow != 0)
      error($sformatf(
            "after clear: count %0d, head valid %0d, overflow %0d",
            fifo_count,
            fifo_head_valid,
            fifo_overflow
            ));
    drain();
    if (overflow_events != events_at_clear) error("overflow event on a clear that dropped nothing");
    if (gap_total - gaps_before != longint'(count_at_clear))
      error($sformatf(
            "clear discarded %0d records, FIFO held %0d", gap_total - gaps_before, count_at_clear));
    $display("clear: FIFO held %0d, %0d records discarded", count_at_clear,
             gap_total - gaps_before);

    clearing = 1'b0;

    // Saturating overflow count
    $display("phase: overflow saturation");
    gaps_before = gap_total;
    force dut.fifo_overflow = 32'hFFFF_FFFC;
    settle(2);
    release dut.fifo_overflow;
    diag_mask = '0;
    valid_pct = 100;
    pop_pct = 0;
    sources_on = 1'b1;
    settle(DEPTH + 100);
    sources_on = 1'b0;
    drain();
    if (fifo_overflow != 32'hFFFF_FFFF)
      error($sformatf("overflow did not saturate: %h", fifo_overflow));
    $display("saturation: overflow %h after %0d drops from %h", fifo_overflow,
             gap_total - gaps_before, 32'hFFFF_FFFC);

    // Everything sent arrived or was counted
    $display("sent %0d, received %0d, dropped or cleared %0d", sent_total, received_total,
             gap_total);
    if (sent_total != received_total + gap_total)
      error("records neither received nor accounted for");

    if (errors == 0) $display("TEST PASSED tb_amb_fail_fifo N=%0d DEPTH=%0d", N, DEPTH);
    else $display("TEST FAILED tb_amb_fail_fifo N=%0d DEPTH=%0d: %0d errors", N, DEPTH, errors);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("TEST FAILED tb_amb_fail_fifo: timeout");
    $finish;
  end

endmodule
