// Random simulation of the online transparent test on one collar port, running the proved properties as concurrent SVA.
module tb_amb_online_sva;
  import amb_pkg::*;

  parameter int unsigned LATENCY = 1;
  parameter bit DUAL = 1'b0;
  parameter int unsigned SEED = 1;
  parameter int unsigned EPISODES = 60;

  localparam int unsigned DataW = 16;
  localparam int unsigned AddrW = 6;
  localparam int unsigned Words = 64;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DESIGN AND CHECKER
  amb_online_ctl_t online;
  amb_func_req_t func_req;
  amb_func_rsp_t func_rsp;
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  logic online_busy;
  logic online_err;
  logic [AddrW-1:0] track_addr;
  logic port_open;

  amb_online_shell #(
      .LATENCY(LATENCY),
      .DUAL   (DUAL)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .online       (online),
      .func_req     (func_req),
      .func_rsp     (func_rsp),
      .mem_req      (mem_req),
      .mem_rsp      (mem_rsp),
      .online_busy  (online_busy),
      .online_err   (online_err),
      .scrub_writes (),
      .scrub_demands(),
      .scrub_drops  ()
  );

  amb_online_check #(
      .LATENCY(LATENCY)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .func_req   (func_req),
      .func_rsp   (func_rsp),
      .online_busy(online_busy),
      .track_addr (track_addr),
      .stored     (memory[track_addr]),
      .port_open  (port_open)
  );

  // MACRO
  // A read of the word written in the same cycle returns the old word.
  logic [DataW-1:0] memory[Words];
  logic [LATENCY-1:0][DataW-1:0] rd_data_q;
  logic [DataW-1:0] wr_mask;

  assign wr_mask = mem_req.wr_mask[DataW-1:0];

  always @(posedge clk) begin
    rd_data_q[0] <= memory[mem_req.rd_addr[AddrW-1:0]];
    for (int s = 1; s < int'(LATENCY); s++) rd_data_q[s] <= rd_data_q[s-1];
    if (mem_req.wr_en) begin
      memory[mem_req.wr_addr[AddrW-1:0]] <= (memory[mem_req.wr_addr[AddrW-1:0]] & ~wr_mask)
          | (mem_req.wr_data[DataW-1:0] & wr_mask);
    end
  end

  always_comb begin
    mem_rsp = '0;
    mem_rsp.rd_data[DataW-1:0] = rd_data_q[LATENCY-1];
  end

  // TRAFFIC
  int unsigned busy_pct;

  amb_online_traffic #(
      .DUAL(DUAL)
  ) u_traffic (
      .clk       (clk),
      .rst_n     (rst_n),
      .busy_pct  (busy_pct),
      .track_addr(track_addr),
      .func_rsp  (func_rsp),
      .func_req  (func_req)
  );

  // COVERAGE
  int unsigned held_reads;
  int unsigned held_writes;
  int unsigned waits;
  int unsigned word_tests;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_check.exp_tracked_q[LATENCY-1] && online_busy && memory[track_addr] != u_check.golden) begin
        held_reads++;
      end
      if (u_check.wr_tracked && online_busy && memory[track_addr] != u_check.golden) held_writes++;
      if (func_req.rd_valid && func_rsp.rd_ready && u_check.rd_wait_q == 2'd2) waits++;
      if (mem_req.wr_en && online_busy && mem_req.wr_addr[AddrW-1:0] == track_addr
          && !(func_req.wr_valid && func_rsp.wr_ready)) begin
        word_tests++;
      end
    end
  end

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    held_reads = 0;
    held_writes = 0;
    waits = 0;
    word_tests = 0;
    for (int unsigned episode = 0; episode < EPISODES; episode++) begin
      rst_n = 1'b0;
      online = '0;
      online.enable = 1'b1;
      online.rate = 16'($urandom_range(3));
      online.steal_threshold = 8'($urandom_range(4));
      track_addr = AddrW'($urandom_range(3));
      busy_pct = $urandom_range(60, 95);
      for (int a = 0; a < int'(Words); a++) memory[a] = DataW'($urandom());
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      // Controls change between clock edges, so that no flop and assertion see them differently
      for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
        @(negedge clk);
        if ($urandom_range(999) < 3) online.enable = !online.enable;
      end
      // Stop the test and wait for the held word to be restored
      online.enable = 1'b0;
      busy_pct = 0;
      repeat (40) @(negedge clk);
    end
    if (held_reads < EPISODES || held_writes < EPISODES || waits == 0 || word_tests < EPISODES) begin
      $display(
          "TEST FAILED tb_amb_online_sva: too little covered, held reads %0d, held writes %0d, two-cycle waits %0d, word tests %0d",
          held_reads, held_writes, waits, word_tests);
    end else begin
      $display(
          "TEST PASSED tb_amb_online_sva LATENCY=%0d DUAL=%0d: held reads %0d, held writes %0d, two-cycle waits %0d",
          LATENCY, DUAL, held_reads, held_writes, waits);
    end
    $finish;
  end

endmodule
