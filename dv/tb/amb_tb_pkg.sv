// Drivers, scoreboard, environment and test base of the top-level testbench.
//
// A test is a class derived from amb_test_base that overrides run(). A test file provides
// `function automatic amb_test_base <file>_test_create(string name)` returning null for a name it
// does not know (access_tests.svh: amb_access_test_create, march_tests.svh: amb_march_test_create);
// both files are included by amb_tests_pkg, which may also import model packages. Before run() the
// top sets env, cfg, build, seed and name and powers the block up (skipped when manual_power is
// set). A test fails on any amb_report::error(), an assertion, the watchdog, or when it made no
// check at all. Register helpers take a `via` argument (VIA_APB or VIA_TAP) and leave the error
// response of the last access in last_err.
package amb_tb_pkg;
  import amb_pkg::*;
  import amb_model_pkg::*;

  // remote_bitbang server (amb_bitbang.c)
  import "DPI-C" function int amb_bitbang_open(input string port_file);
  import "DPI-C" function int amb_bitbang_next(input int tdo);
  import "DPI-C" function void amb_bitbang_close();

  localparam logic [15:0] TB_REG_FIFO_HEAD_REPEAT = 16'h0824;

  typedef enum {
    VIA_APB,
    VIA_TAP
  } amb_via_e;

  // REPORTING
  class amb_report;
    static int unsigned errors = 0;
    static int unsigned checks = 0;
    static string first_error = "";
    static bit verbose = 0;

    static function void error(string msg);
      if (errors == 0) first_error = msg;
      errors++;
      $display("ERROR %0t ps: %s", $time, msg);
    endfunction

    static function void check(bit cond, string msg);
      checks++;
      if (!cond) error(msg);
    endfunction

    static function void info(string msg);
      $display("INFO %0t ps: %s", $time, msg);
    endfunction

    static function void debug(string msg);
      if (verbose) $display("DEBUG %0t ps: %s", $time, msg);
    endfunction
  endclass

  // APB MASTER
  class amb_apb_driver;
    virtual amb_tb_if vif;
    int unsigned idle_max = 2;  // random idle cycles ahead of a transfer
    int unsigned wait_limit = 20000;  // wait states until the transfer counts as hung
    int unsigned transfers = 0;
    longint unsigned last_access_cycle;  // cycle of the access phase that completed

    function new(virtual amb_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle_pins();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Pins change at the falling clock edge and are sampled 1 ps later, which is what the
    // next rising edge sees. With idle = -1 the idle cycles are random.
    task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            input int idle = -1);
      int unsigned idles;
      int unsigned waits;
      idles = (idle < 0) ? $urandom_range(idle_max, 0) : idle;
      repeat (idles) begin
        @(negedge vif.clk);
        idle_pins();
      end

      // Setup phase
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'($urandom);
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'($urandom);

      // Access phase
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waits = 0;
      forever begin
        #1;
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > wait_limit) begin
          amb_report::error($sformatf(
                            "APB transfer to 0x%04h hung, PREADY low for %0d cycles", addr, waits));
          break;
        end
        @(negedge vif.clk);
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      last_access_cycle = vif.cycle;
      transfers++;
      @(negedge vif.clk);
      idle_pins();
    endtask

    task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err,
                         input logic [3:0] strb = 4'hF, input int idle = -1);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, err, idle);
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err,
                        input int idle = -1);
      transfer(1'b0, addr, '0, 4'h0, data, err, idle);
    endtask
  endclass

  // JTAG MASTER
  typedef enum {
    TAP_TLR,
    TAP_RTI,
    TAP_UPDATE
  } amb_tap_rest_e;

  // Captured value of REG_ACCESS
  typedef struct {
    bit ready;
    bit error;
    bit rejected;
    bit lost;
    logic [31:0] data;
    logic [NET_OUT_RDATA_LSB-NET_OUT_LOST-2:0] zero;  // bits 25:4
    logic [NET_ACCESS_W-1:0] raw;
  } amb_tap_cap_t;

  // Where a trst_n pulse falls in one TCK cycle
  typedef enum {
    TRST_HIGH_HALF,
    TRST_LOW_HALF,
    TRST_ACROSS_RISE
  } amb_trst_phase_e;

  // IEEE 1149.1 controller states, as a follower of TMS sees them
  typedef enum {
    TS_TEST_LOGIC_RESET,
    TS_RUN_IDLE,
    TS_SELECT_DR,
    TS_CAPTURE_DR,
    TS_SHIFT_DR,
    TS_EXIT1_DR,
    TS_PAUSE_DR,
    TS_EXIT2_DR,
    TS_UPDATE_DR,
    TS_SELECT_IR,
    TS_CAPTURE_IR,
    TS_SHIFT_IR,
    TS_EXIT1_IR,
    TS_PAUSE_IR,
    TS_EXIT2_IR,
    TS_UPDATE_IR
  } amb_tap_state_e;

  // Follows TMS at the pins and counts the cycles spent in each state, whoever drives them
  class amb_tap_follower;
    virtual amb_tb_if vif;
    amb_tap_state_e state = TS_TEST_LOGIC_RESET;
    int unsigned visits[amb_tap_state_e];

    function new(virtual amb_tb_if vif);
      this.vif = vif;
    endfunction

    static function amb_tap_state_e next(input amb_tap_state_e s, input bit tms);
      amb_tap_state_e n;
      case (s)
        TS_TEST_LOGIC_RESET: n = tms ? TS_TEST_LOGIC_RESET : TS_RUN_IDLE;
        TS_RUN_IDLE: n = tms ? TS_SELECT_DR : TS_RUN_IDLE;
        TS_SELECT_DR: n = tms ? TS_SELECT_IR : TS_CAPTURE_DR;
        TS_CAPTURE_DR: n = tms ? TS_EXIT1_DR : TS_SHIFT_DR;
        TS_SHIFT_DR: n = tms ? TS_EXIT1_DR : TS_SHIFT_DR;
        TS_EXIT1_DR: n = tms ? TS_UPDATE_DR : TS_PAUSE_DR;
        TS_PAUSE_DR: n = tms ? TS_EXIT2_DR : TS_PAUSE_DR;
        TS_EXIT2_DR: n = tms ? TS_UPDATE_DR : TS_SHIFT_DR;
        TS_UPDATE_DR: n = tms ? TS_SELECT_DR : TS_RUN_IDLE;
        TS_SELECT_IR: n = tms ? TS_TEST_LOGIC_RESET : TS_CAPTURE_IR;
        TS_CAPTURE_IR: n = tms ? TS_EXIT1_IR : TS_SHIFT_IR;
        TS_SHIFT_IR: n = tms ? TS_EXIT1_IR : TS_SHIFT_IR;
        TS_EXIT1_IR: n = tms ? TS_UPDATE_IR : TS_PAUSE_IR;
        TS_PAUSE_IR: n = tms ? TS_EXIT2_IR : TS_PAUSE_IR;
        TS_EXIT2_IR: n = tms ? TS_UPDATE_IR : TS_SHIFT_IR;
        default: n = tms ? TS_SELECT_DR : TS_RUN_IDLE;
      endcase
      return n;
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.tck or negedge vif.trst_n);
        if (vif.trst_n !== 1'b1) begin
          state = TS_TEST_LOGIC_RESET;
        end else begin
          state = next(state, vif.tms === 1'b1);
          visits[state]++;
        end
      end
    endtask

    function int unsigned count(input amb_tap_state_e s);
      return visits.exists(s) ? visits[s] : 0;
    endfunction
  endclass

  // Drives the TAP and reaches REG_ACCESS and STATUS through the access network. A monitor follows
  // the pins whoever drives them (this driver, a test stepping by hand, OpenOCD), checks every TDO
  // bit of every NETWORK scan against the network model and applies each scan's Update-DR and
  // every TAP reset to the model.
  class amb_tap_driver;
    virtual amb_tb_if vif;
    amb_network_model net;
    amb_tap_rest_e state = TAP_TLR;
    logic [IR_W-1:0] ir = IR_IDCODE;
    int unsigned poll_limit = 400;
    int unsigned polls_last = 0;  // not-ready captures of the last access
    int unsigned accesses = 0;
    logic [NET_KEY_W-1:0] key = NET_ACCESS_KEY;  // key shifted with every start
    event shifted;  // the last bit of a scan was shifted, the controller is in Exit1
    event updated;  // the controller entered Update-DR or Update-IR
    // Scans leave Shift after pause_at bits for pause_len cycles in Pause and return through
    // Exit2, to Shift or, when pause_at is the scan length or more, to Update. 0 never pauses.
    int unsigned pause_at = 0;
    int unsigned pause_len = 1;
    int unsigned pauses = 0;  // pauses taken

    // Monitor state, as seen at the pins
    amb_tap_state_e pin_state = TS_TEST_LOGIC_RESET;
    logic [IR_W-1:0] pin_ir = IR_IDCODE;
    logic [IR_W-1:0] ir_shift = '0;
    bit scan_open = 1'b0;  // a NETWORK capture happened and no Update-DR or reset followed
    amb_net_bits_t scan_in;
    amb_net_bits_t scan_out;
    bit scan_x = 1'b0;  // TDO was not 0 or 1 at a shift edge
    int unsigned rises = 0;  // rising TCK edges the monitor has taken
    event rose;
    int unsigned net_scans = 0;  // NETWORK scans checked and applied
    int unsigned net_bits = 0;  // TDO bits checked
    int unsigned net_resets = 0;  // TAP resets applied to the model
    int access_pos = -1;  // scan bit of REG_ACCESS bit 0 in the last scan of this driver
    int status_pos = -1;

    function new(virtual amb_tb_if vif, int unsigned collars = 1);
      this.vif = vif;
      net = new(collars);
    endfunction

    // MONITOR
    task automatic watch();
      fork
        watch_trst();
        watch_tck();
      join_none
    endtask

    task automatic watch_trst();
      forever begin
        @(negedge vif.trst_n);
        tap_reset("trst_n");
      end
    endtask

    function void tap_reset(input string why);
      if (scan_open) finish_scan(1'b0, why);
      pin_state = TS_TEST_LOGIC_RESET;
      pin_ir = IR_IDCODE;
      net.reset();
      net_resets++;
    endfunction

    task automatic watch_tck();
      amb_tap_state_e next_state;
      forever begin
        @(posedge vif.tck);
        if (vif.trst_n !== 1'b1) begin
          if (pin_state != TS_TEST_LOGIC_RESET || net.sib !== '0) tap_reset("trst_n");
        end else begin
          case (pin_state)
            TS_CAPTURE_DR:
            if (pin_ir == IR_NETWORK) begin
              scan_open = 1'b1;
              scan_in = new[0];
              scan_out = new[0];
              scan_x = 1'b0;
            end
            TS_SHIFT_DR:
            if (scan_open) begin
              if (vif.tdo !== 1'b0 && vif.tdo !== 1'b1) scan_x = 1'b1;
              scan_in = new[scan_in.size() + 1] (scan_in);
              scan_out = new[scan_out.size() + 1] (scan_out);
              scan_in[scan_in.size()-1] = vif.tdi === 1'b1;
              scan_out[scan_out.size()-1] = vif.tdo === 1'b1;
            end
            TS_CAPTURE_IR: ir_shift = IR_W'(1);
            TS_SHIFT_IR: ir_shift = {vif.tdi === 1'b1, ir_shift[IR_W-1:1]};
            default: ;
          endcase
          next_state = amb_tap_follower::next(pin_state, vif.tms === 1'b1);
          // The model takes Update-DR and Update-IR at the rising edge that enters them, half a
          // cycle ahead of the falling edge, so that a driver starting its next scan from Update
          // already sees the new path. A trst_n in that half cycle resets the model anyway.
          if (next_state == TS_UPDATE_DR && scan_open) finish_scan(1'b1, "");
          if (next_state == TS_UPDATE_IR) pin_ir = ir_shift;
          if (next_state == TS_TEST_LOGIC_RESET && pin_state != TS_TEST_LOGIC_RESET)
            tap_reset("Test-Logic-Reset");
          pin_state = next_state;
        end
        rises++;
        ->rose;
      end
    endtask

    // Checks the bits of a NETWORK scan, then applies its Update-DR, or none when a reset cut it
    function void finish_scan(input bit update, input string why);
      string msg;
      scan_open = 1'b0;
      if (scan_x) amb_report::error("TDO unknown at a shift edge of a NETWORK scan");
      amb_report::check(net.check(scan_in, scan_out, msg), $sformatf(
                        "network scan %0d of %0d bits, path %0d (%s)%s: %s", net_scans,
                        scan_out.size(), net.known() ? net.length() : 0, net.config_text(),
                        update ? "" : {", cut by ", why}, msg));
      net_bits += scan_out.size();
      if (update && net.known()) begin
        net.update(scan_in, scan_out);
        if (!net.known())
          amb_report::info($sformatf(
                           "network path unknown after a scan of %0d bits, a TAP reset recovers",
                           scan_in.size()));
      end
      net_scans++;
    endfunction

    // Returns once the monitor has taken the last rising edge
    task automatic sync(input int unsigned mark);
      if (rises == mark) @(rose);
    endtask

    // PIN LEVEL
    // One TCK cycle: TMS and TDI change at the falling edge, TDO is read at the rising edge.
    task automatic tick(input bit tms, input bit tdi, output bit tdo);
      int unsigned mark;
      @(negedge vif.tck);
      vif.tms = tms;
      vif.tdi = tdi;
      mark = rises;
      @(posedge vif.tck);
      tdo = vif.tdo;
      sync(mark);
    endtask

    task automatic step(input bit tms);
      bit unused;
      tick(tms, 1'b0, unused);
    endtask

    // Controller to Test-Logic-Reset by TMS, then Run-Test/Idle
    task automatic tms_reset();
      repeat (5) step(1'b1);
      step(1'b0);
      state = TAP_RTI;
      ir = IR_IDCODE;
    endtask

    task automatic trst_pulse(input int unsigned low_ps = 30000);
      @(negedge vif.tck);
      vif.tms = 1'b1;
      #1000;
      vif.trst_n = 1'b0;
      #(low_ps);
      vif.trst_n = 1'b1;
      state = TAP_TLR;
      ir = IR_IDCODE;
    endtask

    // Called after a reset of the TAP that the driver did not make itself
    function void note_reset();
      state = TAP_TLR;
      ir = IR_IDCODE;
    endfunction

    // A trst_n pulse in the TCK cycle that the last rising edge began: in its high half, between
    // its falling edge and the next rising edge, or low across that rising edge. TMS is high from
    // the pulse on, so a late release still leaves the controller in Test-Logic-Reset. The caller
    // comes straight from a rising edge.
    task automatic trst_in_cycle(input amb_trst_phase_e phase);
      case (phase)
        TRST_HIGH_HALF: #1000;
        TRST_LOW_HALF: begin
          @(negedge vif.tck);
          #1000;
        end
        default: begin
          @(negedge vif.tck);
          #(vif.tck_half_ps - 3000);
        end
      endcase
      vif.tms = 1'b1;
      vif.trst_n = 1'b0;
      if (phase == TRST_ACROSS_RISE) begin
        @(posedge vif.tck);
        #2000;
      end else begin
        #(vif.tck_half_ps - 5000);
      end
      vif.trst_n = 1'b1;
      note_reset();
    endtask

    // trst_n at any moment; TMS stays high until the controller is driven again
    function void trst_low();
      vif.tms = 1'b1;
      vif.trst_n = 1'b0;
    endfunction

    function void trst_high();
      vif.trst_n = 1'b1;
      note_reset();
    endfunction

    // From Run-Test/Idle, Update or Test-Logic-Reset into Capture-DR; returns just after the
    // rising edge that entered it
    task automatic to_capture_dr();
      to_select_dr();
      step(1'b0);
    endtask

    // Rising TCK edges with TMS low, from Test-Logic-Reset, Run-Test/Idle or Update; ends in
    // Run-Test/Idle just after the last edge
    task automatic idle_edges(input int unsigned edges);
      repeat (edges) step(1'b0);
      if (edges != 0) state = TAP_RTI;
    endtask

    // Stretches one low half of the free-running TCK by ps, so every later TCK edge moves by ps
    // against clk
    task automatic tck_stretch(input int unsigned ps);
      int unsigned half = vif.tck_half_ps;
      @(posedge vif.tck);
      #(half / 2);
      vif.tck_half_ps = half + ps;
      @(negedge vif.tck);
      #1;
      vif.tck_half_ps = half;
    endtask

    task automatic to_select_dr();
      case (state)
        TAP_TLR: begin
          step(1'b0);
          step(1'b1);
        end
        TAP_RTI: step(1'b1);
        default: step(1'b1);  // Update-DR or Update-IR straight to Select-DR-Scan
      endcase
    endtask

    // Exit1 to Pause, pause_len cycles there, then Exit2 and on to Update or back to Shift
    task automatic pause(input bit to_update);
      step(1'b0);
      repeat (pause_len - 1) begin
        step(1'b0);
        if (vif.tdo_en !== 1'b0) amb_report::error("TDO enabled in a pause state");
      end
      step(1'b1);
      step(to_update);
      pauses++;
    endtask

    // Shift n bits (scan bit 0 first) from Capture onwards and end in Update. Bits beyond din
    // shift in 0.
    task automatic shift(input int unsigned bits, input amb_net_bits_t din,
                         output amb_net_bits_t dout);
      bit bit_out;
      bit mid_pause;
      dout = new[bits];
      step(1'b0);  // Capture to Shift
      for (int unsigned i = 0; i < bits; i++) begin
        mid_pause = pause_at != 0 && i + 1 == pause_at && i + 1 < bits;
        tick(i == bits - 1 || mid_pause, i < din.size() ? din[i] : 1'b0, bit_out);
        if (vif.tdo_en !== 1'b1) amb_report::error("TDO not enabled in a shift state");
        dout[i] = bit_out;
        if (mid_pause) pause(1'b0);
      end
      ->shifted;
      if (pause_at >= bits) pause(1'b1);
      else step(1'b1);  // Exit1 to Update
      ->updated;
    endtask

    // Scan bits of a value, and the value of the first 64 scan bits
    static function amb_net_bits_t bits_of(input logic [63:0] value, input int unsigned bits);
      amb_net_bits_t result = new[bits];
      foreach (result[i]) result[i] = i < 64 ? value[i] === 1'b1 : 1'b0;
      return result;
    endfunction

    static function logic [63:0] word_of(input amb_net_bits_t bits, input int unsigned from = 0);
      logic [63:0] value = '0;
      for (int unsigned i = 0; i < 64 && from + i < bits.size(); i++) value[i] = bits[from+i];
      return value;
    endfunction

    task automatic ir_scan(input logic [IR_W-1:0] value);
      amb_net_bits_t dout;
      to_select_dr();
      step(1'b1);  // Select-IR-Scan
      step(1'b0);  // Capture-IR
      shift(IR_W, bits_of(64'(value), IR_W), dout);
      amb_report::check(word_of(dout) == 64'b0001, $sformatf(
                        "IR capture 0x%0h, expected 0x1", word_of(dout)));
      state = TAP_UPDATE;
      ir = value;
    endtask

    // A data register scan of any length. With stay_in_update the next scan starts from
    // Update-DR without passing Run-Test/Idle. TCK runs free and TMS stays high there, so the
    // caller must start that scan at once.
    task automatic dr_scan(input int unsigned bits, input amb_net_bits_t din,
                           output amb_net_bits_t dout, input bit stay_in_update = 1'b0);
      to_select_dr();
      step(1'b0);  // Capture-DR
      shift(bits, din, dout);
      state = TAP_UPDATE;
      if (!stay_in_update) begin
        step(1'b0);
        state = TAP_RTI;
      end
    endtask

    task automatic select_ir(input logic [IR_W-1:0] value);
      if (ir != value || pin_ir != value || state == TAP_TLR) ir_scan(value);
    endtask

    // NETWORK SCANS
    // One NETWORK scan of the present path length that loads next into the SIBs on the path and
    // value into REG_ACCESS when it is on the path. Leaves the scan bits of REG_ACCESS bit 0 and
    // STATUS bit 0 in access_pos and status_pos (-1 off the path).
    task automatic net_scan(input amb_net_cfg_t next, input amb_net_access_t value,
                            output amb_net_bits_t dout, input bit stay_in_update = 1'b0);
      amb_net_bits_t din;
      select_ir(IR_NETWORK);
      if (!net.known()) begin
        amb_report::error("network scan with the path unknown, a TAP reset is needed first");
        return;
      end
      din = net.scan_bits(next, value);
      access_pos = net.position(NET_ELEM_ACCESS, 0, 0);
      status_pos = net.position(NET_ELEM_STATUS, 0, 0);
      dr_scan(din.size(), din, dout, stay_in_update);
    endtask

    // A NETWORK scan of any length: the bits of a scan to next and value, cut or extended with
    // fill at the TDI end
    task automatic net_scan_bits(input int unsigned bits, input amb_net_cfg_t next,
                                 input amb_net_access_t value, output amb_net_bits_t dout,
                                 input bit stay_in_update = 1'b0, input bit fill = 1'b0);
      amb_net_bits_t din;
      select_ir(IR_NETWORK);
      din = net.scan_bits(next, value);
      din = new[bits] (din);
      for (int unsigned i = net.length(); i < bits; i++) din[i] = fill;
      access_pos = net.position(NET_ELEM_ACCESS, 0, 0);
      status_pos = net.position(NET_ELEM_STATUS, 0, 0);
      dr_scan(bits, din, dout, stay_in_update);
    endtask

    // Scans until the SIBs hold target. Every scan with the access SIB open captures REG_ACCESS
    // with start 0.
    task automatic configure(input amb_net_cfg_t target, input bit stay_in_update = 1'b0);
      amb_net_bits_t dout;
      int unsigned scans = 0;
      select_ir(IR_NETWORK);
      while (!net.reached(target)) begin
        if (scans == 4) begin
          amb_report::error($sformatf("network not at its target after 4 scans: %s",
                                      net.config_text()));
          break;
        end
        net_scan(net.step_toward(target), '0, dout, stay_in_update);
        scans++;
      end
    endtask

    // NETWORK selected and the access SIB open, so that the next scan has REG_ACCESS on its path
    // and captures it. Other SIBs stay as they are. Opening takes one scan of the path as it
    // stands, which captures nothing of REG_ACCESS.
    task automatic select_access(input bit stay_in_update = 1'b0);
      select_ir(IR_NETWORK);
      if (!net.access_on())
        configure(net.with_roots(net.sib[NET_SIB_COLLAR], net.sib[NET_SIB_STATUS], 1'b1),
                  stay_in_update);
    endtask

    // REGISTER ACCESS
    function amb_tap_cap_t decode(input amb_net_access_t value);
      amb_tap_cap_t cap;
      cap.ready = value[NET_OUT_READY];
      cap.error = value[NET_OUT_ERROR];
      cap.rejected = value[NET_OUT_REJECTED];
      cap.lost = value[NET_OUT_LOST];
      cap.data = value[NET_OUT_RDATA_LSB+:32];
      cap.zero = value[NET_OUT_RDATA_LSB-1:NET_OUT_LOST+1];
      cap.raw = value;
      return cap;
    endfunction

    function amb_net_access_t encode(input bit start, input bit write, input logic [15:0] addr,
                                     input logic [31:0] wdata);
      return amb_network_model::payload(start, write, addr, wdata, key);
    endfunction

    // REG_ACCESS out of the TDO bits of the last scan of this driver
    function amb_tap_cap_t access_cap(input amb_net_bits_t dout);
      amb_net_access_t value = '0;
      if (access_pos >= 0)
        for (int unsigned i = 0; i < NET_ACCESS_W; i++)
          if (access_pos + i < dout.size()) value[i] = dout[access_pos+i];
      return decode(value);
    endfunction

    // Scan REG_ACCESS once, opening the access SIB first when it is closed; returns what was
    // captured ahead of the shift
    task automatic access_scan(input bit start, input bit write, input logic [15:0] addr,
                               input logic [31:0] wdata, output amb_tap_cap_t cap,
                               input bit stay_in_update = 1'b0);
      amb_net_bits_t dout;
      select_access(stay_in_update);
      net_scan(net.current(), encode(start, write, addr, wdata), dout, stay_in_update);
      cap = access_cap(dout);
    endtask

    // Poll with start low until a result (ready) or a lost access shows
    task automatic access_poll(output amb_tap_cap_t cap, input bit fast = 1'b1);
      polls_last = 0;
      forever begin
        access_scan(1'b0, 1'b0, '0, '0, cap, fast);
        if (cap.ready || cap.lost) break;
        polls_last++;
        if (polls_last > poll_limit) begin
          amb_report::error($sformatf("TAP access not ready after %0d polls", polls_last));
          break;
        end
      end
      if (state == TAP_UPDATE) begin
        step(1'b0);
        state = TAP_RTI;
      end
    endtask

    // One whole register access. A capture that reports ready ahead of the start would mean a
    // result was left uncollected, which the callers here never do.
    task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           output amb_tap_cap_t cap);
      amb_tap_cap_t prior;
      access_scan(1'b1, write, addr, wdata, prior, 1'b1);
      if (prior.ready || prior.rejected || prior.lost)
        amb_report::error(
            $sformatf("TAP capture ahead of the access to 0x%04h shows 0x%015h", addr, prior.raw));
      access_poll(cap);
      accesses++;
    endtask

    task automatic read_idcode(output logic [31:0] value);
      amb_net_bits_t dout;
      select_ir(IR_IDCODE);
      dr_scan(32, bits_of('0, 32), dout);
      value = word_of(dout)[31:0];
    endtask

    // STATUS through the status SIB, opened first when it is closed. With the access SIB open the
    // scans capture REG_ACCESS too, so a caller reads STATUS with no access outstanding.
    task automatic read_status(output logic [31:0] value);
      amb_net_bits_t dout;
      amb_tap_cap_t cap;
      select_ir(IR_NETWORK);
      if (!net.status_on())
        configure(net.with_roots(net.sib[NET_SIB_COLLAR], 1'b1, net.sib[NET_SIB_ACCESS]));
      net_scan(net.current(), '0, dout);
      value = word_of(dout, status_pos)[31:0];
      if (access_pos >= 0) begin
        cap = access_cap(dout);
        if (cap.ready || cap.lost || cap.rejected)
          amb_report::error($sformatf("STATUS scan took a REG_ACCESS report 0x%015h", cap.raw));
      end
    endtask

    // Every collar result in one scan, opening the collar segment first. Other root SIBs stay
    // as they are.
    task automatic read_results(output logic [NET_RESULT_W-1:0] results[]);
      amb_net_bits_t dout;
      int first[];
      configure(net.all_results(net.sib[NET_SIB_STATUS], net.sib[NET_SIB_ACCESS]));
      first = new[net.collars];
      foreach (first[c]) first[c] = net.position(NET_ELEM_RESULT, c, 0);
      net_scan(net.current(), '0, dout);
      results = new[net.collars];
      foreach (results[c])
        for (int unsigned i = 0; i < NET_RESULT_W; i++) results[c][i] = dout[first[c]+i];
    endtask
  endclass

  // FUNCTIONAL TRAFFIC AND SCOREBOARD
  localparam int unsigned TB_MAX_LANES = 1 << ECC_LANE_W;

  // What a read of one ECC lane must show: no error, a corrected error (data as written), an
  // uncorrectable error (data as stored, see amb_ecc_word_t.flip) or anything (data unchecked)
  typedef enum {
    ECC_FLAGS_CLEAN,
    ECC_FLAGS_CE,
    ECC_FLAGS_UE,
    ECC_FLAGS_ANY
  } amb_ecc_flags_e;

  typedef struct {
    amb_ecc_flags_e lane[TB_MAX_LANES];
    logic [MAX_DATA_W-1:0] flip;  // data bits that an uncorrectable lane returns inverted
  } amb_ecc_word_t;

  typedef struct {
    bit write;
    int unsigned addr;
    logic [MAX_DATA_W-1:0] data;
    logic [MAX_BE_W-1:0] be;
    amb_ecc_flags_e ecc_after;  // state of the lanes this write stores
    logic [MAX_DATA_W-1:0] ecc_flip;
  } amb_func_op_t;

  // Flags a read may and must show
  typedef struct {
    bit ce_must;
    bit ce_may;
    bit ue_must;
    bit ue_may;
  } amb_ecc_expect_t;

  typedef struct {
    longint unsigned due;
    int unsigned addr;
    logic [MAX_DATA_W-1:0] expect_data;
    logic [MAX_DATA_W-1:0] known;
    amb_ecc_expect_t flags;
    bit has_alt;  // 1R1W read that met a write to the same word in its cycle
    logic [MAX_DATA_W-1:0] alt_data;
    logic [MAX_DATA_W-1:0] alt_known;
    amb_ecc_expect_t alt_flags;
  } amb_func_rd_t;

  // One returned read, kept when read_log_on is set
  typedef struct {
    longint unsigned cycle;
    int unsigned addr;
    logic [MAX_DATA_W-1:0] data;
    bit corrected;
    bit uncorrectable;
  } amb_func_read_t;

  // On an ECC shape the driver sees F = shape_func_w data bits and the latency shape_func_lat,
  // and writes whole lanes: a random write sets or clears all byte enables of each lane, and a
  // directed write's byte enables are widened to whole lanes (a lane with any enable set is
  // written whole), with the image following the widened enables. A whole-word collar writes
  // every byte, so its writes are widened to the whole word. Writes on an ECC shape carry
  // random bits above F, which the collar ignores.
  //
  // Every read checks rd_corrected and rd_uncorrectable. They must be 0 on a shape without ECC.
  // On an ECC shape each lane of each word has an expected state (amb_ecc_flags_e): words the
  // driver has no entry for take ecc_unwritten (CLEAN unless a test sets it), a write stores
  // CLEAN in the lanes it writes (or ecc_after of a directed write), and set_ecc_flags() sets
  // lanes until their next write. A read must show corrected when a lane is CE and
  // uncorrectable when one is UE, and neither flag unless a lane allows it; an ANY lane allows
  // both and leaves its data unchecked. forget() clears the entries with the image. With
  // ecc_check cleared the driver checks no flag, and checks data only on reads that return
  // with neither flag set.
  class amb_func_driver;
    virtual amb_tb_if vif;
    int unsigned idx;
    amb_shape_t shape;
    int unsigned words;
    int unsigned width;  // functional data bits
    int unsigned be_w;
    int unsigned lat;  // acceptance to read data
    bit dual;  // 1R1W
    bit ecc;
    int unsigned lanes;  // 1 without ECC
    int unsigned lane_bytes;  // byte enables per lane
    bit whole_word;

    // Traffic knobs
    int unsigned util_pct = 0;  // chance of a new request per port and cycle
    int unsigned write_pct = 50;  // SP only
    int unsigned addr_lo = 0;
    int unsigned addr_hi;  // inclusive
    bit random_be = 1'b1;

    // Wait measurement: cycles from the cycle a request is presented to its acceptance
    longint unsigned rd_present;
    longint unsigned wr_present;
    int unsigned worst_wait = 0;
    int unsigned waits_over = 0;  // accepted requests that waited more than wait_limit
    int unsigned wait_limit = 2;
    bit check_waits = 1'b0;  // report every wait over wait_limit as an error

    // 1R1W order: a read and a write of one word presented together are accepted together, and
    // ones presented in different cycles are accepted in presented order. A same-cycle pair then
    // returns the old value only.
    bit check_order = 1'b0;
    int unsigned same_cycle_pairs = 0;
    int unsigned ordered_pairs = 0;

    // ECC flag expectations. A test whose own scoreboard checks the flags clears ecc_check.
    bit ecc_check = 1'b1;
    amb_ecc_flags_e ecc_unwritten = ECC_FLAGS_CLEAN;
    amb_ecc_word_t ecc_word[int unsigned];
    bit read_log_on = 1'b0;
    amb_func_read_t read_log[$];
    int unsigned seen_corrected = 0;  // reads returned with rd_corrected
    int unsigned seen_uncorrectable = 0;

    // Shadow of the memory, per byte known or not
    logic [MAX_DATA_W-1:0] mem[int unsigned];
    logic [MAX_BE_W-1:0] mem_known[int unsigned];
    longint unsigned mem_written[int unsigned];  // cycle of the last accepted write
    amb_func_rd_t rd_expect[$];
    amb_func_op_t queue[$];  // directed operations, issued ahead of random ones

    // Held requests
    bit rd_held;
    bit wr_held;
    amb_func_op_t rd_op;
    amb_func_op_t wr_op;

    // Counters
    int unsigned reads = 0;
    int unsigned writes = 0;
    int unsigned checked = 0;
    int unsigned checked_known = 0;  // checked reads with at least one known bit
    longint unsigned first_accept_cycle = 0;
    bit accepted_any = 1'b0;
    logic [MAX_DATA_W-1:0] last_rd_data;

    function new(virtual amb_tb_if vif, int unsigned idx, amb_shape_t shape);
      this.vif = vif;
      this.idx = idx;
      this.shape = shape;
      words = int'(shape.words);
      width = shape_func_w(shape);
      be_w = shape_func_be_w(shape);
      lat = shape_func_lat(shape);
      dual = (shape.port == PORT_1R1W);
      ecc = shape_has_ecc(shape);
      lanes = shape_lanes(shape);
      lane_bytes = ecc ? ecc_data_w(shape.ecc) / 8 : be_w;
      whole_word = shape.whole_word;
      addr_hi = words - 1;
    endfunction

    function logic [MAX_BE_W-1:0] be_mask();
      return MAX_BE_W'((MAX_BE_W'(1) << be_w) - 1);
    endfunction

    // Byte enables of one lane
    function logic [MAX_BE_W-1:0] lane_be(input int unsigned lane);
      return MAX_BE_W'(((MAX_BE_W'(1) << lane_bytes) - 1) << (lane * lane_bytes));
    endfunction

    // The enables a write takes effect with: whole lanes on ECC, every byte on whole-word
    function logic [MAX_BE_W-1:0] widen_be(input logic [MAX_BE_W-1:0] be);
      logic [MAX_BE_W-1:0] wide = '0;
      if (whole_word) return be_mask();
      if (!ecc) return be & be_mask();
      for (int unsigned l = 0; l < lanes; l++) if ((be & lane_be(l)) != 0) wide |= lane_be(l);
      return wide;
    endfunction

    function bit lane_written(input logic [MAX_BE_W-1:0] be, input int unsigned lane);
      return (be & lane_be(lane)) != 0;
    endfunction

    // ECC FLAG EXPECTATIONS
    function amb_ecc_word_t ecc_entry(input int unsigned addr);
      amb_ecc_word_t entry;
      if (ecc_word.exists(addr)) return ecc_word[addr];
      foreach (entry.lane[l]) entry.lane[l] = ecc_unwritten;
      entry.flip = '0;
      return entry;
    endfunction

    // Lanes of the mask read as what until their next write; flip gives the data bits that an
    // uncorrectable lane returns inverted (as stored). Only on an ECC shape.
    function void set_ecc_flags(input int unsigned addr, input logic [TB_MAX_LANES-1:0] lane_mask,
                                input amb_ecc_flags_e what,
                                input logic [MAX_DATA_W-1:0] flip = '0);
      amb_ecc_word_t entry;
      if (!ecc) begin
        amb_report::error($sformatf("collar %0d: ECC flags set on a collar without ECC", idx));
        return;
      end
      entry = ecc_entry(addr);
      for (int unsigned l = 0; l < lanes; l++) begin
        logic [MAX_DATA_W-1:0] bits = lane_bits(l);
        if (!lane_mask[l]) continue;
        entry.lane[l] = what;
        entry.flip = (entry.flip & ~bits) | (flip & bits);
      end
      ecc_word[addr] = entry;
    endfunction

    function logic [MAX_DATA_W-1:0] lane_bits(input int unsigned lane);
      return be_bits(lane_be(lane));
    endfunction

    // What a read of the word must show, with the data bits it returns inverted and the bits
    // left unchecked
    function amb_ecc_expect_t ecc_expect(input int unsigned addr,
                                         output logic [MAX_DATA_W-1:0] flip,
                                         output logic [MAX_DATA_W-1:0] unchecked);
      amb_ecc_expect_t e;
      amb_ecc_word_t entry;
      e = '{default: 1'b0};
      flip = '0;
      unchecked = '0;
      if (!ecc) return e;
      entry = ecc_entry(addr);
      for (int unsigned l = 0; l < lanes; l++) begin
        case (entry.lane[l])
          ECC_FLAGS_CE: begin
            e.ce_must = 1'b1;
            e.ce_may  = 1'b1;
          end
          ECC_FLAGS_UE: begin
            e.ue_must = 1'b1;
            e.ue_may = 1'b1;
            flip |= entry.flip & lane_bits(l);
          end
          ECC_FLAGS_ANY: begin
            e.ce_may = 1'b1;
            e.ue_may = 1'b1;
            unchecked |= lane_bits(l);
          end
          default: ;
        endcase
      end
      return e;
    endfunction

    // A write stores ecc_after in the lanes it writes
    function void ecc_apply_write(input amb_func_op_t op);
      amb_ecc_word_t entry;
      if (!ecc) return;
      entry = ecc_entry(op.addr);
      for (int unsigned l = 0; l < lanes; l++) begin
        logic [MAX_DATA_W-1:0] bits = lane_bits(l);
        if (!lane_written(op.be, l)) continue;
        entry.lane[l] = op.ecc_after;
        entry.flip = (entry.flip & ~bits) | (op.ecc_flip & bits);
      end
      ecc_word[op.addr] = entry;
    endfunction

    function string flag_text(input bit must, input bit may);
      string text = "0";
      if (must) text = "1";
      else if (may) text = "0 or 1";
      return text;
    endfunction

    function string flags_text(input amb_ecc_expect_t e);
      return {"corrected ", flag_text(e.ce_must, e.ce_may), ", uncorrectable ",
              flag_text(e.ue_must, e.ue_may)};
    endfunction

    function bit flags_ok(input amb_ecc_expect_t e, input logic corrected,
                          input logic uncorrectable);
      if ($isunknown({corrected, uncorrectable})) return 1'b0;
      if (corrected ? !e.ce_may : e.ce_must) return 1'b0;
      if (uncorrectable ? !e.ue_may : e.ue_must) return 1'b0;
      return 1'b1;
    endfunction

    function logic [MAX_DATA_W-1:0] data_mask();
      return (MAX_DATA_W'(1) << width) - 1;
    endfunction

    function logic [MAX_DATA_W-1:0] be_bits(input logic [MAX_BE_W-1:0] be);
      logic [MAX_DATA_W-1:0] bits;
      for (int k = 0; k < MAX_BE_W; k++) bits[8*k+:8] = {8{be[k]}};
      return bits & data_mask();
    endfunction

    // Contents unknown, e.g. after a test overwrote the memory
    function void forget();
      mem.delete();
      mem_known.delete();
      mem_written.delete();
      ecc_word.delete();
    endfunction

    // The word holds data, with every lane clean, for instance after a test that leaves a known
    // background
    function void preset(input int unsigned addr, input logic [MAX_DATA_W-1:0] data);
      amb_ecc_word_t entry;
      mem[addr] = data & data_mask();
      mem_known[addr] = be_mask();
      if (!ecc) return;
      foreach (entry.lane[l]) entry.lane[l] = ECC_FLAGS_CLEAN;
      entry.flip = '0;
      ecc_word[addr] = entry;
    endfunction

    // A core reset keeps the macro contents, but a write accepted just before it may be lost
    function void forget_recent(input longint unsigned cycles);
      int unsigned recent[$];
      foreach (mem_written[addr]) begin
        if (mem_written[addr] + cycles >= vif.cycle) recent.push_back(addr);
      end
      foreach (recent[i]) begin
        mem.delete(recent[i]);
        mem_known.delete(recent[i]);
        mem_written.delete(recent[i]);
      end
    endfunction

    function logic [MAX_DATA_W-1:0] known_bits(input int unsigned addr);
      return mem_known.exists(addr) ? be_bits(mem_known[addr]) : '0;
    endfunction

    function logic [MAX_DATA_W-1:0] shadow(input int unsigned addr);
      return mem.exists(addr) ? mem[addr] : '0;
    endfunction

    function void apply_write(input amb_func_op_t op);
      logic [MAX_DATA_W-1:0] bits;
      logic [MAX_BE_W-1:0] be;
      be = widen_be(op.be);
      bits = be_bits(be);
      mem[op.addr] = (shadow(op.addr) & ~bits) | (op.data & bits);
      mem_known[op.addr] = (mem_known.exists(op.addr) ? mem_known[op.addr] : '0) | be;
      mem_written[op.addr] = vif.cycle;
      op.be = be;
      ecc_apply_write(op);
    endfunction

    // Random bits above F for an ECC collar to ignore, held with the request
    function logic [MAX_DATA_W-1:0] above_func();
      if (!ecc) return '0;
      return {$urandom, $urandom, $urandom, $urandom, $urandom} & ~data_mask();
    endfunction

    // Byte enables as driven: whole lanes on ECC; a whole-word collar gets them as given, since
    // it ignores them
    function logic [MAX_BE_W-1:0] driven_be(input logic [MAX_BE_W-1:0] be);
      return (ecc && !whole_word) ? widen_be(be) : be & be_mask();
    endfunction

    function amb_func_op_t random_op(input bit write);
      amb_func_op_t op;
      op.write = write;
      op.addr  = $urandom_range(addr_hi, addr_lo);
      for (int k = 0; k < MAX_DATA_W / 32 + 1; k++) op.data[32*k+:32] = $urandom;
      op.data &= data_mask();
      op.data |= above_func();
      op.be = '1;
      if (random_be && ecc && !whole_word) begin
        op.be = '0;
        for (int unsigned l = 0; l < lanes; l++)
          if ($urandom_range(3, 0) != 0) op.be |= lane_be(l);
      end else if (random_be) begin
        for (int k = 0; k < MAX_BE_W; k++) op.be[k] = ($urandom_range(3, 0) != 0);
      end
      op.be = driven_be(op.be);
      op.ecc_after = ECC_FLAGS_CLEAN;
      op.ecc_flip = '0;
      return op;
    endfunction

    // Directed accesses, issued in order ahead of random traffic. On an ECC shape the lanes
    // that the write stores take ecc_after (CLEAN unless a test expects the write to store an
    // error, for instance an armed injection), and ecc_flip as in set_ecc_flags().
    function void push_write(input int unsigned addr, input logic [MAX_DATA_W-1:0] data,
                             input logic [MAX_BE_W-1:0] be = '1,
                             input amb_ecc_flags_e ecc_after = ECC_FLAGS_CLEAN,
                             input logic [MAX_DATA_W-1:0] ecc_flip = '0);
      amb_func_op_t op;
      op.write = 1'b1;
      op.addr = addr;
      op.data = (data & data_mask()) | above_func();
      op.be = driven_be(be);
      op.ecc_after = ecc_after;
      op.ecc_flip = ecc_flip & data_mask();
      if (!ecc && ecc_after != ECC_FLAGS_CLEAN)
        amb_report::error($sformatf("collar %0d: ECC flags expected on a collar without ECC", idx));
      queue.push_back(op);
    endfunction

    function void push_read(input int unsigned addr);
      amb_func_op_t op;
      op.write = 1'b0;
      op.addr = addr;
      op.data = '0;
      op.be = '0;
      op.ecc_after = ECC_FLAGS_CLEAN;
      op.ecc_flip = '0;
      queue.push_back(op);
    endfunction

    function bit idle();
      return (queue.size() == 0) && !rd_held && !wr_held && (rd_expect.size() == 0);
    endfunction

    function void reset_waits();
      worst_wait = 0;
      waits_over = 0;
      same_cycle_pairs = 0;
      ordered_pairs = 0;
    endfunction

    function void note_wait(input string what, input int unsigned addr,
                            input longint unsigned presented);
      int unsigned waited = int'(vif.cycle - presented);
      if (waited > worst_wait) worst_wait = waited;
      if (waited == wait_limit + 1) begin
        waits_over++;
        if (check_waits)
          amb_report::error($sformatf("collar %0d: functional %s of word %0d waited %0d cycles",
                                      idx, what, addr, waited));
      end
    endfunction

    // A request still waiting counts once it passes the limit, so that a port that never
    // accepts shows up too
    function void note_waiting(input bit rd_accept, input bit wr_accept);
      if (rd_held && !rd_accept && int'(vif.cycle - rd_present) == wait_limit + 1) begin
        worst_wait = wait_limit + 1 > worst_wait ? wait_limit + 1 : worst_wait;
        waits_over++;
        if (check_waits)
          amb_report::error($sformatf("collar %0d: functional read of word %0d waits over %0d cycles",
                                      idx, rd_op.addr, wait_limit));
      end
      if (wr_held && !wr_accept && int'(vif.cycle - wr_present) == wait_limit + 1) begin
        worst_wait = wait_limit + 1 > worst_wait ? wait_limit + 1 : worst_wait;
        waits_over++;
        if (check_waits)
          amb_report::error($sformatf("collar %0d: functional write of word %0d waits over %0d cycles",
                                      idx, wr_op.addr, wait_limit));
      end
    endfunction

    // Accepts of one cycle against the order the requests were presented in
    function void check_pair_order(input bit rd_accept, input bit wr_accept);
      if (!dual || !check_order || !rd_held || !wr_held || rd_op.addr != wr_op.addr) return;
      if (rd_present == wr_present) begin
        if (rd_accept != wr_accept)
          amb_report::error($sformatf(
                            "collar %0d: read and write of word %0d presented together, only the %s accepted",
                            idx, rd_op.addr, rd_accept ? "read" : "write"));
        else if (rd_accept) same_cycle_pairs++;
      end else if (rd_accept && !wr_accept && wr_present < rd_present) begin
        amb_report::error($sformatf(
                          "collar %0d: read of word %0d accepted ahead of the write presented %0d cycles before it",
                          idx, rd_op.addr, rd_present - wr_present));
      end else if (wr_accept && !rd_accept && rd_present < wr_present) begin
        amb_report::error($sformatf(
                          "collar %0d: write of word %0d accepted ahead of the read presented %0d cycles before it",
                          idx, wr_op.addr, wr_present - rd_present));
      end else if (rd_accept || wr_accept) begin
        ordered_pairs++;
      end
    endfunction

    function void drop_all();
      queue.delete();
      rd_held = 1'b0;
      wr_held = 1'b0;
      rd_expect.delete();
    endfunction

    function bit next_op(input bit want_write, output amb_func_op_t op);
      // SP takes any directed op; 1R1W takes directed ops of its port kind at the queue head
      if (queue.size() != 0 && (!dual || queue[0].write == want_write)) begin
        op = queue.pop_front();
        return 1'b1;
      end
      if (queue.size() == 0 && util_pct != 0 && $urandom_range(99, 0) < util_pct) begin
        op = random_op(dual ? want_write : ($urandom_range(99, 0) < write_pct));
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void check_return(input amb_func_rsp_t rsp);
      amb_func_rd_t expect_rd;
      logic [MAX_DATA_W-1:0] rd_data;
      bit ok;
      rd_data = rsp.rd_data;
      if (rsp.rd_valid === 1'b1) begin
        last_rd_data = rd_data;
        if (rd_expect.size() == 0 || rd_expect[0].due != vif.cycle) begin
          amb_report::error($sformatf("collar %0d: read data valid with no read due", idx));
          return;
        end
        expect_rd = rd_expect.pop_front();
        if (read_log_on) begin
          amb_func_read_t entry;
          entry.cycle = vif.cycle;
          entry.addr = expect_rd.addr;
          entry.data = rd_data;
          entry.corrected = rsp.rd_corrected === 1'b1;
          entry.uncorrectable = rsp.rd_uncorrectable === 1'b1;
          read_log.push_back(entry);
        end
        if (rsp.rd_corrected === 1'b1) seen_corrected++;
        if (rsp.rd_uncorrectable === 1'b1) seen_uncorrectable++;

        // Data and flags must both match the old value, or on a same-cycle 1R1W pair both the
        // new one. Without ecc_check a read that returns a flag is the test's to check.
        if (!ecc_check && (rsp.rd_corrected !== 1'b0 || rsp.rd_uncorrectable !== 1'b0)) begin
          ok = 1'b1;
        end else begin
          ok = ((rd_data ^ expect_rd.expect_data) & expect_rd.known) == '0 &&
              (!ecc_check || flags_ok(expect_rd.flags, rsp.rd_corrected, rsp.rd_uncorrectable));
          if (!ok && expect_rd.has_alt)
            ok = ((rd_data ^ expect_rd.alt_data) & expect_rd.alt_known) == '0 &&
                (!ecc_check ||
                 flags_ok(expect_rd.alt_flags, rsp.rd_corrected, rsp.rd_uncorrectable));
        end
        checked++;
        if (expect_rd.known != '0) checked_known++;
        // Messages are formatted only on a failure, to save time on every read
        amb_report::checks++;
        if (!ok)
          amb_report::error($sformatf(
                          "collar %0d: read of word %0d returned 0x%0h with corrected %b, uncorrectable %b, expected 0x%0h (known 0x%0h) with %s",
                          idx,
                          expect_rd.addr,
                          rd_data & data_mask(),
                          rsp.rd_corrected,
                          rsp.rd_uncorrectable,
                          expect_rd.expect_data,
                          expect_rd.known,
                          flags_text(expect_rd.flags)
                          ));
        amb_report::checks++;
        if ((rd_data & ~data_mask()) != '0)
          amb_report::error($sformatf("collar %0d: read data above bit %0d not zero", idx, width));
      end else if (rd_expect.size() != 0 && rd_expect[0].due <= vif.cycle) begin
        amb_report::error($sformatf(
                          "collar %0d: read of word %0d missing %0d cycles after accept",
                          idx,
                          rd_expect[0].addr,
                          lat
                          ));
        void'(rd_expect.pop_front());
      end
    endfunction

    task automatic run();
      amb_func_req_t req;
      amb_func_rsp_t rsp;
      amb_func_rd_t expect_rd;
      bit rd_accept;
      bit wr_accept;
      forever begin
        bit rd_was_held;
        bit wr_was_held;
        @(negedge vif.clk);
        rd_was_held = rd_held;
        wr_was_held = wr_held;

        // Reset drops reads in flight, and writes just before it may or may not land
        if (vif.rst_n !== 1'b1) begin
          rd_expect.delete();
          forget_recent(8);
        end

        // Requests: a held request stays until accepted
        if (!rd_held && !wr_held) begin
          amb_func_op_t op;
          if (dual) begin
            if (next_op(1'b0, op)) begin
              rd_op   = op;
              rd_held = 1'b1;
            end
            if (next_op(1'b1, op)) begin
              wr_op   = op;
              wr_held = 1'b1;
            end
          end else if (next_op(1'b0, op)) begin
            if (op.write) begin
              wr_op   = op;
              wr_held = 1'b1;
            end else begin
              rd_op   = op;
              rd_held = 1'b1;
            end
          end
        end else if (dual) begin
          amb_func_op_t op;
          if (!rd_held && next_op(1'b0, op)) begin
            rd_op   = op;
            rd_held = 1'b1;
          end
          if (!wr_held && next_op(1'b1, op)) begin
            wr_op   = op;
            wr_held = 1'b1;
          end
        end
        if (rd_held && !rd_was_held) rd_present = vif.cycle;
        if (wr_held && !wr_was_held) wr_present = vif.cycle;
        req = '0;
        req.rd_valid = rd_held;
        req.rd_addr = MAX_WORD_ADDR_W'(rd_op.addr);
        req.wr_valid = wr_held;
        req.wr_addr = MAX_WORD_ADDR_W'(wr_op.addr);
        req.wr_data = wr_op.data;
        req.wr_be = wr_op.be;
        if (!rd_held) req.rd_addr = MAX_WORD_ADDR_W'($urandom);
        if (!wr_held) begin
          req.wr_addr = MAX_WORD_ADDR_W'($urandom);
          req.wr_data = {$urandom, $urandom, $urandom, $urandom, $urandom};
          req.wr_be   = MAX_BE_W'({$urandom});
        end
        vif.func_req[idx] = req;

        // What the next rising edge sees
        #1;
        rsp = vif.func_rsp[idx];
        if (vif.rst_n !== 1'b1 && (rsp.rd_ready === 1'b1 || rsp.wr_ready === 1'b1))
          amb_report::error($sformatf("collar %0d: functional ready high in reset", idx));
        if (!dual && rsp.rd_ready !== rsp.wr_ready)
          amb_report::error($sformatf("collar %0d: SP read and write ready differ", idx));
        check_return(rsp);
        rd_accept = rd_held && rsp.rd_ready === 1'b1;
        wr_accept = wr_held && rsp.wr_ready === 1'b1;
        check_pair_order(rd_accept, wr_accept);
        note_waiting(rd_accept, wr_accept);
        if (rd_accept) note_wait("read", rd_op.addr, rd_present);
        if (wr_accept) note_wait("write", wr_op.addr, wr_present);
        if (rd_accept) begin
          logic [MAX_DATA_W-1:0] flip;
          logic [MAX_DATA_W-1:0] unchecked;
          expect_rd.due = vif.cycle + lat;
          expect_rd.addr = rd_op.addr;
          expect_rd.flags = ecc_expect(rd_op.addr, flip, unchecked);
          expect_rd.expect_data = shadow(rd_op.addr) ^ flip;
          expect_rd.known = known_bits(rd_op.addr) & ~unchecked;
          expect_rd.has_alt = 1'b0;
          if (wr_accept && wr_op.addr == rd_op.addr) begin
            expect_rd.has_alt = !check_order;
            apply_write(wr_op);
            expect_rd.alt_flags = ecc_expect(rd_op.addr, flip, unchecked);
            expect_rd.alt_data = shadow(rd_op.addr) ^ flip;
            expect_rd.alt_known = known_bits(rd_op.addr) & ~unchecked;
          end
          rd_expect.push_back(expect_rd);
          reads++;
          rd_held = 1'b0;
        end
        if (wr_accept) begin
          if (!(rd_accept && wr_op.addr == rd_op.addr)) apply_write(wr_op);
          writes++;
          wr_held = 1'b0;
        end
        if ((rd_accept || wr_accept) && !accepted_any) begin
          accepted_any = 1'b1;
          first_accept_cycle = vif.cycle;
        end
      end
    endtask

    // Wait until directed operations are done and read data is back
    task automatic wait_idle(input int unsigned max_cycles = 100000);
      int unsigned count = 0;
      while (!idle()) begin
        @(negedge vif.clk);
        count++;
        if (count > max_cycles) begin
          amb_report::error(
              $sformatf("collar %0d: functional traffic not idle after %0d cycles", idx, max_cycles
              ));
          drop_all();
          break;
        end
      end
      repeat (2) @(negedge vif.clk);
    endtask

    // Stop random traffic and let what is held finish
    task automatic stop(input int unsigned max_cycles = 100000);
      util_pct = 0;
      wait_idle(max_cycles);
    endtask
  endclass

  // FUSE ARRAY BACKDOOR AND PORT LOG
  // Tests queue operations on the fuse model here, and the testbench top carries them out at the
  // next falling clock edge. The top also logs every request the array accepts.
  typedef enum {
    FUSE_OP_BLANK,
    FUSE_OP_BURN,
    FUSE_OP_READ_ALL,
    FUSE_OP_READ_LATENCY,
    FUSE_OP_STALL
  } amb_fuse_op_e;

  typedef struct {
    amb_fuse_op_e op;
    int unsigned addr;
    logic [31:0] value;
  } amb_fuse_op_t;

  typedef struct {
    longint unsigned cycle;
    bit write;
    int unsigned addr;
    logic [31:0] wdata;
  } amb_fuse_txn_t;

  class amb_fuse_backdoor;
    static amb_fuse_op_t ops[$];
    static logic [31:0] image[FUSE_WORDS];  // contents at the last FUSE_OP_READ_ALL
    static amb_fuse_txn_t log[$];

    static function void push(amb_fuse_op_e op, int unsigned addr = 0, logic [31:0] value = '0);
      amb_fuse_op_t entry;
      entry.op = op;
      entry.addr = addr;
      entry.value = value;
      ops.push_back(entry);
    endfunction
  endclass

  // FUSE PROGRAMMING FAULTS
  // Per fuse word, the bits that fail to program through the port and stay 0. The testbench top
  // hands them to the fuse model at the next falling clock edge; fuse_faults_sync waits for it.
  class amb_fuse_faults;
    static logic [31:0] mask[int unsigned];
    static bit changed = 1'b0;

    static function void set(int unsigned addr, logic [31:0] bits);
      mask[addr] = (mask.exists(addr) ? mask[addr] : '0) | bits;
      changed = 1'b1;
    endfunction

    static function void clear();
      mask.delete();
      changed = 1'b1;
    endfunction
  endclass

  task automatic fuse_faults_sync(virtual amb_tb_if vif);
    while (amb_fuse_faults::changed) @(negedge vif.clk);
    @(negedge vif.clk);
  endtask

  // ENVIRONMENT
  class amb_env;
    virtual amb_tb_if vif;
    int unsigned build;
    amb_cfg_t cfg;
    int unsigned num_collars;
    amb_apb_driver apb;
    amb_tap_driver tap;
    amb_func_driver func[];

    function new(virtual amb_tb_if vif, int unsigned build, amb_cfg_t cfg);
      this.vif = vif;
      this.build = build;
      this.cfg = cfg;
      num_collars = int'(cfg.num_collars);
      apb = new(vif);
      tap = new(vif, num_collars);
      func = new[num_collars];
      foreach (func[i]) func[i] = new(vif, i, cfg.shape[i]);
    endfunction

    function void init_pins();
      apb.idle_pins();
      vif.tms = 1'b1;
      vif.tdi = 1'b0;
      vif.keyon_req = 1'b0;
      for (int i = 0; i < MAX_COLLARS; i++) vif.func_req[i] = '0;
    endfunction

    // Called once ahead of the test, after the memory models have registered their arrays
    task automatic start_drivers();
      ecc_fill_zero();
      tap.watch();
      foreach (func[i]) begin
        automatic int k = i;
        fork
          func[k].run();
        join_none
      end
    endtask

    task automatic wait_clk(input int unsigned cycles);
      repeat (cycles) @(negedge vif.clk);
    endtask

    // Main and spare-row macros of the ECC collars all 0, the codeword of data 0, whatever the
    // steering. Software writes an ECC memory before it reads it, and this stands in for that,
    // so that reads of words the drivers never wrote show no error. A test that wants other
    // contents fills the arrays again.
    function void ecc_fill_zero();
      for (int unsigned c = 0; c < num_collars; c++) begin
        amb_fault_array array;
        if (!shape_has_ecc(cfg.shape[c])) continue;
        for (int spare = 0; spare < 2; spare++) begin
          array = sram_get(c, spare[0]);
          if (array != null) array.fill('0);
        end
      end
    endfunction

    // Both resets from time 0, TAP released first, then the core
    task automatic power_up(input bit keyon = 1'b0);
      vif.keyon_req = keyon;
      vif.tms = 1'b1;
      wait_clk(4);
      @(negedge vif.tck);
      #1000;
      vif.trst_n = 1'b1;
      tap.note_reset();
      wait_clk(3);
      release_core();
      wait_clk(20);  // fuse load and functional ready
    endtask

    task automatic assert_core_reset();
      vif.rst_n = 1'b0;
    endtask

    // Release at a falling clock edge so the first cycle after reset is well defined
    task automatic release_core();
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task automatic core_reset(input int unsigned cycles = 5);
      @(negedge vif.clk);
      #100;
      vif.rst_n = 1'b0;
      wait_clk(cycles);
      release_core();
    endtask

    function void forget_all();
      foreach (func[i]) func[i].forget();
    endfunction

    // Drive TCK, TMS, TDI and the resets from OpenOCD until it quits. Each pin change is held
    // for five core cycles, so TCK stays below 50 MHz.
    task automatic bitbang_serve(input string port_file, output int unsigned commands);
      int port;
      int code;
      commands = 0;
      port = amb_bitbang_open(port_file);
      if (port <= 0) begin
        amb_report::error($sformatf("remote_bitbang server failed to open (%0d)", port));
        return;
      end
      amb_report::info($sformatf("remote_bitbang client connected on port %0d", port));
      forever begin
        code = amb_bitbang_next(int'(vif.tdo === 1'b1));
        if (code < 0) break;
        commands++;
        if (code < 8) begin
          vif.tck = code[2];
          vif.tms = code[1];
          vif.tdi = code[0];
        end else begin
          vif.trst_n = !code[1];
          if (code[0]) vif.rst_n = 1'b0;
          else if (vif.rst_n !== 1'b1) release_core();
        end
        wait_clk(5);
      end
      amb_bitbang_close();
    endtask

    task automatic stop_traffic();
      foreach (func[i]) func[i].stop();
    endtask

    // FUSE ARRAY
    task automatic fuse_sync();
      while (amb_fuse_backdoor::ops.size() != 0) @(negedge vif.clk);
      @(negedge vif.clk);
    endtask

    task automatic fuse_blank();
      amb_fuse_backdoor::push(FUSE_OP_BLANK);
      fuse_sync();
    endtask

    // Programs the words from address 0 up; programming only sets bits
    task automatic fuse_burn(input bit [31:0] words[$], input int unsigned base = 0);
      foreach (words[w]) amb_fuse_backdoor::push(FUSE_OP_BURN, base + w, words[w]);
      fuse_sync();
    endtask

    task automatic fuse_read(output bit [31:0] words[]);
      amb_fuse_backdoor::push(FUSE_OP_READ_ALL);
      fuse_sync();
      words = new[FUSE_WORDS];
      foreach (words[w]) words[w] = amb_fuse_backdoor::image[w];
    endtask

    task automatic fuse_stall(input int unsigned percent);
      amb_fuse_backdoor::push(FUSE_OP_STALL, 0, 32'(percent));
      fuse_sync();
    endtask
  endclass

  // TEST BASE
  typedef struct {
    amb_fail_t rec;
    bit valid;
  } amb_head_t;

  class amb_test_base;
    amb_env env;
    amb_cfg_t cfg;
    int unsigned build;
    int unsigned seed;
    string name;
    bit manual_power = 1'b0;  // the test releases the resets itself
    bit keyon_strap = 1'b0;  // keyon_req at reset release when the top powers up
    bit last_err;  // error response of the last register access
    amb_tap_cap_t last_cap;  // last TAP capture of a register access
    int unsigned poll_interval = 32;  // cycles between STATUS polls

    virtual task run();
    endtask

    function void check(bit cond, string msg);
      amb_report::check(cond, msg);
    endfunction

    function void error(string msg);
      amb_report::error(msg);
    endfunction

    function void info(string msg);
      amb_report::info(msg);
    endfunction

    task automatic wait_clk(input int unsigned cycles);
      env.wait_clk(cycles);
    endtask

    // REGISTER ACCESS
    task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                             input amb_via_e via = VIA_APB, input logic [3:0] strb = 4'hF);
      if (via == VIA_APB) begin
        env.apb.write(addr, data, last_err, strb);
      end else begin
        if (strb != 4'hF) error("TAP register writes have no byte strobes");
        env.tap.access(1'b1, addr, data, last_cap);
        last_err = last_cap.error;
      end
    endtask

    task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                            input amb_via_e via = VIA_APB);
      if (via == VIA_APB) begin
        env.apb.read(addr, data, last_err);
      end else begin
        env.tap.access(1'b0, addr, '0, last_cap);
        last_err = last_cap.error;
        data = last_cap.data;
      end
    endtask

    task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                              input logic [31:0] mask = '1, input amb_via_e via = VIA_APB,
                              input string what = "");
      logic [31:0] value;
      reg_read(addr, value, via);
      check(!last_err, $sformatf(
            "read of 0x%04h %s through %s answered an error", addr, what, via.name()));
      check((value & mask) == (expected & mask), $sformatf(
            "register 0x%04h %s through %s reads 0x%08h, expected 0x%08h (mask 0x%08h)",
            addr,
            what,
            via.name(),
            value,
            expected,
            mask
            ));
    endtask

    // Write that must be accepted
    task automatic reg_write_ok(input logic [15:0] addr, input logic [31:0] data,
                                input amb_via_e via = VIA_APB);
      reg_write(addr, data, via);
      check(!last_err, $sformatf(
            "write of 0x%08h to 0x%04h through %s answered an error", data, addr, via.name()));
    endtask

    task automatic command(input amb_cmd_e cmd, input amb_via_e via = VIA_APB);
      reg_write(REG_CMD, 32'(cmd), via);
    endtask

    // RUNS
    task automatic set_group(input int unsigned g, input bit enable,
                             input logic [PROG_ID_W-1:0] prog = PROG_MARCH_CM,
                             input amb_mode_e mode = MODE_REPAIRED, input bit diag = 1'b0,
                             input logic [31:0] timeout = 0, input amb_via_e via = VIA_APB);
      logic [31:0] value;
      value = 32'(enable) | (32'(prog) << 4) | (32'(mode) << 8) | (32'(diag) << 10);
      reg_write_ok(REG_GROUP_CFG + 16'(8 * g), value, via);
      reg_write_ok(REG_GROUP_TIMEOUT + 16'(8 * g), timeout, via);
    endtask

    // Enable exactly the groups in the mask with one program and mode
    task automatic set_groups(input logic [MAX_GROUPS-1:0] mask,
                              input logic [PROG_ID_W-1:0] prog = PROG_MARCH_CM,
                              input amb_mode_e mode = MODE_REPAIRED, input bit diag = 1'b0,
                              input amb_via_e via = VIA_APB);
      for (int unsigned g = 0; g < int'(cfg.num_groups); g++)
        set_group(g, mask[g], prog, mode, diag, 0, via);
    endtask

    task automatic start_run(input amb_via_e via = VIA_APB);
      command(CMD_RUN, via);
      check(!last_err, $sformatf("RUN through %s rejected", via.name()));
    endtask

    // Poll STATUS until the run is over; pass is STATUS.PASS
    task automatic wait_done(input longint unsigned max_cycles, output bit pass,
                             input amb_via_e via = VIA_APB);
      logic [31:0] status;
      longint unsigned start;
      start = env.vif.cycle;
      forever begin
        reg_read(REG_STATUS, status, via);
        if (!status[ST_BUSY] && status[ST_DONE]) break;
        if (env.vif.cycle - start > max_cycles) begin
          error($sformatf("run not done after %0d cycles (STATUS 0x%08h)", max_cycles, status));
          break;
        end
        wait_clk(poll_interval);
      end
      pass = status[ST_PASS];
      env.forget_all();
    endtask

    task automatic run_and_wait(input longint unsigned max_cycles, output bit pass,
                                input amb_via_e via = VIA_APB);
      start_run(via);
      wait_done(max_cycles, pass, via);
    endtask

    // PROGRAMS
    // Element text: order (up, down, any) then operations r0 r1 w0 w1 i0 i1 hr0 hr1 hw0 hw1,
    // or the single word "pause".
    function amb_elem_t parse_elem(input string text);
      amb_elem_t elem;
      string words[$];
      string word;
      int unsigned nops;
      elem = '0;
      word = "";
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == " ") begin
          if (word.len() != 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(text[i])};
        end
      end
      if (words.size() == 1 && words[0] == "pause") begin
        elem.ops[0].kind = OP_PAUSE;
        return elem;
      end
      if (words.size() < 2 || words.size() > ELEM_OPS + 1) begin
        error($sformatf("bad element text '%s'", text));
        return elem;
      end
      case (words[0])
        "up": elem.order = ORDER_UP;
        "down": elem.order = ORDER_DOWN;
        "any": elem.order = ORDER_EITHER;
        default: error($sformatf("bad order in element '%s'", text));
      endcase
      nops = words.size() - 1;
      elem.last_op = OP_IDX_W'(nops - 1);
      for (int unsigned k = 0; k < nops; k++) begin
        string op;
        op = words[k+1];
        elem.ops[k].pol = (op[op.len()-1] == "1");
        case (op.substr(
            0, op.len() - 2
        ))
          "r": elem.ops[k].kind = OP_READ;
          "w": elem.ops[k].kind = OP_WRITE;
          "i": elem.ops[k].kind = OP_INV_WRITE;
          "hr": elem.ops[k].kind = OP_HAMMER_READ;
          "hw": elem.ops[k].kind = OP_HAMMER_WRITE;
          default: error($sformatf("bad operation '%s' in element '%s'", op, text));
        endcase
      end
      return elem;
    endfunction

    // Load elements at store index base and point user program k (program id 8 + k) at them
    task automatic load_program(input int unsigned k, input int unsigned base,
                                input string elems[$], input amb_bg_e bg = BG_SOLID,
                                input amb_via_e via = VIA_APB);
      amb_elem_t elem;
      foreach (elems[e]) begin
        elem = parse_elem(elems[e]);
        elem.bg = bg;
        reg_write_ok(REG_PROG_DESC_LO + 16'(8 * (base + e)), 32'(elem.ops), via);
        reg_write_ok(REG_PROG_DESC_HI + 16'(8 * (base + e)), elem_hi_word(elem), via);
      end
      reg_write_ok(REG_PROG_TABLE + 16'(4 * k), 32'(base) | (32'(elems.size() - 1) << 8), via);
    endtask

    // FAILURE FIFO
    task automatic fifo_count(output int unsigned count, input amb_via_e via = VIA_APB);
      logic [31:0] value;
      reg_read(REG_FIFO_STATUS, value, via);
      count = value[7:0];
    endtask

    // Non-destructive read of the head record
    task automatic fifo_head(output amb_head_t head, input amb_via_e via = VIA_APB);
      logic [ 31:0] info_word;
      logic [ 31:0] addr_word;
      logic [ 31:0] repeat_word;
      logic [159:0] bits;
      reg_read(REG_FIFO_HEAD_INFO, info_word, via);
      reg_read(REG_FIFO_HEAD_ADDR, addr_word, via);
      reg_read(TB_REG_FIFO_HEAD_REPEAT, repeat_word, via);
      for (int k = 0; k < 5; k++) begin
        logic [31:0] word;
        reg_read(REG_FIFO_HEAD_BITS + 16'(4 * k), word, via);
        bits[32*k+:32] = word;
      end
      head.valid = info_word[31];
      head.rec = '0;
      head.rec.collar = info_word[5:0];
      head.rec.elem = info_word[12:8];
      head.rec.op = info_word[18:16];
      head.rec.addr = addr_word[16:0];
      head.rec.first_repeat = repeat_word[15:0];
      head.rec.fail_bits = bits[MAX_IO_W-1:0];
    endtask

    task automatic fifo_pop(input amb_via_e via = VIA_APB);
      reg_write(REG_FIFO_POP, 32'h1, via);
    endtask

    // Read and pop until empty or max records
    task automatic fifo_drain(ref amb_fail_t recs[$], input amb_via_e via = VIA_APB,
                              input int unsigned max = 100000);
      amb_head_t head;
      for (int unsigned n = 0; n < max; n++) begin
        fifo_head(head, via);
        if (!head.valid) break;
        recs.push_back(head.rec);
        fifo_pop(via);
        check(!last_err, "POP of a valid head answered an error");
      end
    endtask

    function string rec_text(input amb_fail_t rec);
      return $sformatf(
          "collar %0d elem %0d op %0d addr %0d repeat %0d bits 0x%0h",
          rec.collar,
          rec.elem,
          rec.op,
          rec.addr,
          rec.first_repeat,
          rec.fail_bits
      );
    endfunction
  endclass

endpackage
