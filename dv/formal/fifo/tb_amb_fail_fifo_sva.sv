// Random simulation of the failure FIFO under its checker, running the proved properties as concurrent SVA.
module tb_amb_fail_fifo_sva;
  import amb_pkg::*;

  parameter int unsigned NUM_COLLARS = 3;
  parameter int unsigned DEPTH = 4;
  parameter int unsigned SEED = 1;
  parameter int unsigned EPISODES = 400;

  localparam int unsigned N = NUM_COLLARS;
  localparam int unsigned IdW = (N > 1) ? $clog2(N) : 1;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DESIGN AND CHECKER
  logic      [  N-1:0] fail_valid;
  logic      [  N-1:0] fail_ready;
  amb_fail_t [  N-1:0] fail;
  logic      [  N-1:0] diag_mask;
  logic      [  N-1:0] local_drop;
  logic                fifo_pop;
  logic                fifo_clear;
  amb_fail_t           fifo_head;
  logic                fifo_head_valid;
  logic      [    7:0] fifo_count;
  logic      [   31:0] fifo_overflow;
  logic                evt_overflow;
  logic      [IdW-1:0] track_collar;
  amb_fail_t           track_record;
  logic                track_taken;
  logic                track_popped;
  logic                track_diag;
  logic                track_missed;
  logic                track_cleared;
  logic                count_valid;
  logic                balance_checked;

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

  amb_fail_fifo_check #(
      .NUM_COLLARS(N),
      .DEPTH      (DEPTH)
  ) u_check (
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
      .track_collar   (track_collar),
      .track_record   (track_record),
      .track_taken    (track_taken),
      .track_popped   (track_popped),
      .track_diag     (track_diag),
      .track_missed   (track_missed),
      .track_cleared  (track_cleared),
      .count_valid    (count_valid),
      .balance_checked(balance_checked)
  );

  // STIMULUS
  // The same rules as the formal harness: a collar holds its record until taken, and only the
  // tracked collar sends the tagged record, once.
  int unsigned valid_pct;
  int unsigned pop_pct;
  int unsigned drop_pct;
  int unsigned clear_per_mille;
  int unsigned stall_left;
  int unsigned track_at;  // cycle of the episode from which the tracked record is offered
  int unsigned cycle;
  bit track_sent;

  function automatic amb_fail_t random_record();
    amb_fail_t record;
    logic [$bits(amb_fail_t)-1:0] bits;
    for (int i = 0; i < $bits(amb_fail_t); i++) bits[i] = 1'($urandom());
    record = bits;
    record.fail_bits[0] = 1'b0;
    return record;
  endfunction

  // Handshakes are sampled on the rising edge, where the FIFO takes them.
  logic [N-1:0] taken;

  always @(posedge clk) taken <= fail_valid & fail_ready;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int c = 0; c < int'(N); c++) begin
        if (!fail_valid[c] || taken[c]) begin
          fail_valid[c] <= 1'b0;
          if (c == int'(track_collar) && !track_sent && cycle >= track_at) begin
            fail_valid[c] <= 1'b1;
            fail[c] <= track_record;
            track_sent <= 1'b1;
          end else if ($urandom_range(99) < valid_pct) begin
            fail_valid[c] <= 1'b1;
            fail[c] <= random_record();
          end
        end
        local_drop[c] <= ($urandom_range(99) < drop_pct);
      end
      if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        fifo_pop   <= 1'b0;
      end else begin
        fifo_pop <= ($urandom_range(99) < pop_pct);
        if (pop_pct < 100 && $urandom_range(99) < 4) stall_left <= $urandom_range(30);
      end
      fifo_clear <= ($urandom_range(999) < clear_per_mille);
      if ($urandom_range(99) < 2) diag_mask <= N'($urandom());
    end
  end

  // COVERAGE
  int unsigned popped_count;
  int unsigned diag_stalled_count;
  int unsigned dropped_count;
  int unsigned balance_count;
  int unsigned overflow_count;

  always @(posedge clk) begin
    if (rst_n && balance_checked) balance_count++;
    if (rst_n && evt_overflow) overflow_count++;
  end

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    popped_count = 0;
    diag_stalled_count = 0;
    dropped_count = 0;
    balance_count = 0;
    overflow_count = 0;
    for (int unsigned episode = 0; episode < EPISODES; episode++) begin
      rst_n = 1'b0;
      fail_valid = '0;
      fail = '0;
      local_drop = '0;
      fifo_pop = 1'b0;
      fifo_clear = 1'b0;
      diag_mask = N'($urandom());
      if (episode % 4 == 0) diag_mask = '1;
      track_collar = IdW'($urandom_range(N - 1));
      track_record = random_record();
      track_record.fail_bits[0] = 1'b1;
      valid_pct = $urandom_range(10, 90);
      pop_pct = $urandom_range(30, 100);
      drop_pct = $urandom_range(3);
      clear_per_mille = (episode % 2 == 0) ? 0 : 10;
      stall_left = 0;
      track_at = $urandom_range(40);
      track_sent = 1'b0;
      cycle = 0;
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      repeat (200) @(posedge clk);
      // Drain with pops every cycle, so the tracked record must come out
      stall_left = 0;
      pop_pct = 100;
      valid_pct = 0;
      drop_pct = 0;
      clear_per_mille = 0;
      repeat (60) @(posedge clk);
      if (track_popped) popped_count++;
      if (track_popped && track_diag && track_missed) diag_stalled_count++;
      if (track_taken && !track_popped && !track_cleared) dropped_count++;
      if (track_taken && !track_popped && !track_cleared && track_diag) begin
        $display("ERROR episode %0d: diagnostic record neither popped nor cleared", episode);
        $display("TEST FAILED tb_amb_fail_fifo_sva");
        $finish;
      end
    end
    if (popped_count < EPISODES / 4 || diag_stalled_count < EPISODES / 20
        || dropped_count == 0 || balance_count < EPISODES * 5 || overflow_count == 0) begin
      $display(
          "TEST FAILED tb_amb_fail_fifo_sva: too little covered, popped %0d, diagnostic after stall %0d, dropped %0d, balance checks %0d, overflow events %0d",
          popped_count, diag_stalled_count, dropped_count, balance_count, overflow_count);
    end else begin
      $display(
          "TEST PASSED tb_amb_fail_fifo_sva N=%0d DEPTH=%0d: popped %0d, diagnostic after stall %0d, dropped %0d, balance checks %0d",
          N, DEPTH, popped_count, diag_stalled_count, dropped_count, balance_count);
    end
    $finish;
  end

endmodule
