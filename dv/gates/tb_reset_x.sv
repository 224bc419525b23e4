// Gate-level reset bench: the layout netlist starts from X and must show known control outputs.
`timescale 1ps / 1ps
module tb_reset_x #(
    // Functional port layout of the layout build, from the package
    parameter int N = 0,  // collars
    parameter int REQ_W = 0,  // amb_func_req_t
    parameter int RSP_W = 0,  // amb_func_rsp_t
    parameter int RSP_RD_READY = 0,
    parameter int RSP_WR_READY = 0,
    parameter int RSP_RD_VALID = 0
);

  localparam int CLK_HALF = 1111;
  localparam int TCK_HALF = 10000;
  localparam int RESET_CYCLES = 6;
  localparam int RUN_CYCLES = 400;

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b1;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  wire tdo;
  wire tdo_en;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire fuse_req_valid;
  logic fuse_req_ready = 1'b1;
  wire fuse_req_write;
  wire [9:0] fuse_req_addr;
  wire [31:0] fuse_req_wdata;
  logic fuse_rsp_valid = 1'b0;
  logic [31:0] fuse_rsp_rdata = '0;
  logic keyon_req = 1'b0;
  wire keyon_done;
  wire keyon_pass;
  logic [N*REQ_W-1:0] func_req = '0;
  wire [N*RSP_W-1:0] func_rsp;

  amb_pnr_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_write(fuse_req_write),
      .fuse_req_addr(fuse_req_addr),
      .fuse_req_wdata(fuse_req_wdata),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_rdata(fuse_rsp_rdata),
      .keyon_req(keyon_req),
      .keyon_done(keyon_done),
      .keyon_pass(keyon_pass),
      .func_req(func_req),
      .func_rsp(func_rsp)
  );

  // CLOCKS
  always #(CLK_HALF) clk = ~clk;
  always #(TCK_HALF) tck = ~tck;

  // BLANK FUSE ARRAY
  // Every read returns 0 one cycle after it is taken.
  always @(posedge clk) begin
    fuse_rsp_valid <= fuse_req_valid === 1'b1 && !fuse_req_write;
    fuse_rsp_rdata <= '0;
  end

  // PORT LAYOUT
  // Icarus cannot elaborate the package, so the layout comes in as parameters and is checked
  // against the netlist's flat ports before anything runs.
  initial begin
    if (N < 1 || REQ_W < 1 || RSP_W < 1) begin
      $display("RESET-X FAIL: no port layout (N %0d, REQ_W %0d, RSP_W %0d)", N, REQ_W, RSP_W);
      $finish;
    end
    if (RSP_RD_READY >= RSP_W || RSP_WR_READY >= RSP_W || RSP_RD_VALID >= RSP_W) begin
      $display("RESET-X FAIL: response field outside the %0d-bit amb_func_rsp_t", RSP_W);
      $finish;
    end
    if ($bits(dut.func_req) != N * REQ_W || $bits(dut.func_rsp) != N * RSP_W) begin
      $display("RESET-X FAIL: netlist ports %0d and %0d bits, package %0d collars of %0d and %0d",
               $bits(dut.func_req), $bits(dut.func_rsp), N, REQ_W, RSP_W);
      $finish;
    end
  end

  // CONTROL OUTPUTS
  localparam int OUT_TDO_EN = 0;
  localparam int OUT_PREADY = 1;
  localparam int OUT_PSLVERR = 2;
  localparam int OUT_IRQ = 3;
  localparam int OUT_FUSE_REQ_VALID = 4;
  localparam int OUT_KEYON_DONE = 5;
  localparam int OUT_KEYON_PASS = 6;
  localparam int OUT_COLLAR = 7;  // rd_ready, wr_ready and rd_valid of collar c from 7 + 3c
  localparam int OUTPUTS = OUT_COLLAR + 3 * N;

  string names[OUTPUTS];
  int unknown_edges[OUTPUTS];
  int first_edge[OUTPUTS];
  time first_time[OUTPUTS];
  int checks = 0;
  int unknown = 0;
  int clk_edges = 0;
  int tck_edges = 0;
  bit armed = 1'b0;

  initial begin
    names[OUT_TDO_EN] = "tdo_en";
    names[OUT_PREADY] = "pready";
    names[OUT_PSLVERR] = "pslverr";
    names[OUT_IRQ] = "irq";
    names[OUT_FUSE_REQ_VALID] = "fuse_req_valid";
    names[OUT_KEYON_DONE] = "keyon_done";
    names[OUT_KEYON_PASS] = "keyon_pass";
    for (int c = 0; c < N; c++) begin
      names[OUT_COLLAR+3*c]   = $sformatf("func_rsp[%0d].rd_ready", c);
      names[OUT_COLLAR+3*c+1] = $sformatf("func_rsp[%0d].wr_ready", c);
      names[OUT_COLLAR+3*c+2] = $sformatf("func_rsp[%0d].rd_valid", c);
    end
  end

  // Edges count from 1 on each clock (tck for tdo_en, clk for the rest)
  task automatic expect_known(input int index, input int edge_number, input logic value);
    checks++;
    if ($isunknown(value)) begin
      unknown++;
      if (unknown_edges[index] == 0) begin
        first_edge[index] = edge_number;
        first_time[index] = $time;
      end
      unknown_edges[index]++;
    end
  endtask

  always @(posedge clk) begin
    if (armed) begin
      clk_edges++;
      expect_known(OUT_PREADY, clk_edges, pready);
      expect_known(OUT_PSLVERR, clk_edges, pslverr);
      expect_known(OUT_IRQ, clk_edges, irq);
      expect_known(OUT_FUSE_REQ_VALID, clk_edges, fuse_req_valid);
      expect_known(OUT_KEYON_DONE, clk_edges, keyon_done);
      expect_known(OUT_KEYON_PASS, clk_edges, keyon_pass);
      for (int c = 0; c < N; c++) begin
        expect_known(OUT_COLLAR + 3 * c, clk_edges, func_rsp[c*RSP_W+RSP_RD_READY]);
        expect_known(OUT_COLLAR + 3 * c + 1, clk_edges, func_rsp[c*RSP_W+RSP_WR_READY]);
        expect_known(OUT_COLLAR + 3 * c + 2, clk_edges, func_rsp[c*RSP_W+RSP_RD_VALID]);
      end
    end
  end

  always @(posedge tck) begin
    if (armed) begin
      tck_edges++;
      expect_known(OUT_TDO_EN, tck_edges, tdo_en);
    end
  end

  // SEQUENCE
  // Every flop and macro starts at X. Both resets fall at 1 ps, before the first clock edge, and
  // the checks cover every edge from the first, through the release, for RUN_CYCLES after it.
  initial begin
    #1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    armed  = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(negedge clk);
    for (int i = 0; i < OUTPUTS; i++) begin
      if (unknown_edges[i] != 0)
        $display(
            "X-OUTPUT %s at %0d edges from edge %0d (%0t ps)",
            names[i],
            unknown_edges[i],
            first_edge[i],
            first_time[i]
        );
    end
    if (checks == 0) $display("RESET-X FAIL: no checks");
    else if (unknown != 0) $display("RESET-X FAIL: %0d of %0d checks unknown", unknown, checks);
    else
      $display(
          "RESET-X PASS: %0d checks on %0d outputs, every control output known", checks, OUTPUTS
      );
    $finish;
  end

endmodule
