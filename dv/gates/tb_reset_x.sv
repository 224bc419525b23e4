// Gate-level reset bench: the layout netlist starts from X and must show known control outputs.
`timescale 1ps / 1ps
module tb_reset_x;

  // Sizes of the layout build's functional ports (three collars)
  localparam int N = 3;
  localparam int REQ_W = 196;
  localparam int RSP_W = 147;
  localparam int RSP_RD_READY = 146;
  localparam int RSP_WR_READY = 145;
  localparam int RSP_RD_VALID = 144;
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

  // CONTROL OUTPUTS
  int checks = 0;
  int unknown = 0;
  bit armed = 1'b0;

  task automatic expect_known(input string name, input logic value);
    checks++;
    if ($isunknown(value)) begin
      unknown++;
      if (unknown <= 10) $display("X-OUTPUT %s at %0t", name, $time);
    end
  endtask

  always @(posedge clk) begin
    if (armed) begin
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("irq", irq);
      expect_known("fuse_req_valid", fuse_req_valid);
      expect_known("keyon_done", keyon_done);
      expect_known("keyon_pass", keyon_pass);
      for (int c = 0; c < N; c++) begin
        expect_known($sformatf("func_rsp[%0d].rd_ready", c), func_rsp[c*RSP_W+RSP_RD_READY]);
        expect_known($sformatf("func_rsp[%0d].wr_ready", c), func_rsp[c*RSP_W+RSP_WR_READY]);
        expect_known($sformatf("func_rsp[%0d].rd_valid", c), func_rsp[c*RSP_W+RSP_RD_VALID]);
      end
    end
  end

  always @(posedge tck) begin
    if (armed) expect_known("tdo_en", tdo_en);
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
    if (checks == 0) $display("RESET-X FAIL: no checks");
    else if (unknown != 0) $display("RESET-X FAIL: %0d of %0d checks unknown", unknown, checks);
    else $display("RESET-X PASS: %0d checks, every control output known", checks);
    $finish;
  end

endmodule
