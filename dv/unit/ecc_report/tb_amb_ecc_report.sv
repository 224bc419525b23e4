// Unit testbench of the ECC error records, counts, snapshots and injection arm register.
module tb_amb_ecc_report;
  import amb_pkg::*;

  parameter int unsigned SHAPE_SEL = 0;
  parameter int unsigned SEED = 1;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam amb_shape_t ShapeLane64 = with_ecc(
      make_shape(4096, 72, PORT_SP, 8, 2, 2, 2, 0, BIRA_ESP, 0), ECC_D64
  );
  localparam amb_shape_t ShapeLane16 = with_ecc(
      with_whole_word(make_shape(64, 132, PORT_SP, 1, 2, 0, 0, 0, BIRA_NONE, 3)), ECC_D16
  );
  localparam amb_shape_t ShapeLane128 = with_ecc(
      make_shape(512, 137, PORT_SP, 4, 1, 1, 2, 0, BIRA_RM, 2), ECC_D128
  );
  localparam amb_shape_t Shape = (SHAPE_SEL == 0) ? ShapeLane64 :
      (SHAPE_SEL == 1) ? ShapeLane16 : ShapeLane128;
  localparam int unsigned Lanes = shape_lanes(Shape);
  localparam int unsigned LaneBits = shape_lane_w(Shape);
  localparam int unsigned CheckW = ecc_check_w(Shape.ecc);
  localparam int unsigned AddrW = shape_addr_w(Shape);

  // Window words the bench reads every cycle, with a neighbour on each side
  localparam int unsigned FirstWord = WIN_ECC_STATE - 1;
  localparam int unsigned LastWord = WIN_ECC_ONLINE_COUNT + 1;

  // CLOCK AND RESET
  // Inputs change at the falling edge. Outputs and every window word are checked in the first
  // half of the cycle after each rising edge.
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #20 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic                               capture;
  logic                               online_enable;
  logic                               online_scrub;
  logic                               arm;
  amb_ecc_inject_t                    arm_inject;
  logic            [ ECC_COUNT_W-1:0] ce_threshold;
  amb_ecc_event_t                     ecc_event;
  amb_ecc_inject_t                    inject;
  logic                               inject_armed;
  logic                               inject_taken;
  logic                               ecc_ue;
  logic                               ecc_ce;
  logic                               ecc_valid;
  logic                               online_ecc_err;
  logic            [COLLAR_REG_W-1:0] rd_addr;
  logic            [            31:0] rd_data;

  amb_ecc_report #(
      .SHAPE(Shape)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (capture),
      .online_enable (online_enable),
      .online_scrub  (online_scrub),
      .arm           (arm),
      .arm_inject    (arm_inject),
      .ce_threshold  (ce_threshold),
      .ecc_event     (ecc_event),
      .inject        (inject),
      .inject_armed  (inject_armed),
      .inject_taken  (inject_taken),
      .ecc_ue        (ecc_ue),
      .ecc_ce        (ecc_ce),
      .ecc_valid     (ecc_valid),
      .online_ecc_err(online_ecc_err),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data)
  );

  // REFERENCE MODEL
  // Kept from the rules of the specification, one source at a time.
  typedef struct {
    bit valid;
    bit ue;
    bit overflow;
    int unsigned addr;
    int unsigned lane;
    int unsigned syndrome;
  } rec_m;

  typedef struct {
    int unsigned ce;
    int unsigned ue;
  } count_m;

  rec_m live_func, live_online, snap_func, snap_online;
  count_m cnt_func, cnt_online, snap_cnt_func, snap_cnt_online;
  bit enable_seen;
  bit online_sticky;
  bit scrub_latched;  // mode taken by the last start
  bit ue_pulse;
  bit ce_pulse;
  bit armed;
  bit taken;
  amb_ecc_inject_t armed_inject;

  function automatic void model_reset();
    live_func = '{default: 0};
    live_online = '{default: 0};
    snap_func = '{default: 0};
    snap_online = '{default: 0};
    cnt_func = '{default: 0};
    cnt_online = '{default: 0};
    snap_cnt_func = '{default: 0};
    snap_cnt_online = '{default: 0};
    enable_seen = 0;
    online_sticky = 0;
    scrub_latched = 0;
    ue_pulse = 0;
    ce_pulse = 0;
    armed = 0;
    taken = 0;
    armed_inject = '0;
  endfunction

  function automatic void record_error(ref rec_m r, ref count_m c, input amb_ecc_event_t e);
    if (e.ue) begin
      if (c.ue < 32'hFFFF) c.ue++;
    end else begin
      if (c.ce < 32'hFFFF) c.ce++;
    end
    if (!r.valid) begin
      r = '{
          valid: 1,
          ue: e.ue,
          overflow: 0,
          addr: e.addr,
          lane: e.lane,
          syndrome: e.syndrome
      };
    end else if (e.ue && !r.ue) begin
      r.ue = 1;
      r.addr = e.addr;
      r.lane = e.lane;
      r.syndrome = e.syndrome;
    end else begin
      r.overflow = 1;
    end
  endfunction

  // Applies the inputs of the cycle that ends at this rising edge
  function automatic void model_step();
    bit start;
    int unsigned ce_before;
    start = online_enable && !enable_seen;
    enable_seen = online_enable;
    ue_pulse = 0;
    ce_pulse = 0;
    if (capture) begin
      snap_func = live_func;
      snap_online = live_online;
      snap_cnt_func = cnt_func;
      snap_cnt_online = cnt_online;
      live_func = '{default: 0};
      live_online = '{default: 0};
      cnt_func = '{default: 0};
      cnt_online = '{default: 0};
    end
    if (start) begin
      live_online = '{default: 0};
      cnt_online = '{default: 0};
      online_sticky = 0;
      scrub_latched = online_scrub;
    end
    // In scrub mode a corrected online event is only counted and recorded
    if (ecc_event.valid && ecc_event.online) begin
      record_error(live_online, cnt_online, ecc_event);
      if (ecc_event.ue || !scrub_latched) online_sticky = 1;
    end
    if (ecc_event.valid && !ecc_event.online) begin
      ce_before = cnt_func.ce;
      record_error(live_func, cnt_func, ecc_event);
      ue_pulse = ecc_event.ue;
      ce_pulse = (cnt_func.ce != ce_before) && (cnt_func.ce == ce_threshold) && (ce_threshold != 0);
    end
    if (inject_taken) begin
      armed = 0;
      taken = 1;
    end
    if (arm) begin
      taken = 0;
      armed = arm_inject.pos_valid != 0;
      if (armed) armed_inject = arm_inject;
    end
  endfunction

  function automatic logic [31:0] rec_word(input rec_m r);
    return {r.valid, r.ue, r.overflow, 10'd0, 3'(r.lane), 7'd0, 9'(r.syndrome)};
  endfunction

  function automatic logic [31:0] model_word(input int unsigned w);
    case (w)
      WIN_ECC_STATE:
      return {25'd0, 3'(Shape.ecc), taken, armed, live_online.valid, live_func.valid};
      WIN_ECC_FUNC_REC: return rec_word(snap_func);
      WIN_ECC_FUNC_ADDR: return 32'(snap_func.addr);
      WIN_ECC_FUNC_COUNT: return {16'(snap_cnt_func.ue), 16'(snap_cnt_func.ce)};
      WIN_ECC_ONLINE_REC: return rec_word(snap_online);
      WIN_ECC_ONLINE_ADDR: return 32'(snap_online.addr);
      WIN_ECC_ONLINE_COUNT: return {16'(snap_cnt_online.ue), 16'(snap_cnt_online.ce)};
      default: return '0;
    endcase
  endfunction

  // CHECKS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned ue_pulses = 0;
  int unsigned ce_pulses = 0;
  int unsigned cycle = 0;
  string phase = "reset";

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d (%s): %s", cycle, phase, what);
  endfunction

  function automatic void expect_bit(input string name, input logic got, input bit want);
    checks++;
    if (got !== want) fail($sformatf("%s is %b, expected %b", name, got, want));
  endfunction

  // Every output and window word against the model, after each rising edge
  task automatic check_cycle();
    expect_bit("ecc_valid", ecc_valid, live_func.valid);
    expect_bit("ecc_ue", ecc_ue, ue_pulse);
    expect_bit("ecc_ce", ecc_ce, ce_pulse);
    expect_bit("online_ecc_err", online_ecc_err, online_sticky);
    expect_bit("inject_armed", inject_armed, armed);
    ue_pulses += int'(ecc_ue === 1'b1);
    ce_pulses += int'(ecc_ce === 1'b1);
    if (armed) begin
      checks++;
      if (inject !== armed_inject) fail($sformatf("inject %h, expected %h", inject, armed_inject));
    end
    for (int unsigned w = FirstWord; w <= LastWord; w++) begin
      rd_addr = COLLAR_REG_W'(w);
      #1;
      checks++;
      if (rd_data !== model_word(w)) begin
        fail($sformatf("window word %0d is %h, expected %h", w, rd_data, model_word(w)));
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
    #1;
    if (rst_n) check_cycle();
  end

  // DRIVING
  function automatic amb_ecc_event_t make_error(input bit online, input bit ue,
                                                input int unsigned addr, input int unsigned lane,
                                                input int unsigned syndrome);
    amb_ecc_event_t e;
    e = '0;
    e.valid = 1'b1;
    e.online = online;
    e.ue = ue;
    e.addr = MAX_WORD_ADDR_W'(addr);
    e.lane = ECC_LANE_W'(lane);
    e.syndrome = ECC_SYN_W'(syndrome);
    return e;
  endfunction

  function automatic amb_ecc_inject_t make_inject(input int unsigned lane, input logic [1:0] valid,
                                                  input int unsigned pos0, input int unsigned pos1);
    amb_ecc_inject_t i;
    i.lane = ECC_LANE_W'(lane);
    i.pos_valid = valid;
    i.pos[0] = ECC_POS_W'(pos0);
    i.pos[1] = ECC_POS_W'(pos1);
    return i;
  endfunction

  task automatic idle_inputs();
    capture = 1'b0;
    arm = 1'b0;
    arm_inject = '0;
    ecc_event = '0;
    inject_taken = 1'b0;
  endtask

  // One cycle with the inputs given so far, which then return to idle
  task automatic tick();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic error_cycle(input amb_ecc_event_t e, input bit with_capture = 0);
    ecc_event = e;
    capture   = with_capture;
    tick();
  endtask

  task automatic capture_cycle();
    capture = 1'b1;
    tick();
  endtask

  // Window word as software sees it, one idle cycle later, read after the every-cycle checks
  task automatic expect_word(input int unsigned w, input logic [31:0] want, input string what);
    @(posedge clk);
    #12;
    rd_addr = COLLAR_REG_W'(w);
    #1;
    checks++;
    if (rd_data !== want)
      fail($sformatf("%s: word %0d is %h, expected %h", what, w, rd_data, want));
    @(negedge clk);
  endtask

  function automatic logic [31:0] rec_bits(input bit ue, input bit overflow,
                                           input int unsigned lane, input int unsigned syndrome);
    return {1'b1, ue, overflow, 10'd0, 3'(lane), 7'd0, 9'(syndrome)};
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    online_enable = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DIRECTED CASES
  // Expected words are written out here from the rules, besides the model's check every cycle.
  task automatic case_fill();
    phase = "fill";
    expect_word(WIN_ECC_FUNC_REC, '0, "empty after reset");
    error_cycle(make_error(0, 0, 'h12, Lanes - 1, 'h05));
    expect_bit("ecc_valid after a CE", ecc_valid, 1);
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(0, 0, Lanes - 1, 'h05), "filled record");
    expect_word(WIN_ECC_FUNC_ADDR, 'h12, "filled address");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0000_0001, "one CE");
    expect_word(WIN_ECC_ONLINE_REC, '0, "online record untouched");
    expect_bit("ecc_valid after capture", ecc_valid, 0);
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, '0, "capture of an empty record");
    expect_word(WIN_ECC_FUNC_COUNT, '0, "capture of empty counts");
  endtask

  task automatic case_overwrite();
    phase = "overwrite";
    // UE over a CE, overflow clear
    error_cycle(make_error(0, 0, 'h21, 0, 'h03));
    tick();
    error_cycle(make_error(0, 1, 'h22, Lanes - 1, 'h1E));
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(1, 0, Lanes - 1, 'h1E), "UE over CE");
    expect_word(WIN_ECC_FUNC_ADDR, 'h22, "UE address");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0001_0001, "one of each");
    // CE, CE sets overflow, then a UE replaces the record and keeps the overflow
    error_cycle(make_error(0, 0, 'h31, 0, 'h07));
    error_cycle(make_error(0, 0, 'h32, 0, 'h0B));
    error_cycle(make_error(0, 1, 'h33, 0, 'h0F));
    // A later CE or UE leaves the UE
    error_cycle(make_error(0, 0, 'h34, 0, 'h0D));
    error_cycle(make_error(0, 1, 'h35, Lanes - 1, 'h11));
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(1, 1, 0, 'h0F), "UE over CE with overflow");
    expect_word(WIN_ECC_FUNC_ADDR, 'h33, "first UE address");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0002_0003, "counts of five errors");
  endtask

  task automatic case_overflow();
    phase = "overflow";
    error_cycle(make_error(0, 1, 'h41, 0, 'h13));
    error_cycle(make_error(0, 1, 'h42, 0, 'h15));
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(1, 1, 0, 'h13), "UE then UE");
    expect_word(WIN_ECC_FUNC_ADDR, 'h41, "first UE kept");
    error_cycle(make_error(0, 0, 'h43, 0, 'h01));
    error_cycle(make_error(0, 0, 'h44, 0, 'h02));
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(0, 1, 0, 'h01), "CE then CE");
    expect_word(WIN_ECC_FUNC_ADDR, 'h43, "first CE kept");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0000_0002, "two CEs");
  endtask

  task automatic case_capture_meets_error();
    phase = "capture with an error";
    error_cycle(make_error(0, 0, 'h51, 0, 'h04));
    // The UE of the capture cycle starts the new live record
    error_cycle(make_error(0, 1, 'h52, Lanes - 1, 'h19), 1);
    expect_word(WIN_ECC_FUNC_REC, rec_bits(0, 0, 0, 'h04), "snapshot before the UE");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0000_0001, "snapshot count before the UE");
    expect_bit("ecc_valid from the capture cycle's UE", ecc_valid, 1);
    capture_cycle();
    expect_word(WIN_ECC_FUNC_REC, rec_bits(1, 0, Lanes - 1, 'h19), "UE of the capture cycle");
    expect_word(WIN_ECC_FUNC_ADDR, 'h52, "its address");
    expect_word(WIN_ECC_FUNC_COUNT, 'h0001_0000, "counted as the first");
    // The same for the online source
    error_cycle(make_error(1, 0, 'h53, 0, 'h08));
    error_cycle(make_error(1, 0, 'h54, 0, 'h10), 1);
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(0, 0, 0, 'h08), "online snapshot");
    capture_cycle();
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(0, 0, 0, 'h10), "online error of the capture cycle");
    expect_word(WIN_ECC_ONLINE_ADDR, 'h54, "its address");
    expect_word(WIN_ECC_ONLINE_COUNT, 'h0000_0001, "counted as the first");
  endtask

  task automatic case_saturation();
    phase = "saturation";
    ce_threshold = 16'hFFFF;
    ce_pulses = 0;
    for (int unsigned i = 0; i < 65540; i++) begin
      ecc_event = make_error(0, 0, i % 64, 0, 1);
      tick();
      ecc_event = make_error(0, 1, i % 64, 0, 3);
      tick();
      ecc_event = make_error(1, i[0], i % 64, 0, 5);
      tick();
    end
    tick();
    expect_bit("one ECC_CE at 0xFFFF", ce_pulses == 1, 1);
    capture_cycle();
    expect_word(WIN_ECC_FUNC_COUNT, 'hFFFF_FFFF, "functional counts saturated");
    expect_word(WIN_ECC_ONLINE_COUNT, 'h8002_8002, "online counts below saturation");
    ce_threshold = '0;
  endtask

  task automatic ce_run(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      error_cycle(make_error(0, 0, i, 0, 2));
      if (i % 3 == 0) error_cycle(make_error(0, 1, i, 0, 6));
    end
    tick();
  endtask

  task automatic case_threshold();
    phase = "threshold";
    capture_cycle();
    ce_threshold = '0;
    ce_pulses = 0;
    ce_run(10);
    expect_bit("no ECC_CE at threshold 0", ce_pulses == 0, 1);
    capture_cycle();
    ce_threshold = 16'd1;
    ce_run(4);
    expect_bit("one ECC_CE at threshold 1", ce_pulses == 1, 1);
    // The count restarts after a capture, and a capture-cycle CE is its first
    ce_pulses = 0;
    error_cycle(make_error(0, 0, 7, 0, 2), 1);
    tick();
    expect_bit("ECC_CE from the capture cycle's CE", ce_pulses == 1, 1);
    capture_cycle();
    ce_threshold = 16'd5;
    ce_pulses = 0;
    ce_run(4);
    expect_bit("no ECC_CE below threshold 5", ce_pulses == 0, 1);
    ce_run(8);
    expect_bit("one ECC_CE at threshold 5", ce_pulses == 1, 1);
    capture_cycle();
    ce_run(5);
    expect_bit("ECC_CE again after a capture", ce_pulses == 2, 1);
    // Online CEs never count towards it
    capture_cycle();
    ce_pulses = 0;
    for (int unsigned i = 0; i < 8; i++) error_cycle(make_error(1, 0, i, 0, 2));
    expect_bit("no ECC_CE from online errors", ce_pulses == 0, 1);
    ce_threshold = '0;
  endtask

  task automatic case_online_start();
    phase = "online start";
    capture_cycle();
    ue_pulses = 0;
    online_enable = 1'b1;
    tick();
    error_cycle(make_error(1, 1, 'h61, Lanes - 1, 'h1D));
    error_cycle(make_error(1, 0, 'h62, 0, 'h02));
    expect_bit("sticky after an online error", online_ecc_err, 1);
    expect_bit("no functional record from online errors", ecc_valid, 0);
    expect_bit("no ECC_UE from an online UE", ue_pulses == 0, 1);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0010}, "online live record valid");
    capture_cycle();
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(1, 1, Lanes - 1, 'h1D), "online snapshot");
    expect_word(WIN_ECC_ONLINE_COUNT, 'h0001_0001, "online counts");
    error_cycle(make_error(1, 0, 'h63, 0, 'h04));
    online_enable = 1'b0;
    tick();
    tick();
    expect_bit("sticky after the enable falls", online_ecc_err, 1);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0010}, "live record kept when stopped");
    // Start: the live online state and sticky bit clear, the snapshot stays
    online_enable = 1'b1;
    error_cycle(make_error(0, 0, 'h64, 0, 'h08));
    expect_bit("sticky cleared at start", online_ecc_err, 0);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0001}, "online live record cleared");
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(1, 1, Lanes - 1, 'h1D), "snapshot kept at start");
    capture_cycle();
    expect_word(WIN_ECC_ONLINE_REC, '0, "no online error since start");
    expect_word(WIN_ECC_ONLINE_COUNT, '0, "online counts cleared at start");
    expect_word(WIN_ECC_FUNC_ADDR, 'h64, "functional record across a start");
    // An online error in the cycle of the rise belongs to the new start
    online_enable = 1'b0;
    error_cycle(make_error(1, 0, 'h65, 0, 'h01));
    tick();
    online_enable = 1'b1;
    error_cycle(make_error(1, 1, 'h66, 0, 'h03));
    expect_bit("sticky from the start cycle's error", online_ecc_err, 1);
    capture_cycle();
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(1, 0, 0, 'h03), "start cycle's error recorded");
    expect_word(WIN_ECC_ONLINE_COUNT, 'h0001_0000, "and counted alone");
    online_enable = 1'b0;
    tick();
  endtask

  // Scrub mode: corrected online events count and record but leave the error flag alone, the
  // first uncorrectable one sets it, and a transparent start brings the old rule back.
  task automatic case_scrub();
    phase = "scrub mode";
    capture_cycle();
    online_scrub  = 1'b1;
    online_enable = 1'b1;
    error_cycle(make_error(1, 0, 'h81, 0, 'h01));
    expect_bit("corrected event at the scrub start", online_ecc_err, 0);
    for (int unsigned i = 0; i < 20; i++) error_cycle(make_error(1, 0, 'h82 + i, 0, 'h02));
    expect_bit("no flag from corrected scrub events", online_ecc_err, 0);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0010}, "corrected scrub events recorded");
    error_cycle(make_error(1, 1, 'h90, Lanes - 1, 'h1F));
    expect_bit("flag from the first uncorrectable scrub event", online_ecc_err, 1);
    error_cycle(make_error(1, 0, 'h91, 0, 'h04));
    expect_bit("flag kept", online_ecc_err, 1);
    capture_cycle();
    expect_word(WIN_ECC_ONLINE_REC, rec_bits(1, 1, Lanes - 1, 'h1F), "scrub record");
    expect_word(WIN_ECC_ONLINE_COUNT, 'h0001_0016, "scrub counts");
    // The mode and the flag hold after the stop, and a functional event changes neither
    online_enable = 1'b0;
    tick();
    online_scrub = 1'b0;
    error_cycle(make_error(0, 1, 'h92, 0, 'h06));
    expect_bit("flag kept after the stop", online_ecc_err, 1);
    // A transparent start: any online event raises the flag again
    online_enable = 1'b1;
    tick();
    expect_bit("flag cleared at the start", online_ecc_err, 0);
    error_cycle(make_error(1, 0, 'h93, 0, 'h01));
    expect_bit("corrected event flags in transparent mode", online_ecc_err, 1);
    online_enable = 1'b0;
    tick();
    // A corrected event in the scrub start's own cycle, then an uncorrectable one
    online_scrub  = 1'b1;
    online_enable = 1'b1;
    error_cycle(make_error(1, 0, 'h94, 0, 'h01));
    expect_bit("flag cleared by a scrub start with a corrected event", online_ecc_err, 0);
    online_enable = 1'b0;
    tick();
    online_enable = 1'b1;
    error_cycle(make_error(1, 1, 'h95, 0, 'h03));
    expect_bit("uncorrectable event in the scrub start's cycle", online_ecc_err, 1);
    online_enable = 1'b0;
    tick();
    online_scrub  = 1'b0;
    online_enable = 1'b1;
    tick();
    online_enable = 1'b0;
    capture_cycle();
  endtask

  task automatic case_inject();
    amb_ecc_inject_t first;
    amb_ecc_inject_t second;
    phase = "injection";
    first = make_inject(Lanes - 1, 2'b11, 3, LaneBits - 1);
    second = make_inject(0, 2'b01, CheckW, 0);
    arm = 1'b1;
    arm_inject = first;
    tick();
    expect_bit("armed", inject_armed, 1);
    expect_bit("armed lane and positions", inject == first, 1);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0100}, "state armed");
    inject_taken = 1'b1;
    tick();
    expect_bit("disarmed when taken", inject_armed, 0);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b1000}, "state taken");
    arm = 1'b1;
    arm_inject = second;
    tick();
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0100}, "new arm clears taken");
    expect_bit("second arm's positions", inject == second, 1);
    // A write with no valid position disarms, and like every write it clears taken
    inject_taken = 1'b1;
    tick();
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b1000}, "taken again");
    arm = 1'b1;
    arm_inject = make_inject(1, 2'b00, 1, 2);
    tick();
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0000}, "disarmed");
    arm = 1'b1;
    arm_inject = first;
    tick();
    // Taken and a new arm in one cycle: the new arm stands
    inject_taken = 1'b1;
    arm = 1'b1;
    arm_inject = second;
    tick();
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0100}, "arm over taken");
    expect_bit("arm over taken positions", inject == second, 1);
    // Taken and a disarm in one cycle: the disarm stands
    inject_taken = 1'b1;
    arm = 1'b1;
    arm_inject = '0;
    tick();
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0000}, "disarm over taken");
    // Position 1 alone arms
    arm = 1'b1;
    arm_inject = make_inject(0, 2'b10, 0, 5);
    tick();
    expect_bit("position 1 alone arms", inject_armed, 1);
  endtask

  task automatic case_reset();
    phase = "reset under traffic";
    online_enable = 1'b1;
    error_cycle(make_error(0, 1, 'h71, 0, 'h09));
    error_cycle(make_error(1, 0, 'h72, 0, 'h0A));
    capture_cycle();
    error_cycle(make_error(0, 0, 'h73, 0, 'h0C));
    arm = 1'b1;
    arm_inject = make_inject(0, 2'b01, 1, 0);
    ecc_event = make_error(0, 1, 'h74, 0, 'h0E);
    @(posedge clk);
    #12;
    rst_n = 1'b0;
    #5;
    expect_bit("ecc_valid in reset", ecc_valid, 0);
    expect_bit("armed in reset", inject_armed, 0);
    expect_bit("sticky in reset", online_ecc_err, 0);
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    // An error in the first cycle after reset is taken. The enable is still high, which the
    // collar sees as a start.
    error_cycle(make_error(0, 0, 'h75, 0, 'h06));
    expect_bit("error in the first cycle after reset", ecc_valid, 1);
    expect_word(WIN_ECC_STATE, {25'd0, 3'(Shape.ecc), 4'b0001}, "state after reset");
    expect_word(WIN_ECC_FUNC_REC, '0, "snapshot after reset");
    expect_word(WIN_ECC_FUNC_COUNT, '0, "counts after reset");
    expect_word(WIN_ECC_ONLINE_REC, '0, "online snapshot after reset");
    online_enable = 1'b0;
    tick();
  endtask

  // RANDOM TRAFFIC
  // Errors of both sources, captures, starts and stops, arms and taken pulses, with the model
  // checking every cycle. Taken comes only while armed, as the port promises.
  task automatic random_traffic(input int unsigned cycles);
    phase = "random";
    for (int unsigned i = 0; i < cycles; i++) begin
      if ($urandom_range(99) < 40) begin
        ecc_event = make_error(
            $urandom_range(
                99
            ) < 30,
            $urandom_range(
                99
            ) < 35,
            $urandom_range(
                (1 << AddrW) - 1
            ),
            $urandom_range(
                Lanes - 1
            ),
            $urandom_range(
                (1 << CheckW) - 1)
        );
      end
      capture = $urandom_range(99) < 4;
      if ($urandom_range(99) < 2) begin
        online_enable = !online_enable;
        if (online_enable) online_scrub = $urandom_range(1) == 1;
      end
      if ($urandom_range(99) < 3) begin
        arm = 1'b1;
        arm_inject = make_inject(
            $urandom_range(
                Lanes - 1
            ),
            2'($urandom_range(
                3
            )),
            $urandom_range(
                LaneBits - 1
            ),
            $urandom_range(
                LaneBits - 1)
        );
      end
      inject_taken = armed && ($urandom_range(99) < 10);
      if ($urandom_range(999) < 3) ce_threshold = 16'($urandom_range(6));
      tick();
    end
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    online_enable = 1'b0;
    online_scrub = 1'b0;
    ce_threshold = '0;
    rd_addr = '0;
    idle_inputs();
    apply_reset();
    case_fill();
    case_overwrite();
    case_overflow();
    case_capture_meets_error();
    case_threshold();
    case_online_start();
    case_scrub();
    case_inject();
    case_saturation();
    case_reset();
    random_traffic(RANDOM_CYCLES);
    tick();
    tick();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_amb_ecc_report shape %0d: %0d checks over %0d cycles", SHAPE_SEL,
               checks, cycle);
      $finish;
    end else begin
      $display("TEST FAILED tb_amb_ecc_report shape %0d: %0d errors in %0d checks", SHAPE_SEL,
               errors, checks);
      $fatal(1);
    end
  end

endmodule
