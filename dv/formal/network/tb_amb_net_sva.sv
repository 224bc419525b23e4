// Random simulation of the access network under its checker, running the proved properties as concurrent SVA.
module tb_amb_net_sva;
  import amb_pkg::*;

  parameter int unsigned NUM_COLLARS = 2;
  parameter int unsigned ACCESS_W = 10;
  parameter int unsigned STATUS_W = 2;
  parameter int unsigned SEED = 1;
  parameter int unsigned SCANS = 3000;

  localparam int unsigned N = NUM_COLLARS;
  localparam int unsigned SibW = NET_ROOT_SIBS + NET_MAX_BANKS + MAX_COLLARS;
  localparam int unsigned Banks = (N + NET_BANK_SIZE - 1) / NET_BANK_SIZE;
  localparam int unsigned BankLsb = NET_ROOT_SIBS;
  localparam int unsigned CollarLsb = NET_ROOT_SIBS + NET_MAX_BANKS;
  localparam int unsigned MaxLength = 3 + Banks + N * (1 + NET_RESULT_W) + STATUS_W + ACCESS_W;

  // HARNESS
  // The proof's harness with its checks as concurrent SVA, one step of gclk per TCK edge
  logic                                     gclk;
  logic                                     trst_n;
  logic                                     tms;
  logic                                     tdi;
  logic [   ACCESS_W-1:0]                   access_capture_value;
  logic [   STATUS_W-1:0]                   status_capture_value;
  logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result;
  logic                                     track_go;

  initial begin
    gclk = 1'b0;
    forever #5 gclk = !gclk;
  end

  amb_net_formal #(
      .NUM_COLLARS(N),
      .ACCESS_W   (ACCESS_W),
      .STATUS_W   (STATUS_W)
  ) u_net (
      .gclk                (gclk),
      .trst_n              (trst_n),
      .tms                 (tms),
      .tdi                 (tdi),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value),
      .collar_result       (collar_result),
      .track_go            (track_go)
  );

  // HOST
  // The host builds each scan from the configuration it left, so most scans have the path's
  // length; some are cut short or run long, some pause, and some end in a reset.
  localparam int RoleOther = 0;
  localparam int RoleSib = 1000;
  localparam int RoleAccess = 2000;

  int roles[$];
  int unsigned open_pct;
  int unsigned start_pct;
  int unsigned key_pct;

  function automatic void build_path();
    roles.delete();
    roles.push_back(RoleSib + 0);
    if (u_net.sib_open[0]) begin
      for (int b = 0; b < int'(Banks); b++) begin
        roles.push_back(RoleSib + int'(BankLsb) + b);
        if (u_net.sib_open[BankLsb+b]) begin
          for (int c = b * NET_BANK_SIZE; c < int'(N) && c < (b + 1) * NET_BANK_SIZE; c++) begin
            roles.push_back(RoleSib + int'(CollarLsb) + c);
            if (u_net.sib_open[CollarLsb+c]) repeat (NET_RESULT_W) roles.push_back(RoleOther);
          end
        end
      end
    end
    roles.push_back(RoleSib + 1);
    if (u_net.sib_open[1]) repeat (STATUS_W) roles.push_back(RoleOther);
    roles.push_back(RoleSib + 2);
    if (u_net.sib_open[2]) for (int k = 0; k < int'(ACCESS_W); k++) roles.push_back(RoleAccess + k);
  endfunction

  function automatic bit pick_bit(int role, bit start, bit key_right);
    if (role >= RoleAccess) begin
      int k = role - RoleAccess;
      if (k == int'(NET_IN_START)) return start;
      if (k >= int'(NET_IN_KEY_LSB) && k < int'(NET_IN_KEY_LSB + NET_KEY_W) && key_right) begin
        return NET_ACCESS_KEY[k-NET_IN_KEY_LSB];
      end
      return 1'($urandom());
    end
    if (role >= RoleSib) return $urandom_range(99) < open_pct;
    return 1'($urandom());
  endfunction

  // One TCK cycle: inputs change after the falling edge and are taken at the rising edge.
  task automatic cycle(input bit tms_value, input bit tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    track_go = $urandom_range(99) < 15;
    if ($urandom_range(99) < 10) access_capture_value = ACCESS_W'({$urandom(), $urandom()});
    if ($urandom_range(99) < 10) status_capture_value = STATUS_W'($urandom());
    if ($urandom_range(99) < 5) begin
      for (int c = 0; c < int'(N); c++) collar_result[c] = NET_RESULT_W'($urandom());
    end
    @(negedge u_net.tck);
  endtask

  task automatic tms_reset();
    repeat (5) cycle(1'b1, 1'($urandom()));
    cycle(1'b0, 1'($urandom()));
  endtask

  // From Run-Test/Idle back to it
  task automatic ir_scan(input logic [IR_W-1:0] code);
    cycle(1'b1, 1'b0);
    cycle(1'b1, 1'b0);
    cycle(1'b0, 1'b0);
    cycle(1'b0, 1'b0);
    for (int i = 0; i < int'(IR_W); i++) cycle(i == int'(IR_W) - 1, code[i]);
    cycle(1'b1, 1'b0);
    cycle(1'b0, 1'b0);
  endtask

  // From Run-Test/Idle back to it, or to Test-Logic-Reset when cut by TMS
  task automatic dr_scan(input int delta, input int pause_at, input int cut_at);
    bit bits[$];
    bit start;
    bit key_right;
    int shifts;
    build_path();
    start = $urandom_range(99) < start_pct;
    key_right = $urandom_range(99) < key_pct;
    foreach (roles[p]) bits.push_back(pick_bit(roles[p], start, key_right));
    shifts = roles.size() + delta;
    if (shifts < 1) shifts = 1;
    while (bits.size() < shifts) bits.push_back(1'($urandom()));
    cycle(1'b1, 1'b0);
    cycle(1'b0, 1'b0);
    cycle(1'b0, 1'b0);
    for (int i = 0; i < shifts; i++) begin
      if (i == cut_at) begin
        tms_reset();
        return;
      end
      if (i == pause_at && i != shifts - 1) begin
        cycle(1'b1, bits[i]);
        repeat ($urandom_range(3)) cycle(1'b0, 1'($urandom()));
        cycle(1'b1, 1'($urandom()));
        cycle(1'b0, 1'($urandom()));
      end else begin
        cycle(i == shifts - 1, bits[i]);
      end
    end
    cycle(1'b1, 1'b0);
    cycle(1'b0, 1'b0);
  endtask

  // COVERAGE
  logic [MaxLength:0] lengths_checked;
  int unsigned length_checks;
  int unsigned tdo_checks;
  int unsigned starts;
  int unsigned key_errors;
  int unsigned closing_starts;
  int unsigned result_captures;
  int unsigned closes;
  int unsigned trst_open;
  int unsigned tlr_open;
  int unsigned sib_loads;
  int unsigned payload_checks;
  logic update_q;
  logic tck_q;
  logic [SibW-1:0] sib_open_q;
  logic closing;  // a start in Update-DR with the access SIB open

  always @(posedge gclk) begin
    sib_open_q <= u_net.sib_open;
    tck_q <= u_net.tck;
    if (u_net.checking) begin
      if (u_net.tracking && u_net.track_count == u_net.path_length) begin
        lengths_checked[u_net.path_length] <= 1'b1;
        length_checks <= length_checks + 1;
        if (tck_q && !u_net.tck && u_net.dr_shift) tdo_checks <= tdo_checks + 1;
      end
      // The next step is the rising edge that leaves Capture-DR or the falling edge in Update-DR.
      if (!u_net.tck && u_net.dr_capture && u_net.result_reach != '0) begin
        result_captures <= result_captures + 1;
      end
      closing <= 1'b0;
      if (u_net.tck && u_net.dr_update) begin
        if (u_net.access_start) starts <= starts + 1;
        if (u_net.access_key_error) key_errors <= key_errors + 1;
        closing <= u_net.access_start && u_net.sib_open[2];
      end
      if (closing && !u_net.sib_open[2]) closing_starts <= closing_starts + 1;
      // Update-DR with the tracked bit in a SIB or in REG_ACCESS, as the twin's own checks see it
      update_q <= u_net.dr_update;
      if (!u_net.tck && update_q && u_net.sib_at_track != '0) sib_loads <= sib_loads + 1;
      if (u_net.tck && u_net.dr_update && u_net.track_on_path && u_net.access_flag
          && u_net.track_bit >= u_net.access_bit) begin
        payload_checks <= payload_checks + 1;
      end
      if (trst_n && (sib_open_q & ~u_net.sib_open) != '0 && !u_net.tap_reset) closes <= closes + 1;
      if (trst_n && u_net.tap_reset && sib_open_q != '0 && u_net.sib_open == '0) begin
        tlr_open <= tlr_open + 1;
      end
    end
  end

  // SEQUENCE
  int unsigned scan_count;
  int unsigned kind;

  initial begin
    void'($urandom(SEED));
    lengths_checked = '0;
    length_checks = 0;
    tdo_checks = 0;
    starts = 0;
    key_errors = 0;
    closing_starts = 0;
    result_captures = 0;
    closes = 0;
    trst_open = 0;
    tlr_open = 0;
    sib_loads = 0;
    payload_checks = 0;
    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    track_go = 1'b0;
    access_capture_value = '0;
    status_capture_value = '0;
    collar_result = '0;
    open_pct = 60;
    start_pct = 50;
    key_pct = 60;
    repeat (3) @(negedge u_net.tck);
    trst_n = 1'b1;
    tms_reset();
    ir_scan(IR_NETWORK);
    for (scan_count = 0; scan_count < SCANS; scan_count++) begin
      kind = $urandom_range(99);
      if (scan_count % 200 == 0) begin
        open_pct  = $urandom_range(30, 95);
        start_pct = $urandom_range(20, 80);
        key_pct   = $urandom_range(30, 90);
      end
      if (kind < 3) begin
        // trst_n at a random point of the next scan
        fork
          begin
            repeat ($urandom_range(2, 30)) @(negedge gclk);
            if (u_net.sib_open != '0) trst_open++;
            trst_n = 1'b0;
            repeat ($urandom_range(1, 4)) @(negedge gclk);
            trst_n = 1'b1;
          end
          dr_scan(0, -1, -1);
        join
        tms_reset();
        ir_scan(IR_NETWORK);
      end else if (kind < 6) begin
        // Test-Logic-Reset through TMS from the middle of Shift-DR
        dr_scan(0, -1, $urandom_range(1, 12));
        ir_scan(IR_NETWORK);
      end else if (kind < 10) begin
        // Another instruction in between
        ir_scan($urandom_range(3) == 0 ? IR_W'($urandom()) : IR_BYPASS);
        dr_scan($urandom_range(8) - 4, -1, -1);
        ir_scan(IR_NETWORK);
      end else if (kind < 25) begin
        dr_scan($urandom_range(6) - 3, -1, -1);
      end else if (kind < 35) begin
        dr_scan(0, $urandom_range(MaxLength), -1);
      end else begin
        dr_scan(0, -1, -1);
      end
    end
    if ($countones(
            lengths_checked
        ) < 8 || !lengths_checked[MaxLength] || tdo_checks < 10 || starts < 10 || key_errors < 10 || closing_starts ==
            0 || result_captures < 10 || closes < 10 || trst_open == 0 || tlr_open == 0) begin
      $display(
          "TEST FAILED tb_amb_net_sva: too little covered, lengths %0d (full %0d), TDO pin checks %0d, starts %0d, key errors %0d, starts closing the SIB %0d, result captures %0d, closes %0d, trst_n open %0d, TLR open %0d, SIB loads %0d, payload checks %0d",
          $countones(lengths_checked), lengths_checked[MaxLength], tdo_checks, starts, key_errors,
          closing_starts, result_captures, closes, trst_open, tlr_open, sib_loads, payload_checks);
    end else begin
      $display(
          "TEST PASSED tb_amb_net_sva N=%0d ACCESS_W=%0d STATUS_W=%0d: %0d scans, %0d lengths checked %0d times, %0d at the TDO pin, starts %0d, key errors %0d, starts closing the SIB %0d, result captures %0d, closes %0d, resets with segments open %0d trst_n %0d TLR, SIB loads %0d, payload checks %0d",
          N, ACCESS_W, STATUS_W, SCANS, $countones(lengths_checked), length_checks, tdo_checks, starts,
          key_errors, closing_starts, result_captures, closes, trst_open, tlr_open, sib_loads,
          payload_checks);
    end
    $finish;
  end

endmodule
