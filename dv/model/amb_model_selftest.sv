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


  // ECC MODEL
  // Code properties per lane width, the record rules on a hand-worked sequence, and a transient
  // cell through the SRAM model
  task automatic test_ecc_model();
    amb_ecc_e widths[4] = '{ECC_D16, ECC_D32, ECC_D64, ECC_D128};
    amb_shape_t two_lanes = with_ecc(make_shape(64, 144, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
                                     ECC_D64);
    amb_ecc_report report = new(two_lanes, 0);
    amb_ecc_read_t r;
    amb_word_t stored;
    amb_word_t flip;
    foreach (widths[k]) begin
      string text;
      int unsigned failures = amb_ecc_code::self_check(widths[k], text);
      check(failures == 0, $sformatf("ECC %s: %0d decodes wrong:%s", widths[k].name(), failures,
                                     text));
    end
    // Codeword of 0 is 0, and a single data bit stores its table column
    check(amb_ecc_code::encode(two_lanes, '0) == '0, "codeword of data 0");
    stored = amb_ecc_code::encode(two_lanes, 144'h1 << 64);
    check(stored[72+64+:8] == 8'h07 && stored[71:0] == '0, $sformatf(
          "data bit 0 of lane 1 stores %0h", stored));

    // Lane 1 uncorrectable and lane 0 corrected: both flags, the UE lane reported
    stored = amb_ecc_code::encode(two_lanes, {16'h0, 64'hDEAD_BEEF_0123_4567, 64'h89AB_CDEF_7654_3210});
    stored[3] = !stored[3];
    stored[72+5] = !stored[72+5];
    stored[72+70] = !stored[72+70];
    r = amb_ecc_code::decode(two_lanes, stored);
    check(r.corrected && r.uncorrectable && r.lane == 1 && r.data[63:0] == 64'h89AB_CDEF_7654_3210,
          "two lanes: CE in lane 0 and UE in lane 1");

    // Records: fill, CE overflow, UE overwrites with overflow kept, UE overflow; threshold 2
    report.threshold = 2;
    check(!report.error_read(0, 0, 5, 0, 7), "first CE below the threshold");
    check(report.error_read(0, 0, 6, 0, 8), "second CE reaches threshold 2");
    check(report.live[0].valid && !report.live[0].ue && report.live[0].addr == 5 &&
          report.live[0].overflow, "CE record kept with overflow");
    void'(report.error_read(0, 1, 9, 1, 3));
    check(report.live[0].ue && report.live[0].addr == 9 && report.live[0].overflow,
          "UE overwrites a CE record, overflow kept");
    void'(report.error_read(0, 1, 10, 0, 4));
    check(report.live[0].addr == 9 && report.live_ue[0] == 2 && report.live_ce[0] == 2,
          "second UE leaves the record");
    report.capture();
    check(report.rec_word(0) == 32'hE001_0003 && report.addr_word(0) == 9 &&
          report.count_word(0) == 32'h0002_0002 && !report.live[0].valid,
          $sformatf("snapshot 0x%08h 0x%08h", report.rec_word(0), report.count_word(0)));
    void'(report.error_read(0, 1, 11, 0, 4));
    check(!report.live[0].overflow && report.live[0].ue, "a UE fills an empty record");

    // Injection: a write of another lane keeps it armed, the armed lane takes it once
    report.inject_write(1, 2'b11, 4, 4);
    check(report.take(1) == '0 && report.armed, "write of lane 0 leaves lane 1 armed");
    flip = report.take(3);
    check(flip == (amb_word_t'(1) << (72 + 4)) && !report.armed && report.taken,
          "equal positions invert one bit once");
    check(report.take(3) == '0, "injection taken once");

    // Transient cell: two reads inverted, then the cell reads true
    begin
      amb_fault_array array = sram_get(4, 1'b0);
      amb_fault_transient fault;
      array.cells[7] = 'h3C;
      fault = new(7, 1, 2);
      array.inject(fault);
      check(array.read(100, 7) == 'h3E, "transient: first read inverted");
      check(array.read(102, 6) == array.cells[6], "transient: other word untouched");
      check(array.read(104, 7) == 'h3E, "transient: second read inverted");
      check(array.read(106, 7) == 'h3C, "transient: third read true");
      check(array.cells[7] == 'h3C, "transient: cell unchanged");
      array.clear_faults();
    end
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
    test_ecc_model();
    if (errors == 0) $display("PASS amb_model_selftest");
    else $display("FAIL amb_model_selftest: %0d errors", errors);
    $finish;
  end

endmodule
