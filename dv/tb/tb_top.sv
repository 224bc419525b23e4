// Top-level testbench: clocks, resets, the subsystem with its memory models, and test dispatch.
module tb_top
  import amb_pkg::*;
  import amb_tb_pkg::*;
  import amb_tests_pkg::*;
#(
    parameter int BUILD = 0
);

  localparam amb_cfg_t CFG = amb_build(BUILD);
  localparam int unsigned N = int'(CFG.num_collars);
  localparam int unsigned CLK_HALF_PS = 1111;  // 450 MHz
  localparam int unsigned TCK_HALF_PS = 10000;  // 50 MHz
  localparam int unsigned TCK_PHASE_PS = 3217;

  amb_tb_if tif ();

  // CLOCKS
  initial begin
    tif.clk = 1'b0;
    forever #(CLK_HALF_PS) tif.clk = ~tif.clk;
  end

  always @(posedge tif.clk) tif.cycle <= tif.cycle + 1;

  // TCK runs free unless the remote_bitbang server drives it. Its first value is set after both
  // resets fall, so a random start value of 1 gives no falling edge before the TAP reset.
  initial begin
    #2;
    tif.tck = 1'b0;
    #(TCK_PHASE_PS - 2);
    while (!tif.bitbang) #(tif.tck_half_ps) tif.tck = ~tif.tck;
  end

  // RESETS AND PLUSARGS
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;

  // Both resets fall at 1 ps, so every flop starts from reset whatever its random initial value
  initial begin
    tif.cycle = 0;
    tif.tdo_idle_high = 0;
    tif.rst_n = 1'b1;
    tif.trst_n = 1'b1;
    #1;
    tif.rst_n  = 1'b0;
    tif.trst_n = 1'b0;
  end

  initial begin
    tif.tck_half_ps = TCK_HALF_PS;
    tif.bitbang = $test$plusargs("BITBANG");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4000000;
    amb_report::verbose = $test$plusargs("VERBOSE");
  end

  // DESIGN
  amb_func_req_t [N-1:0] func_req;
  amb_func_rsp_t [N-1:0] func_rsp;
  logic fuse_req_valid;
  logic fuse_req_ready;
  logic fuse_req_write;
  logic [9:0] fuse_req_addr;
  logic [31:0] fuse_req_wdata;
  logic fuse_rsp_valid;
  logic [31:0] fuse_rsp_rdata;

  for (genvar i = 0; i < N; i++) begin : g_func
    assign func_req[i] = tif.func_req[i];
    assign tif.func_rsp[i] = func_rsp[i];
  end

  // The layout build runs the wrapper with the platform macros and their models in place of
  // the SRAM models. The wrapper takes no parameters, so its netlist drops in for the RTL.
  if (BUILD == BUILD_LAYOUT) begin : g_layout
    amb_pnr_top dut (
        .clk(tif.clk),
        .rst_n(tif.rst_n),
        .tck(tif.tck),
        .trst_n(tif.trst_n),
        .tms(tif.tms),
        .tdi(tif.tdi),
        .tdo(tif.tdo),
        .tdo_en(tif.tdo_en),
        .psel(tif.psel),
        .penable(tif.penable),
        .pwrite(tif.pwrite),
        .paddr(tif.paddr),
        .pwdata(tif.pwdata),
        .pstrb(tif.pstrb),
        .pprot(tif.pprot),
        .prdata(tif.prdata),
        .pready(tif.pready),
        .pslverr(tif.pslverr),
        .irq(tif.irq),
        .fuse_req_valid(fuse_req_valid),
        .fuse_req_ready(fuse_req_ready),
        .fuse_req_write(fuse_req_write),
        .fuse_req_addr(fuse_req_addr),
        .fuse_req_wdata(fuse_req_wdata),
        .fuse_rsp_valid(fuse_rsp_valid),
        .fuse_rsp_rdata(fuse_rsp_rdata),
        .keyon_req(tif.keyon_req),
        .keyon_done(tif.keyon_done),
        .keyon_pass(tif.keyon_pass),
        .func_req(func_req),
        .func_rsp(func_rsp)
    );
  end else begin : g_plain
    amb_mem_req_t [N-1:0] mem_req;
    amb_mem_rsp_t [N-1:0] mem_rsp;
    amb_mem_req_t [N-1:0] spare_req;
    amb_mem_rsp_t [N-1:0] spare_rsp;

    amb_top #(
        .BUILD(BUILD)
    ) dut (
        .clk(tif.clk),
        .rst_n(tif.rst_n),
        .tck(tif.tck),
        .trst_n(tif.trst_n),
        .tms(tif.tms),
        .tdi(tif.tdi),
        .tdo(tif.tdo),
        .tdo_en(tif.tdo_en),
        .psel(tif.psel),
        .penable(tif.penable),
        .pwrite(tif.pwrite),
        .paddr(tif.paddr),
        .pwdata(tif.pwdata),
        .pstrb(tif.pstrb),
        .pprot(tif.pprot),
        .prdata(tif.prdata),
        .pready(tif.pready),
        .pslverr(tif.pslverr),
        .irq(tif.irq),
        .fuse_req_valid(fuse_req_valid),
        .fuse_req_ready(fuse_req_ready),
        .fuse_req_write(fuse_req_write),
        .fuse_req_addr(fuse_req_addr),
        .fuse_req_wdata(fuse_req_wdata),
        .fuse_rsp_valid(fuse_rsp_valid),
        .fuse_rsp_rdata(fuse_rsp_rdata),
        .keyon_req(tif.keyon_req),
        .keyon_done(tif.keyon_done),
        .keyon_pass(tif.keyon_pass),
        .func_req(func_req),
        .func_rsp(func_rsp),
        .mem_req(mem_req),
        .mem_rsp(mem_rsp),
        .spare_req(spare_req),
        .spare_rsp(spare_rsp)
    );

    // MEMORY MODELS
    for (genvar i = 0; i < N; i++) begin : g_mem
      amb_sram_model #(
          .SHAPE (CFG.shape[i]),
          .SPARE (0),
          .COLLAR(i)
      ) main (
          .clk(tif.clk),
          .req(mem_req[i]),
          .rsp(mem_rsp[i])
      );

      if (CFG.shape[i].spare_rows != 0) begin : g_spare
        amb_sram_model #(
            .SHAPE (CFG.shape[i]),
            .SPARE (1),
            .COLLAR(i)
        ) spare (
            .clk(tif.clk),
            .req(spare_req[i]),
            .rsp(spare_rsp[i])
        );
      end else begin : g_no_spare
        assign spare_rsp[i] = '0;
      end
    end
  end

  amb_fuse_model fuse (
      .clk(tif.clk),
      .rst_n(tif.rst_n),
      .req_valid(fuse_req_valid),
      .req_ready(fuse_req_ready),
      .req_write(fuse_req_write),
      .req_addr(fuse_req_addr),
      .req_wdata(fuse_req_wdata),
      .rsp_valid(fuse_rsp_valid),
      .rsp_rdata(fuse_rsp_rdata)
  );

  // FUSE BACKDOOR AND PORT LOG
  always @(negedge tif.clk) begin
    while (amb_fuse_backdoor::ops.size() != 0) begin
      amb_fuse_op_t op;
      op = amb_fuse_backdoor::ops.pop_front();
      case (op.op)
        FUSE_OP_BLANK: fuse.blank();
        FUSE_OP_BURN: fuse.burn(op.addr, op.value);
        FUSE_OP_READ_ALL:
        for (int w = 0; w < FUSE_WORDS; w++) amb_fuse_backdoor::image[w] = fuse.peek(w);
        FUSE_OP_READ_LATENCY: fuse.read_latency = op.value;
        default: fuse.stall_percent = op.value;
      endcase
    end
    if (amb_fuse_faults::changed) begin
      fuse.clear_program_faults();
      foreach (amb_fuse_faults::mask[addr]) fuse.program_fault(addr, amb_fuse_faults::mask[addr]);
      amb_fuse_faults::changed = 1'b0;
    end
    if (fuse_req_valid === 1'b1 && fuse_req_ready === 1'b1) begin
      amb_fuse_txn_t txn;
      txn.cycle = tif.cycle;
      txn.write = fuse_req_write;
      txn.addr  = fuse_req_addr;
      txn.wdata = fuse_req_wdata;
      amb_fuse_backdoor::log.push_back(txn);
    end
  end

  // WATCHDOG
  always @(posedge tif.clk) begin
    if (tif.cycle > max_cycles) begin
      $display("TEST FAILED %s: watchdog, no end after %0d cycles", test_name, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // TEST DISPATCH
  function automatic amb_test_base create_test(string name);
    amb_test_base test;
    test = amb_access_test_create(name);
    if (test == null) test = amb_status_poll_test_create(name);
`ifdef AMB_MARCH_TESTS
    if (test == null) test = amb_march_test_create(name);
`endif
    if (test == null) test = amb_sched_test_create(name);
    if (test == null) test = amb_repair_test_create(name);
    if (test == null) test = amb_online_test_create(name);
`ifdef AMB_MARCH_TESTS
    if (test == null) test = amb_count_test_create(name);
`endif
    if (test == null) test = amb_fuse_test_create(name);
    if (test == null) test = amb_status_strap_test_create(name);
`ifdef AMB_MARCH_TESTS
    if (test == null) test = amb_cover_test_create(name);
    if (test == null) test = amb_tap_reset_test_create(name);
    if (test == null) test = amb_tap_audit_test_create(name);
    if (test == null) test = amb_ecc_test_create(name);
    if (test == null) test = amb_scrub_test_create(name);
    if (test == null) test = amb_scrub_race_test_create(name);
    if (test == null) test = amb_scrub_demand_test_create(name);
    if (test == null) test = amb_scrub_steal_test_create(name);
    if (test == null) test = amb_network_test_create(name);
    if (test == null) test = amb_status_start_test_create(name);
`endif
    return test;
  endfunction

  amb_env env;
  amb_test_base test;

  initial begin
    env = new(tif, BUILD, CFG);
    env.init_pins();
    #2;
    void'($urandom(seed));
    test = create_test(test_name);
    if (test == null) begin
      $display("TEST FAILED %s: unknown test", test_name);
      $fatal(1, "unknown test");
    end
    test.env   = env;
    test.cfg   = CFG;
    test.build = BUILD;
    test.seed  = seed;
    test.name  = test_name;
    amb_report::info($sformatf("test %s build %0d seed %0d", test_name, BUILD, seed));
    env.start_drivers();
    if (!test.manual_power) env.power_up(test.keyon_strap);
    test.run();

    // Let functional traffic finish so every read is checked
    foreach (env.func[i]) env.func[i].stop(20000);
    if (amb_report::errors == 0 && amb_report::checks == 0)
      amb_report::error("the test made no check");
    if (amb_report::errors == 0) begin
      $display("TEST PASSED %s (%0d checks, %0d cycles)", test_name, amb_report::checks, tif.cycle);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, amb_report::first_error,
               amb_report::errors);
      $fatal(1, "test failed");
    end
  end

  // TDO must be 0 outside Shift-IR and Shift-DR. The IDCODE test checks the count.
  always @(posedge tif.tck) begin
    if (tif.trst_n === 1'b1 && tif.tdo_en === 1'b0 && tif.tdo === 1'b1)
      tif.tdo_idle_high <= tif.tdo_idle_high + 1;
  end

  // ASSERTIONS
  property p_pready_low_in_reset;
    @(posedge tif.clk) !tif.rst_n |-> !tif.pready;
  endproperty

  a_pready_low_in_reset :
  assert property (p_pready_low_in_reset)
  else $error("PREADY high in reset");

endmodule
