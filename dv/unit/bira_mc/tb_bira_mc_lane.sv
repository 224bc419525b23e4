// Plays fault maps from a file into one amb_bira as March C- fail streams and records every result.
module tb_bira_mc_lane
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(512, 64, PORT_SP, 4, 1, 1, 1, 0, BIRA_ESP, 0),
    parameter string NAME = "lane",
    parameter int unsigned SEED = 1,
    parameter int unsigned WATCHDOG = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished
);

  // DUT
  // The clock stops once the lane is done, so finished lanes cost no simulation time.
  logic dut_clk;
  logic clear;
  logic fail_valid;
  logic [MAX_RAW_ADDR_W-1:0] fail_addr;
  logic [MAX_IO_W-1:0] fail_bits;
  logic analyse;
  logic busy;
  logic result_valid;
  logic repairable;
  logic overflow;
  amb_repair_t result;

  amb_bira #(
      .SHAPE(SHAPE)
  ) u_bira (
      .clk         (dut_clk),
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

  assign dut_clk = clk && !finished;

  // MAP STORE
  logic [MAX_RAW_ADDR_W-1:0] addr_list[$];
  logic [MAX_IO_W-1:0] bits0_list[$];
  logic [MAX_IO_W-1:0] bits1_list[$];
  int unsigned gap_state;

  // Idle cycles after a fail: mostly none, so rows meet back to back
  function automatic int unsigned next_gap();
    gap_state ^= gap_state << 13;
    gap_state ^= gap_state >> 17;
    gap_state ^= gap_state << 5;
    case (gap_state % 16)
      12, 13:  return 1;
      14, 15:  return 2 + (gap_state / 16) % 3;
      default: return 0;
    endcase
  endfunction

  task automatic idle();
    @(posedge clk);
    clear <= 1'b0;
    fail_valid <= 1'b0;
    analyse <= 1'b0;
  endtask

  // March C- reads: up r0, up r1, down r0, down r1, up r0
  task automatic play_map(output int unsigned fails);
    bit polarity[5] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    bit down[5] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
    int unsigned count;
    int unsigned gap;
    logic [MAX_IO_W-1:0] bits;
    fails = 0;
    count = addr_list.size();
    for (int element = 0; element < 5; element++) begin
      for (int unsigned step = 0; step < count; step++) begin
        int unsigned index = down[element] ? count - 1 - step : step;
        bits = polarity[element] ? bits1_list[index] : bits0_list[index];
        if (bits == '0) continue;
        @(posedge clk);
        fail_valid <= 1'b1;
        fail_addr  <= addr_list[index];
        fail_bits  <= bits;
        fails++;
        gap = next_gap();
        for (int unsigned k = 0; k < gap; k++) idle();
      end
    end
    idle();
  endtask

  // RUN
  initial begin
    string dir;
    string tag;
    string kind;
    int map_file;
    int result_file;
    int code;
    int unsigned index;
    int unsigned addresses;
    int unsigned fails;
    int unsigned cycles;
    int unsigned busy_cycles;
    int unsigned flags;
    longint start;
    logic [MAX_RAW_ADDR_W-1:0] address;
    logic [MAX_IO_W-1:0] bits0;
    logic [MAX_IO_W-1:0] bits1;

    finished = 1'b0;
    clear = 1'b0;
    fail_valid = 1'b0;
    fail_addr = '0;
    fail_bits = '0;
    analyse = 1'b0;
    gap_state = SEED;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    map_file = $fopen({dir, "/maps_", NAME, ".txt"}, "r");
    result_file = $fopen({dir, "/results_", NAME, ".txt"}, "w");
    if (map_file == 0 || result_file == 0) begin
      $display("%s: ERROR cannot open the map or result file in %s", NAME, dir);
      finished = 1'b1;
    end else begin
      @(posedge clk iff rst_n);
      forever begin
        code = $fscanf(map_file, "%s", tag);
        if (code != 1 || tag != "M") break;
        code = $fscanf(map_file, "%d %s %d", index, kind, addresses);
        addr_list.delete();
        bits0_list.delete();
        bits1_list.delete();
        for (int unsigned k = 0; k < addresses; k++) begin
          code = $fscanf(map_file, "%s %h %h %h", tag, address, bits0, bits1);
          addr_list.push_back(address);
          bits0_list.push_back(bits0);
          bits1_list.push_back(bits1);
        end

        // Clear drops the last result
        flags = 0;
        @(posedge clk);
        start = $time;
        clear <= 1'b1;
        idle();
        @(negedge clk);
        if (result_valid) flags |= 1;

        play_map(fails);

        // Analyse, then time the allocation
        @(posedge clk);
        analyse <= 1'b1;
        idle();
        cycles = 1;
        busy_cycles = 0;
        @(negedge clk);
        while (!result_valid && cycles < WATCHDOG) begin
          if (!busy && busy_cycles == 0) begin
            busy_cycles = cycles;
            flags |= 4;
          end
          @(negedge clk);
          cycles++;
        end
        if (!result_valid) flags |= 2;
        $fdisplay(
            result_file,
            "R %0d %0d %0d %0d %0d %0d %0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            index, repairable, overflow, cycles, flags, fails, start, result.row_valid,
            result.row[0], result.row[1], result.row[2], result.row[3], result.col_valid,
            result.col[0], result.col[1], result.col[2], result.col[3], result.word_valid,
            result.word[0], result.word[1], result.word[2], result.word[3], result.word[4],
            result.word[5], result.word[6], result.word[7]);
      end
      $fclose(map_file);
      $fclose(result_file);
      finished = 1'b1;
    end
  end

endmodule
