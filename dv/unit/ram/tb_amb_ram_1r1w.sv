// Unit testbench comparing the RAM wrapper's macro mapping with its behavioural array.
module tb_amb_ram_1r1w;

  parameter int unsigned WIDTH = 195;
  parameter int unsigned DEPTH = 64;
  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned AddrW = $clog2(DEPTH);

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DEVICES UNDER TEST
  // Both wrappers see the same traffic. One maps onto the macro models and one keeps its array in
  // flops, and both are checked against the array of this bench.
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic             macro_rd_valid;
  logic [WIDTH-1:0] macro_rd_data;
  logic             flop_rd_valid;
  logic [WIDTH-1:0] flop_rd_data;

  amb_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut_macro (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_valid(macro_rd_valid),
      .rd_data (macro_rd_data)
  );

  amb_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .ALLOW_MACROS(1'b0)
  ) dut_flops (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_valid(flop_rd_valid),
      .rd_data (flop_rd_data)
  );

  // REFERENCE ARRAY
  logic [WIDTH-1:0] expected[DEPTH];
  bit written[DEPTH];
  bit pending;  // a read was issued at the last edge
  bit pending_known;  // its word had been written before
  logic [WIDTH-1:0] pending_data;
  int unsigned errors;
  int unsigned checks;
  int unsigned collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom());
    return word;
  endfunction

  // Outputs of the last edge, sampled on the falling edge
  task automatic check_outputs();
    if (macro_rd_valid !== pending || flop_rd_valid !== pending) begin
      $display("ERROR %0t: rd_valid macro %b flops %b, expected %b", $time, macro_rd_valid,
               flop_rd_valid, pending);
      errors++;
    end
    if (pending && pending_known) begin
      checks++;
      if (macro_rd_data !== pending_data) begin
        $display("ERROR %0t: macro read %h, expected %h", $time, macro_rd_data, pending_data);
        errors++;
      end
      if (flop_rd_data !== pending_data) begin
        $display("ERROR %0t: flop read %h, expected %h", $time, flop_rd_data, pending_data);
        errors++;
      end
    end
  endtask

  // Drives one cycle of traffic and records what its read must return
  task automatic drive(input int unsigned write_pct, input int unsigned read_pct,
                       input int unsigned same_pct);
    wr_en = ($urandom_range(99) < write_pct);
    wr_addr = AddrW'($urandom_range(DEPTH - 1));
    wr_data = random_word();
    rd_en = ($urandom_range(99) < read_pct);
    rd_addr = ($urandom_range(99) < same_pct) ? wr_addr : AddrW'($urandom_range(DEPTH - 1));
    pending = rd_en;
    pending_known = rd_en && written[rd_addr];
    pending_data = expected[rd_addr];
    if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) collisions++;
    if (wr_en) begin
      expected[wr_addr] = wr_data;
      written[wr_addr]  = 1'b1;
    end
  endtask

  task automatic idle();
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    pending = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    if (!dut_macro.UseMacros || dut_flops.UseMacros) begin
      $display("TEST FAILED tb_amb_ram_1r1w %0dx%0d: the macro branch is not selected", DEPTH,
               WIDTH);
      $finish;
    end
    errors = 0;
    checks = 0;
    collisions = 0;
    rst_n = 1'b0;
    idle();
    wr_addr = '0;
    wr_data = '0;
    rd_addr = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic, with a quarter of the reads on the word written in the same cycle
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
      if (cycle == CYCLES / 2) begin
        // Core reset in mid-traffic clears the read valid and keeps the contents
        idle();
        rst_n = 1'b0;
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
        @(negedge clk);
        check_outputs();
      end
      drive(cycle < CYCLES / 4 ? 90 : 50, 70, 25);
    end
    @(negedge clk);
    check_outputs();
    idle();
    @(negedge clk);
    check_outputs();

    if (checks < CYCLES / 4 || collisions < CYCLES / 100) begin
      $display("ERROR too little checked: %0d reads, %0d same-cycle collisions", checks,
               collisions);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_amb_ram_1r1w %0dx%0d: %0d reads checked, %0d collisions", DEPTH,
               WIDTH, checks, collisions);
    end else begin
      $display("TEST FAILED tb_amb_ram_1r1w %0dx%0d: %0d errors", DEPTH, WIDTH, errors);
    end
    $finish;
  end

endmodule
