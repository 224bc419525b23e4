// Whole collar with ECC: injection, decoded reads, records through the window and online ECC errors.
module tb_amb_ecc_collar;
  import amb_pkg::*;
  import amb_ecc_pkg::*;

  parameter int unsigned SHAPE_SEL = 0;

  localparam amb_shape_t ShapeSp = with_ecc(
      make_shape(64, 22, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0), ECC_D16
  );
  localparam amb_shape_t ShapeDual = with_ecc(
      make_shape(128, 44, PORT_1R1W, 2, 2, 0, 0, 0, BIRA_NONE, 0), ECC_D16
  );
  localparam amb_shape_t ShapePlain = make_shape(64, 16, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
  localparam amb_shape_t Shape = (SHAPE_SEL == 0) ? ShapeSp :
      (SHAPE_SEL == 1) ? ShapeDual : ShapePlain;
  localparam bit Ecc = shape_has_ecc(Shape);
  localparam int unsigned Words = int'(Shape.words);
  localparam int unsigned StoredW = int'(Shape.data_bits);
  localparam int unsigned Lanes = shape_lanes(Shape);
  localparam int unsigned LaneW = 22;  // 16 data and 6 check bits
  localparam int unsigned FuncW = shape_func_w(Shape);
  localparam int unsigned Lat = shape_func_lat(Shape);

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic rst_n;
  amb_cmd_t cmd;
  amb_rsp_t rsp;
  logic fail_valid;
  amb_fail_t fail;
  amb_func_req_t func_req;
  amb_func_rsp_t func_rsp;
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  amb_mem_req_t spare_req;
  amb_mem_rsp_t spare_rsp;

  amb_collar #(
      .SHAPE    (Shape),
      .COLLAR_ID(9)
  ) u_collar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd),
      .rsp       (rsp),
      .fail_valid(fail_valid),
      .fail      (fail),
      .fail_ready(1'b1),
      .func_req  (func_req),
      .func_rsp  (func_rsp),
      .mem_req   (mem_req),
      .mem_rsp   (mem_rsp),
      .spare_req (spare_req),
      .spare_rsp (spare_rsp)
  );

  amb_collar_tb_sram #(
      .WORDS(Words),
      .IO_W (StoredW),
      .LAT  (int'(Shape.read_lat)),
      .PORT (Shape.port)
  ) u_main (
      .clk(clk),
      .req(mem_req),
      .rsp(mem_rsp)
  );

  amb_collar_tb_sram #(
      .WORDS(1),
      .IO_W (StoredW),
      .LAT  (int'(Shape.read_lat)),
      .PORT (Shape.port)
  ) u_spare (
      .clk(clk),
      .req(spare_req),
      .rsp(spare_rsp)
  );

  // REFERENCE CODE
  // Check bit j of a 16-bit lane is the XOR of the data bits whose column has bit j set.
  function automatic logic [5:0] column(input int unsigned position);
    return (position < 16) ? ECC_H16[position] : 6'(1 << (position - 16));
  endfunction

  function automatic logic [StoredW-1:0] encode(input logic [FuncW-1:0] data);
    logic [StoredW-1:0] code;
    code = '0;
    if (!Ecc) return StoredW'(data);
    for (int l = 0; l < int'(Lanes); l++) begin
      logic [5:0] check;
      check = '0;
      for (int i = 0; i < 16; i++) if (data[16*l+i]) check ^= ECC_H16[i];
      code[LaneW*l+:LaneW] = {check, data[16*l+:16]};
    end
    return code;
  endfunction

  // SCOREBOARD
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned ue_pulses = 0;
  int unsigned ce_pulses = 0;
  int unsigned online_err_rises = 0;
  int unsigned online_passes = 0;
  logic online_err_prev = 1'b0;
  logic [Words-1:0][FuncW-1:0] image;

  function automatic void error(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  function automatic void expect_value(input string what, input logic [63:0] got,
                                       input logic [63:0] want);
    checks++;
    if (got !== want) error($sformatf("%s is %h, expected %h", what, got, want));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      ue_pulses += int'(rsp.ecc_ue === 1'b1);
      ce_pulses += int'(rsp.ecc_ce === 1'b1);
      online_passes += int'(rsp.online_pass === 1'b1);
      if (rsp.online_err && !online_err_prev) online_err_rises++;
      online_err_prev <= rsp.online_err;
    end
  end

  // DRIVERS
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic func_write(input int unsigned addr, input logic [FuncW-1:0] data,
                            input logic [MAX_BE_W-1:0] be = '1);
    @(negedge clk);
    func_req.wr_valid = 1'b1;
    func_req.wr_addr = MAX_WORD_ADDR_W'(addr);
    func_req.wr_data = MAX_DATA_W'(data);
    func_req.wr_be = be;
    #1;
    while (!func_rsp.wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    func_req.wr_valid = 1'b0;
    for (int b = 0; b < FuncW / 8; b++) begin
      if (be[b]) image[addr][8*b+:8] = data[8*b+:8];
    end
  endtask

  task automatic func_read(input int unsigned addr, output logic [FuncW-1:0] data,
                           output logic corrected, output logic uncorrectable);
    int unsigned waited;
    @(negedge clk);
    func_req.rd_valid = 1'b1;
    func_req.rd_addr  = MAX_WORD_ADDR_W'(addr);
    #1;
    while (!func_rsp.rd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    func_req.rd_valid = 1'b0;
    // Accepted at the rising edge before this falling edge
    waited = 1;
    while (!func_rsp.rd_valid && (waited < 8)) begin
      @(negedge clk);
      waited++;
    end
    expect_value($sformatf("read latency of word %0d", addr), 64'(waited), 64'(Lat));
    data = func_rsp.rd_data[FuncW-1:0];
    corrected = func_rsp.rd_corrected;
    uncorrectable = func_rsp.rd_uncorrectable;
  endtask

  task automatic check_read(input int unsigned addr, input logic [FuncW-1:0] want,
                            input bit want_ce, input bit want_ue, input string what);
    logic [FuncW-1:0] data;
    logic ce;
    logic ue;
    func_read(addr, data, ce, ue);
    expect_value({what, " data"}, 64'(data), 64'(want));
    expect_value({what, " corrected"}, 64'(ce), 64'(want_ce));
    expect_value({what, " uncorrectable"}, 64'(ue), 64'(want_ue));
  endtask

  task automatic window(input int unsigned word, output logic [31:0] data);
    @(negedge clk);
    cmd.reg_rd_valid = 1'b1;
    cmd.reg_rd_addr  = COLLAR_REG_W'(word);
    @(negedge clk);
    cmd.reg_rd_valid = 1'b0;
    if (!rsp.reg_rd_valid) error($sformatf("window word %0d not answered", word));
    data = rsp.reg_rd_data;
  endtask

  task automatic expect_window(input int unsigned word, input logic [31:0] want, input string what);
    logic [31:0] data;
    window(word, data);
    expect_value($sformatf("%s (word %0d)", what, word), 64'(data), 64'(want));
  endtask

  task automatic capture();
    @(negedge clk);
    cmd.ecc_capture = 1'b1;
    @(negedge clk);
    cmd.ecc_capture = 1'b0;
  endtask

  task automatic arm(input int unsigned lane, input logic [1:0] valid, input int unsigned pos0,
                     input int unsigned pos1);
    @(negedge clk);
    cmd.ecc_inject_arm = 1'b1;
    cmd.ecc_inject.lane = ECC_LANE_W'(lane);
    cmd.ecc_inject.pos_valid = valid;
    cmd.ecc_inject.pos[0] = ECC_POS_W'(pos0);
    cmd.ecc_inject.pos[1] = ECC_POS_W'(pos1);
    @(negedge clk);
    cmd.ecc_inject_arm = 1'b0;
  endtask

  function automatic logic [31:0] state_word(input bit func_valid, input bit online_valid,
                                             input bit armed, input bit taken);
    return {25'd0, 3'(Shape.ecc), taken, armed, online_valid, func_valid};
  endfunction

  function automatic logic [31:0] rec_word(input bit ue, input bit overflow,
                                           input int unsigned lane, input logic [8:0] syndrome);
    return {1'b1, ue, overflow, 10'd0, 3'(lane), 7'd0, syndrome};
  endfunction

  task automatic online_run(input bit enable);
    @(negedge clk);
    if (enable) cmd.mode = MODE_ONLINE;
    cmd.online.enable = enable;
    if (!enable) begin
      while (rsp.online_busy) @(negedge clk);
      cmd.mode = MODE_FUNC;
    end
  endtask

  task automatic wait_passes(input int unsigned passes);
    int unsigned target;
    int unsigned waited;
    target = online_passes + passes;
    waited = 0;
    while ((online_passes < target) && (waited < 200 * Words)) begin
      @(negedge clk);
      waited++;
    end
    if (online_passes < target) error($sformatf("%0d online passes not seen", passes));
  endtask

  // CASES
  task automatic case_plain();
    logic [31:0] data;
    // A collar without ECC ignores the ECC commands and reads 0 in the ECC words
    func_write(3, FuncW'(16'hBEEF));
    arm(0, 2'b11, 1, 2);
    capture();
    cmd.ecc_ce_threshold = 16'd1;
    func_write(4, FuncW'(16'h1234));
    check_read(4, FuncW'(16'h1234), 0, 0, "plain read");
    expect_value("stored word", 64'(u_main.peek(4)), 64'(16'h1234));
    for (int w = WIN_ECC_STATE; w <= WIN_ECC_ONLINE_COUNT; w++) expect_window(w, '0, "plain");
    expect_value("ecc_valid", 64'(rsp.ecc_valid), 0);
    expect_value("ECC pulses", 64'(ue_pulses + ce_pulses), 0);
    online_run(1);
    wait_passes(1);
    expect_window(40, {16'd1, 13'd0, 3'b001}, "plain online state");
    online_run(0);
    // Scrub mode latched by the hub for other collars shows nowhere here
    cmd.online.scrub = 1'b1;
    window(40, data);
    expect_value("plain online state bits in scrub mode", 64'(data[3:0]), 0);
    for (int w = 55; w <= 57; w++) expect_window(w, '0, "plain scrub count");
    cmd.online.scrub = 1'b0;
  endtask

  task automatic case_functional();
    logic [FuncW-1:0] data;
    logic [StoredW-1:0] flip;
    int unsigned top;
    top = Lanes - 1;

    check_read(5, image[5], 0, 0, "clean read");
    expect_window(WIN_ECC_STATE, state_word(0, 0, 0, 0), "state after clean reads");
    expect_value("stored codeword", 64'(u_main.peek(5)), 64'(encode(image[5])));

    // One data bit of the top lane: corrected
    arm(top, 2'b01, 3, 0);
    expect_window(WIN_ECC_STATE, state_word(0, 0, 1, 0), "armed");
    data = FuncW'(64'h5A5A_3C3C_0F0F_1234);
    func_write(7, data);
    expect_window(WIN_ECC_STATE, state_word(0, 0, 0, 1), "taken");
    flip = '0;
    flip[LaneW*top+3] = 1'b1;
    expect_value("injected codeword", 64'(u_main.peek(7)), 64'(encode(data) ^ flip));
    check_read(7, data, 1, 0, "corrected read");
    idle(2);
    expect_value("ecc_valid after a CE", 64'(rsp.ecc_valid), 1);
    capture();
    idle(1);
    expect_value("ecc_valid after capture", 64'(rsp.ecc_valid), 0);
    expect_window(WIN_ECC_FUNC_REC, rec_word(0, 0, top, 9'(column(3))), "CE record");
    expect_window(WIN_ECC_FUNC_ADDR, 7, "CE address");
    expect_window(WIN_ECC_FUNC_COUNT, 32'h0000_0001, "CE count");

    // A data and a check bit of lane 0: uncorrectable, data as stored
    arm(0, 2'b11, 1, 20);
    data = FuncW'(64'h0123_4567_89AB_CDEF);
    func_write(9, data);
    ue_pulses = 0;
    check_read(9, data ^ FuncW'(2), 0, 1, "uncorrectable read");
    idle(2);
    expect_value("one ECC_UE", 64'(ue_pulses), 1);
    capture();
    expect_window(WIN_ECC_FUNC_REC, rec_word(1, 0, 0, 9'(column(1) ^ column(20))), "UE record");
    expect_window(WIN_ECC_FUNC_ADDR, 9, "UE address");
    expect_window(WIN_ECC_FUNC_COUNT, 32'h0001_0000, "UE count");

    // Threshold 2 over three corrected reads fires once
    cmd.ecc_ce_threshold = 16'd2;
    ce_pulses = 0;
    repeat (3) check_read(7, image[7], 1, 0, "repeated corrected read");
    idle(2);
    expect_value("one ECC_CE", 64'(ce_pulses), 1);
    // Then a UE over the held CE, a CE, and a capture with a read in flight
    check_read(9, image[9] ^ FuncW'(2), 0, 1, "UE over a CE");
    check_read(7, image[7], 1, 0, "CE after the UE");
    capture();
    expect_window(WIN_ECC_FUNC_REC, rec_word(1, 1, 0, 9'(column(1) ^ column(20))),
                  "UE over CE with overflow");
    expect_window(WIN_ECC_FUNC_ADDR, 9, "its address");
    expect_window(WIN_ECC_FUNC_COUNT, 32'h0001_0004, "four CEs and a UE");
    cmd.ecc_ce_threshold = '0;

    // A write that leaves the armed lane alone does not take it
    if (Lanes > 1) begin
      arm(1, 2'b01, 21, 0);
      func_write(12, FuncW'(32'hAAAA_5555), MAX_BE_W'(4'b0011));
      expect_window(WIN_ECC_STATE, state_word(0, 0, 1, 0), "other lane written");
      func_write(12, FuncW'(32'h1111_2222), MAX_BE_W'(4'b1100));
      expect_window(WIN_ECC_STATE, state_word(0, 0, 0, 1), "armed lane written");
      check_read(12, image[12], 1, 0, "check bit of lane 1");
      capture();
      expect_window(WIN_ECC_FUNC_REC, rec_word(0, 0, 1, 9'(column(21))), "lane 1 record");
    end

    // A disarming write clears taken
    arm(0, 2'b00, 0, 0);
    expect_window(WIN_ECC_STATE, state_word(0, 0, 0, 0), "disarmed");
  endtask

  task automatic case_online();
    logic [31:0] data;
    // The words with injected errors are written again, so that only word 11 has one
    func_write(7, image[7]);
    func_write(9, image[9]);
    func_write(12, image[12]);
    // A corrected word under online test: one online error, the restore writes it corrected
    arm(0, 2'b01, 2, 0);
    func_write(11, image[11]);
    ue_pulses = 0;
    ce_pulses = 0;
    online_err_rises = 0;
    online_run(1);
    wait_passes(2);
    expect_value("online error rises", 64'(online_err_rises), 1);
    window(40, data);
    expect_value("ONLINE_STATE error bits", 64'(data[2:1]), 64'(2'b11));
    expect_value("ONLINE_STATE transparent mode", 64'(data[3]), 0);
    window(41, data);
    expect_value("ONLINE_ERROR valid", 64'(data[31]), 0);
    expect_value("restored codeword", 64'(u_main.peek(11)), 64'(encode(image[11])));
    online_run(0);
    expect_value("online errors leave the functional record", 64'(rsp.ecc_valid), 0);
    expect_value("online errors raise no ECC pulse", 64'(ue_pulses + ce_pulses), 0);
    expect_window(WIN_ECC_STATE, state_word(0, 1, 0, 1), "online live record");
    capture();
    expect_window(WIN_ECC_ONLINE_REC, rec_word(0, 0, 0, 9'(column(2))), "online CE record");
    expect_window(WIN_ECC_ONLINE_ADDR, 11, "online CE address");
    expect_window(WIN_ECC_ONLINE_COUNT, 32'h0000_0001, "online CE count");

    // A second start clears the flags, and the corrected word reports nothing
    online_run(1);
    idle(4);
    expect_value("online error after start", 64'(rsp.online_err), 0);
    wait_passes(1);
    window(40, data);
    expect_value("ONLINE_STATE error bits after start", 64'(data[2:1]), 0);
    online_run(0);

    // An uncorrectable word is found on every pass, and raises the flag once per start
    arm(0, 2'b11, 0, 17);
    func_write(13, image[13]);
    online_err_rises = 0;
    online_run(1);
    wait_passes(3);
    online_run(0);
    expect_value("online error rises over three passes", 64'(online_err_rises), 1);
    capture();
    expect_window(WIN_ECC_ONLINE_REC, rec_word(1, 1, 0, 9'(column(0) ^ column(17))),
                  "online UE record");
    expect_window(WIN_ECC_ONLINE_ADDR, 13, "online UE address");
    window(WIN_ECC_ONLINE_COUNT, data);
    expect_value("online UE count of at least three passes", 64'(data[31:16] >= 3), 1);
    expect_value("online CE count", 64'(data[15:0]), 0);
    online_run(1);
    wait_passes(1);
    online_run(0);
    expect_value("online error rises over two starts", 64'(online_err_rises), 2);

    // Scrub mode: ONLINE_STATE bit 3 shows it, and the uncorrectable word raises the flag
    cmd.online.scrub = 1'b1;
    online_run(1);
    wait_passes(1);
    window(40, data);
    expect_value("ONLINE_STATE scrub mode", 64'(data[3:1]), 64'(3'b111));
    online_run(0);
    window(40, data);
    expect_value("ONLINE_STATE scrub mode after the stop", 64'(data[3]), 1);
    cmd.online.scrub = 1'b0;
    window(40, data);
    expect_value("ONLINE_STATE transparent mode again", 64'(data[3]), 0);
    // A functional read of the word still reports to the functional record
    check_read(13, image[13] ^ FuncW'(1), 0, 1, "functional read of the online UE word");
    idle(2);
    expect_value("ecc_valid from the functional UE", 64'(rsp.ecc_valid), 1);
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cmd = '0;
    cmd.mode = MODE_FUNC;
    cmd.online.rate = 16'd2;
    cmd.online.steal_threshold = 8'd4;
    func_req = '0;
    image = '0;
    idle(3);
    rst_n = 1'b1;
    cmd.func_en = 1'b1;
    idle(3);
    // Online test needs written memory on an ECC collar
    for (int a = 0; a < int'(Words); a++) func_write(a, FuncW'({$urandom(), $urandom()}));
    if (Ecc) begin
      case_functional();
      case_online();
    end else begin
      case_plain();
    end
    idle(4);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED tb_amb_ecc_collar shape %0d: %0d checks", SHAPE_SEL, checks);
      $finish;
    end else begin
      $display("TEST FAILED tb_amb_ecc_collar shape %0d: %0d errors in %0d checks", SHAPE_SEL,
               errors, checks);
      $fatal(1);
    end
  end

endmodule
