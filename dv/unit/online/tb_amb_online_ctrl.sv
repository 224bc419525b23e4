// Online controller unit test: enables, stop drain, first error and the pass roll-up.
module tb_amb_online_ctrl;
  import amb_pkg::*;

  localparam amb_cfg_t Cfg = amb_build(BUILD_DEFAULT);
  localparam int unsigned N = int'(Cfg.num_collars);
  localparam logic [MAX_COLLARS-1:0] BuildMask = MAX_COLLARS'((65'd1 << N) - 65'd1);
  // The enable's trip out and the busy flag's trip back, with the collar's registers
  localparam int unsigned MinDrain = 2 * int'(Cfg.link_stages) + 2;

  logic clk;
  logic rst_n;
  logic cmd_start;
  logic cmd_stop;
  logic [15:0] rate;
  logic [7:0] steal_threshold;
  logic scrub;
  logic [MAX_COLLARS-1:0] mask;
  logic enabled;
  logic [MAX_COLLARS-1:0] collar_en;
  amb_online_ctl_t ctl;
  logic [MAX_COLLARS-1:0] collar_busy;
  logic [MAX_COLLARS-1:0] collar_err;
  logic [MAX_COLLARS-1:0] collar_pass;
  logic error;
  logic [COLLAR_ID_W-1:0] first_collar;
  logic [15:0] passes;
  logic evt_online_err;

  amb_online #(
      .CFG(Cfg)
  ) u_online (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_start      (cmd_start),
      .cmd_stop       (cmd_stop),
      .rate           (rate),
      .steal_threshold(steal_threshold),
      .scrub          (scrub),
      .mask           (mask),
      .enabled        (enabled),
      .collar_en      (collar_en),
      .ctl            (ctl),
      .collar_busy    (collar_busy),
      .collar_err     (collar_err),
      .collar_pass    (collar_pass),
      .error          (error),
      .first_collar   (first_collar),
      .passes         (passes),
      .evt_online_err (evt_online_err)
  );

  int unsigned errors;
  int unsigned events;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) if (rst_n && evt_online_err) events++;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
`ifdef AMB_FAIL_FAST
      $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
    end
  endtask

  task automatic tick(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_start();
    @(negedge clk);
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;
  endtask

  task automatic pulse_stop();
    @(negedge clk);
    cmd_stop = 1'b1;
    @(negedge clk);
    cmd_stop = 1'b0;
  endtask

  task automatic passes_for(logic [MAX_COLLARS-1:0] which, int unsigned cycles);
    @(negedge clk);
    collar_pass = which;
    tick(cycles);
    collar_pass = '0;
    tick(6);
  endtask

  initial begin
    int unsigned waited;
    errors = 0;
    events = 0;
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    cmd_start = 1'b0;
    cmd_stop = 1'b0;
    rate = 16'd16;
    steal_threshold = 8'd4;
    scrub = 1'b0;
    mask = '0;
    collar_busy = '0;
    collar_err = '0;
    collar_pass = '0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
    check(!enabled && collar_en == '0 && !ctl.enable, "idle after reset");

    // A stop while idle does nothing
    pulse_stop();
    tick(2);
    check(!enabled, "stop while idle");

    // Start latches the shadows, masked to the build's collars
    mask = '1;
    rate = 16'd3;
    steal_threshold = 8'd7;
    scrub = 1'b1;
    pulse_start();
    rate = 16'd99;
    steal_threshold = 8'd1;
    scrub = 1'b0;
    mask = '0;
    tick(1);
    check(enabled && ctl.enable, "enabled after start");
    check(collar_en == BuildMask, $sformatf("collar enables %h", collar_en));
    check(ctl.rate == 16'd3 && ctl.steal_threshold == 8'd7 && ctl.scrub,
          "rate, threshold and mode latched");
    collar_busy = BuildMask;

    // Passes are summed over collars; collars outside the build do not count
    passes_for(MAX_COLLARS'(64'h0010_0000_0000_8009), 1);
    check(passes == 16'd3, $sformatf("passes %0d, expected 3", passes));
    passes_for(BuildMask, 5);
    check(passes == 16'd83, $sformatf("passes %0d, expected 83", passes));

    // First error: the lowest of those rising together, and one event per collar's first error
    @(negedge clk);
    collar_err[5] = 1'b1;
    collar_err[2] = 1'b1;
    tick(3);
    check(error && first_collar == 6'd2, $sformatf("first collar %0d", first_collar));
    @(negedge clk);
    collar_err[1] = 1'b1;
    tick(3);
    check(first_collar == 6'd2, "first collar kept");
    check(events == 2, $sformatf("%0d error events, expected 2", events));

    // A start while enabled changes nothing
    pulse_start();
    tick(2);
    check(error && passes == 16'd83, "start while enabled ignored");

    // Stop: enables drop at once, the controller stays enabled until every collar is released
    pulse_stop();
    check(collar_en == '0 && !ctl.enable && enabled, "stop drops the enables");
    tick(30);
    check(enabled, "released while a collar was busy");
    @(negedge clk);
    collar_busy = '0;
    waited = 0;
    while (enabled && waited < 50) begin
      tick(1);
      waited++;
    end
    check(!enabled && waited <= 2, $sformatf("released %0d cycles after busy fell", waited));

    // A stop right after a start waits at least for the round trip, even with busy low
    mask = BuildMask;
    pulse_start();
    check(!error && passes == 16'd0 && first_collar == '0, "start clears the roll-up");
    pulse_stop();
    waited = 0;
    while (enabled && waited < 50) begin
      tick(1);
      waited++;
    end
    check(waited >= MinDrain, $sformatf(
          "released after %0d cycles, round trip %0d", waited, MinDrain));

    // Errors still high from the last run are not new errors; a fresh rise is
    pulse_start();
    tick(4);
    check(!error, "stale collar error taken as new");
    @(negedge clk);
    collar_err = '0;
    tick(2);
    collar_err[9] = 1'b1;
    tick(3);
    check(error && first_collar == 6'd9, "error after the stale one cleared");

    // The pass count saturates
    passes_for(BuildMask, 4200);
    check(passes == 16'hFFFF, $sformatf("passes %h, expected saturated", passes));
    pulse_stop();
    tick(20);

    // Reset in the middle of a run
    pulse_start();
    tick(3);
    rst_n = 1'b0;
    tick(2);
    check(!enabled && collar_en == '0, "reset drops the run");
    rst_n = 1'b1;
    tick(2);
    check(!enabled, "idle after the reset");

    if (errors == 0) $display("PASS tb_amb_online_ctrl");
    else $display("FAIL tb_amb_online_ctrl: %0d errors", errors);
    $finish;
  end

endmodule
