// Random simulation of scrub mode on a two-lane ECC collar port, running the proved properties as concurrent SVA.
module tb_amb_scrub_sva;
  import amb_pkg::*;
  import amb_scrub_code_pkg::*;

  parameter int unsigned LATENCY = 1;
  parameter bit DUAL = 1'b0;
  parameter bit WHOLE = 1'b0;
  parameter int unsigned SEED = 1;
  parameter int unsigned EPISODES = 40;

  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneD = LANE_D;
  localparam int unsigned LaneN = LANE_N;
  localparam int unsigned StoredW = Lanes * LaneN;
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
  logic [15:0] scrub_writes;
  logic [15:0] scrub_demands;
  logic [15:0] scrub_drops;
  logic [AddrW-1:0] track_addr;
  logic [Lanes*LaneD-1:0] init_data;
  logic [StoredW-1:0] init_error;
  logic [Lanes-1:0] init_bad;
  logic [StoredW-1:0] upset;
  logic [StoredW-1:0] init_code;
  logic [StoredW-1:0] lane_error;
  logic [Lanes-1:0] lane_bad;
  logic port_open;

  amb_online_shell #(
      .LATENCY(LATENCY),
      .DUAL   (DUAL),
      .ECC    (1'b1),
      .LANES  (Lanes),
      .WHOLE  (WHOLE)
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
      .scrub_writes (scrub_writes),
      .scrub_demands(scrub_demands),
      .scrub_drops  (scrub_drops)
  );

  amb_scrub_check #(
      .LATENCY(LATENCY),
      .WHOLE  (WHOLE)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .func_req   (func_req),
      .func_rsp   (func_rsp),
      .mem_req    (mem_req),
      .mem_rd_data(mem_rsp.rd_data[StoredW-1:0]),
      .demands    (scrub_demands),
      .track_addr (track_addr),
      .stored     (memory[track_addr]),
      .init_data  (init_data),
      .init_error (init_error),
      .init_bad   (init_bad),
      .upset      (upset),
      .init_code  (init_code),
      .lane_error (lane_error),
      .lane_bad   (lane_bad),
      .port_open  (port_open)
  );

  // MACRO
  // Reads of the word written in the same cycle return the old word. A read misreads one bit of
  // a lane now and then, never on a lane that is uncorrectable as stored. A stored bit of a lane
  // of the tracked word that has no error is upset now and then, as the checker is told, so that
  // its scrubs keep finding lanes to correct.
  logic [StoredW-1:0] memory[Words];
  logic [LATENCY-1:0][StoredW-1:0] rd_data_q;
  logic [StoredW-1:0] wr_mask;
  int unsigned misread_pct;
  int unsigned upset_pct;

  assign wr_mask = WHOLE ? '1 : mem_req.wr_mask[StoredW-1:0];

  function automatic logic [StoredW-1:0] misread(input logic [StoredW-1:0] word);
    logic [StoredW-1:0] value;
    value = word;
    for (int l = 0; l < int'(Lanes); l++) begin
      if (!lane_ue(word[l*LaneN+:LaneN]) && $urandom_range(99) < misread_pct) begin
        value[l*LaneN+$urandom_range(LaneN-1)] ^= 1'b1;
      end
    end
    return value;
  endfunction

  always @(negedge clk) begin
    int unsigned lane;
    upset = '0;
    lane  = $urandom_range(Lanes - 1);
    if (rst_n && $urandom_range(
            99
        ) < upset_pct && !lane_bad[lane] && lane_error[lane*LaneN+:LaneN] == '0) begin
      upset[lane*LaneN+$urandom_range(LaneN-1)] = 1'b1;
    end
  end

  always @(posedge clk) begin
    logic [StoredW-1:0] word;
    rd_data_q[0] <= misread(memory[mem_req.rd_addr[AddrW-1:0]]);
    for (int s = 1; s < int'(LATENCY); s++) rd_data_q[s] <= rd_data_q[s-1];
    if (mem_req.wr_en) begin
      word = memory[mem_req.wr_addr[AddrW-1:0]];
      word = (word & ~wr_mask) | (mem_req.wr_data[StoredW-1:0] & wr_mask);
      if (mem_req.wr_addr[AddrW-1:0] == track_addr) word ^= upset;
      memory[mem_req.wr_addr[AddrW-1:0]] <= word;
    end
    if (!(mem_req.wr_en && mem_req.wr_addr[AddrW-1:0] == track_addr)) begin
      memory[track_addr] <= memory[track_addr] ^ upset;
    end
  end

  always_comb begin
    mem_rsp = '0;
    mem_rsp.rd_data[StoredW-1:0] = rd_data_q[LATENCY-1];
  end

  // TRAFFIC
  int unsigned busy_pct;

  amb_online_traffic #(
      .DUAL       (DUAL),
      .LANES      (1'b1),
      .WRITE_SHARE(3)
  ) u_traffic (
      .clk       (clk),
      .rst_n     (rst_n),
      .busy_pct  (busy_pct),
      .track_addr(track_addr),
      .func_rsp  (func_rsp),
      .func_req  (func_req)
  );

  // COVERAGE
  int unsigned writebacks;
  int unsigned partial;
  int unsigned dropped;
  int unsigned refused;
  int unsigned waits;
  int unsigned demands;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_check.eng_wr_tracked) writebacks++;
      if (u_check.eng_wr_tracked && u_check.allow_q != '1) partial++;
      if (u_check.wb_dropped) dropped++;
      if (u_check.wb_refused_ue) refused++;
      if (func_req.rd_valid && func_rsp.rd_ready && u_check.rd_wait_q == 2'd2) waits++;
      if (func_req.wr_valid && func_rsp.wr_ready && u_check.wr_wait_q == 2'd2) waits++;
    end
  end

  // SEQUENCE
  initial begin
    logic [StoredW-1:0] word;
    void'($urandom(SEED));
    writebacks = 0;
    partial = 0;
    dropped = 0;
    refused = 0;
    waits = 0;
    demands = 0;
    for (int unsigned episode = 0; episode < EPISODES; episode++) begin
      rst_n = 1'b0;
      online = '0;
      online.enable = 1'b1;
      online.scrub = 1'b1;
      online.rate = 16'($urandom_range(3));
      online.steal_threshold = 8'($urandom_range(4));
      track_addr = AddrW'($urandom_range(3));
      busy_pct = $urandom_range(60, 100);
      misread_pct = $urandom_range(0, 5);
      upset_pct = $urandom_range(5, 20);
      // Codewords, some lanes with one or two stored bits inverted
      for (int a = 0; a < int'(Words); a++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          int unsigned first;
          int unsigned second;
          logic [LaneD-1:0] data;
          logic [LaneN-1:0] error;
          data   = LaneD'($urandom());
          error  = '0;
          first  = $urandom_range(LaneN - 1);
          second = (first + $urandom_range(1, LaneN - 1)) % LaneN;
          if ($urandom_range(99) < 30) error[first] = 1'b1;
          if (error[first] && $urandom_range(99) < 30) error[second] = 1'b1;
          word[l*LaneN+:LaneN] = encode(data) ^ error;
          if (a == int'(track_addr)) begin
            init_data[l*LaneD+:LaneD] = data;
            init_error[l*LaneN+:LaneN] = error;
            init_bad[l] = error[first] && error[second];
          end
        end
        memory[a] = word;
      end
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      // Controls change between clock edges, so that no flop and assertion see them differently
      for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
        @(negedge clk);
        if ($urandom_range(999) < 3) online.enable = !online.enable;
      end
      // Stop and let the last scrub end
      online.enable = 1'b0;
      busy_pct = 0;
      repeat (40) @(negedge clk);
      demands += scrub_demands;
    end
    if (writebacks < EPISODES || dropped == 0 || waits == 0 || demands == 0 ||
        (!WHOLE && partial == 0) || (WHOLE && refused == 0)) begin
      $display(
          "TEST FAILED tb_amb_scrub_sva: too little covered, write-backs %0d, partial %0d, dropped %0d, refused %0d, demand scrubs %0d, two-cycle waits %0d",
          writebacks, partial, dropped, refused, demands, waits);
    end else begin
      $display(
          "TEST PASSED tb_amb_scrub_sva LATENCY=%0d DUAL=%0d WHOLE=%0d: write-backs %0d, partial %0d, dropped %0d, refused %0d, demand scrubs %0d, two-cycle waits %0d",
          LATENCY, DUAL, WHOLE, writebacks, partial, dropped, refused, demands, waits);
    end
    $finish;
  end

endmodule
