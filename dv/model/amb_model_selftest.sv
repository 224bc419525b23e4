// Self-test of the reference model classes, the SRAM model and the fuse model.
module amb_model_selftest;
  import amb_pkg::*;
  import amb_model_pkg::*;

  localparam amb_shape_t SMALL = make_shape(256, 16, PORT_SP, 4, 2, 2, 2, 0, BIRA_ESP, 0);
  localparam amb_shape_t TWO_PORT = make_shape(64, 8, PORT_1R1W, 1, 1, 0, 0, 0, BIRA_NONE, 0);

  int errors = 0;

  task automatic check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("FAIL: %s", text);
    end
  endtask

  // SRAM AND FUSE MODELS
  logic clk = 0;
  logic rst_n = 0;
  amb_mem_req_t req;
  amb_mem_rsp_t rsp;
  amb_mem_req_t req2;
  amb_mem_rsp_t rsp2;
  logic fuse_req_valid = 0;
  logic fuse_req_ready;
  logic fuse_req_write = 0;
  logic [9:0] fuse_req_addr = 0;
  logic [31:0] fuse_req_wdata = 0;
  logic fuse_rsp_valid;
  logic [31:0] fuse_rsp_rdata;

  always #1 clk = !clk;

  amb_sram_model #(
      .SHAPE(SMALL),
      .SPARE(1'b0),
      .COLLAR(3)
  ) main_model (
      .clk(clk),
      .req(req),
      .rsp(rsp)
  );

  amb_sram_model #(
      .SHAPE(TWO_PORT),
      .SPARE(1'b0),
      .COLLAR(4)
  ) two_port_model (
      .clk(clk),
      .req(req2),
      .rsp(rsp2)
  );

  amb_fuse_model fuse (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(fuse_req_valid),
      .req_ready(fuse_req_ready),
      .req_write(fuse_req_write),
      .req_addr(fuse_req_addr),
      .req_wdata(fuse_req_wdata),
      .rsp_valid(fuse_rsp_valid),
      .rsp_rdata(fuse_rsp_rdata)
  );

  task automatic test_sram_model();
    amb_fault_array array = sram_get(3, 1'b0);
    check(array != null && array.words == 256, "SRAM model registered");
    if (array == null) return;
    // Write then read with latency 2
    @(negedge clk);
    req = '0;
    req.wr_en = 1'b1;
    req.wr_addr = 16'd9;
    req.wr_data = 'h1234_5;
    req.wr_mask = 'hF_FFFF;
    @(negedge clk);
    req = '0;
    req.rd_en = 1'b1;
    req.rd_addr = 16'd9;
    @(negedge clk);
    req = '0;
    check(rsp.rd_data[17:0] != 18'h1_2345, "no data one cycle after a latency-2 read");
    @(negedge clk);
    check(rsp.rd_data[17:0] == 18'h1_2345, $sformatf("read data after two cycles %0h",
                                                     rsp.rd_data));
    // Per-bit mask
    req.wr_en = 1'b1;
    req.wr_addr = 16'd9;
    req.wr_data = '0;
    req.wr_mask = 'hF;
    @(negedge clk);
    req = '0;
    check(array.peek(9) == 'h1234_0, "per-bit write mask");
    // A stuck bit injected through the registry
    begin
      amb_fault_stuck fault;
      fault = new(9, 16, 1'b0);
      array.inject(fault);
    end
    req.rd_en = 1'b1;
    req.rd_addr = 16'd9;
    @(negedge clk);
    req = '0;
    @(negedge clk);
    check(rsp.rd_data[17:0] == 18'h0_2340, "injected fault seen at the port");
    // 1R1W reads the old word when it writes the same word in one cycle
    req2 = '0;
    req2.wr_en = 1'b1;
    req2.wr_addr = 16'd5;
    req2.wr_data = 'hA5;
    req2.wr_mask = 'hFF;
    @(negedge clk);
    req2.wr_data = 'h5A;
    req2.rd_en = 1'b1;
    req2.rd_addr = 16'd5;
    @(negedge clk);
    req2 = '0;
    check(rsp2.rd_data[7:0] == 8'hA5, "1R1W read before write, latency 1");
  endtask

  task automatic fuse_access(bit write, int unsigned addr, logic [31:0] wdata,
                             output logic [31:0] rdata);
    @(negedge clk);
    fuse_req_valid = 1'b1;
    fuse_req_write = write;
    fuse_req_addr = 10'(addr);
    fuse_req_wdata = wdata;
    do @(posedge clk); while (!fuse_req_ready);
    @(negedge clk);
    fuse_req_valid = 1'b0;
    while (!fuse_rsp_valid) @(negedge clk);
    rdata = fuse_rsp_rdata;
  endtask

  task automatic test_fuse_model();
    logic [31:0] value;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fuse_access(1'b0, 17, 0, value);
    check(value == 0, "fuse blank");
    fuse_access(1'b1, 17, 32'h0000_00F0, value);
    fuse_access(1'b1, 17, 32'h0000_0F0F, value);
    fuse_access(1'b0, 17, 0, value);
    check(value == 32'h0000_0FFF, "programming only sets bits");
    // Bits that fail to program stay 0 at the port, the backdoor still sets them
    fuse.program_fault(18, 32'h0000_0081);
    fuse_access(1'b1, 18, 32'h0000_00FF, value);
    fuse_access(1'b0, 18, 0, value);
    check(value == 32'h0000_007E, $sformatf("programming fault: word reads 0x%08h", value));
    fuse.burn(18, 32'h0000_0001);
    fuse.clear_program_faults();
    fuse_access(1'b1, 18, 32'h0000_0080, value);
    fuse_access(1'b0, 18, 0, value);
    check(value == 32'h0000_00FF, $sformatf("after the faults cleared: word reads 0x%08h", value));
  endtask

  initial begin
    amb_model_check model_check;
    req = '0;
    req2 = '0;
    model_check = new();
    errors += model_check.run_all();
    begin
      int count_errors;
      count_errors = amb_count_model::self_check();
      check(count_errors == 0, $sformatf("fail counter model: %0d hand-worked words wrong",
                                         count_errors));
    end
    test_sram_model();
    test_fuse_model();
    if (errors == 0) $display("PASS amb_model_selftest");
    else $display("FAIL amb_model_selftest: %0d errors", errors);
    $finish;
  end

endmodule
