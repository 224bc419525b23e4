// Formal harness of the access network and its TAP controller under the specification's path rules.
module amb_net_formal
  import amb_pkg::*;
#(
    parameter  int unsigned NUM_COLLARS = 2,
    parameter  int unsigned ACCESS_W    = 10,
    parameter  int unsigned STATUS_W    = 2,
    localparam int unsigned N           = NUM_COLLARS,
    localparam int unsigned SibW        = NET_ROOT_SIBS + NET_MAX_BANKS + MAX_COLLARS,
    localparam int unsigned Banks       = (N + NET_BANK_SIZE - 1) / NET_BANK_SIZE,
    localparam int unsigned MaxLength   = 3 + Banks + N * (1 + NET_RESULT_W) + STATUS_W + ACCESS_W,
    localparam int unsigned LengthW     = $clog2(MaxLength + 2)
) (
    input logic                                     gclk,                  // one step per TCK edge
    input logic                                     trst_n,
    input logic                                     tms,
    input logic                                     tdi,
    input logic [   ACCESS_W-1:0]                   access_capture_value,
    input logic [   STATUS_W-1:0]                   status_capture_value,
    input logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result,
    input logic                                     track_go               // tracks the next bit in
);

  localparam int unsigned CollarSib = 0;
  localparam int unsigned StatusSib = 1;
  localparam int unsigned AccessSib = 2;
  localparam int unsigned BankLsb = NET_ROOT_SIBS;
  localparam int unsigned CollarLsb = NET_ROOT_SIBS + NET_MAX_BANKS;

  // CLOCK AND RESET
  // The proof script turns the flops on gclk into flops of the solver's step, so each step is one
  // TCK edge and the rising and falling edge flops take turns as in the RTL. trst_n is low in the
  // first step and free after it.
  logic tck = 1'b0;
  logic checking = 1'b0;

  always @(posedge gclk) begin
    tck      <= !tck;
    checking <= 1'b1;
  end

`ifdef FORMAL
  always @(*) begin
    if (!checking) assume (!trst_n);
  end
`endif

  // CONTROLLER AND DESIGN UNDER PROOF
  logic                tdo;
  logic                tap_reset;
  logic                dr_capture;
  logic                dr_shift;
  logic                dr_update;
  logic                network_tdo;
  logic                access_capture;
  logic                access_start;
  logic                access_key_error;
  logic [ACCESS_W-1:0] access_shift;
  logic [    SibW-1:0] sib_open;

  amb_tap u_tap (
      .*,
      .tdo_en()
  );

  // The proof script elaborates the controller and the network on their own, without their
  // concurrent assertions and with the parameters of this harness, so the network is named bare
  // there.
`ifdef FORMAL
  amb_tap_network dut (
      .*,
      .tdo(network_tdo)
  );
`else
  amb_tap_network #(
      .NUM_COLLARS(N),
      .ACCESS_W   (ACCESS_W),
      .STATUS_W   (STATUS_W)
  ) dut (
      .*,
      .tdo(network_tdo)
  );
`endif

  // Shift flops of the STATUS and result TDRs. The proof script connects them after flattening,
  // where a hierarchical reference into the separate elaboration cannot reach.
  logic [STATUS_W-1:0] status_probe;
  logic [N-1:0][NET_RESULT_W-1:0] result_probe;

`ifndef FORMAL
  assign status_probe = dut.status_shift;
  assign result_probe = dut.result_shift;
`endif

  // PATH FROM THE SPECIFICATION
  // Elements on the path for a set of update flops, and the path length
  function automatic logic [SibW-1:0] sib_path(input logic [SibW-1:0] open);
    logic [SibW-1:0] path = '0;
    path[CollarSib] = 1'b1;
    path[StatusSib] = 1'b1;
    path[AccessSib] = 1'b1;
    for (int b = 0; b < int'(Banks); b++) path[BankLsb+b] = open[CollarSib];
    for (int c = 0; c < int'(N); c++) begin
      path[CollarLsb+c] = open[CollarSib] && open[BankLsb+c/NET_BANK_SIZE];
    end
    return path;
  endfunction

  function automatic logic [N-1:0] result_path(input logic [SibW-1:0] open);
    logic [N-1:0] path;
    for (int c = 0; c < int'(N); c++) begin
      path[c] = open[CollarSib] && open[BankLsb+c/NET_BANK_SIZE] && open[CollarLsb+c];
    end
    return path;
  endfunction

  function automatic logic [LengthW-1:0] length_of(input logic [SibW-1:0] open);
    int unsigned length = 3;
    if (open[CollarSib]) begin
      length += Banks;
      for (int c = 0; c < int'(N); c++) begin
        if (open[BankLsb+c/NET_BANK_SIZE]) length += open[CollarLsb+c] ? 1 + NET_RESULT_W : 1;
      end
    end
    if (open[StatusSib]) length += STATUS_W;
    if (open[AccessSib]) length += ACCESS_W;
    return LengthW'(length);
  endfunction

  // Scan bit of each SIB, counted from the TDO side, and of REG_ACCESS bit 0
  function automatic logic [SibW-1:0][LengthW-1:0] sib_scan_bits(input logic [SibW-1:0] open);
    logic [SibW-1:0][LengthW-1:0] bits = '0;
    int unsigned position = 0;
    bits[CollarSib] = LengthW'(position++);
    if (open[CollarSib]) begin
      for (int b = 0; b < int'(Banks); b++) begin
        bits[BankLsb+b] = LengthW'(position++);
        if (open[BankLsb+b]) begin
          for (int c = b * NET_BANK_SIZE; c < int'(N) && c < (b + 1) * NET_BANK_SIZE; c++) begin
            bits[CollarLsb+c] = LengthW'(position++);
            if (open[CollarLsb+c]) position += NET_RESULT_W;
          end
        end
      end
    end
    bits[StatusSib] = LengthW'(position++);
    if (open[StatusSib]) position += STATUS_W;
    bits[AccessSib] = LengthW'(position);
    return bits;
  endfunction

  function automatic logic [SibW-1:0] used_sibs();
    logic [SibW-1:0] used = '0;
    used[CollarSib] = 1'b1;
    used[StatusSib] = 1'b1;
    used[AccessSib] = 1'b1;
    for (int b = 0; b < int'(Banks); b++) used[BankLsb+b] = 1'b1;
    for (int c = 0; c < int'(N); c++) used[CollarLsb+c] = 1'b1;
    return used;
  endfunction

  localparam logic [SibW-1:0] UsedSibs = used_sibs();

  // ON-PATH FLAGS AT CAPTURE-DR
  logic [   SibW-1:0] sib_flag;
  logic               status_flag;
  logic               access_flag;
  logic [      N-1:0] result_flag;
  logic [LengthW-1:0] path_length;
  logic [   SibW-1:0] scan_open;  // update flops at Capture-DR

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sib_flag    <= '0;
      status_flag <= 1'b0;
      access_flag <= 1'b0;
      result_flag <= '0;
      path_length <= LengthW'(3);
      scan_open   <= '0;
    end else if (tap_reset) begin
      sib_flag    <= '0;
      status_flag <= 1'b0;
      access_flag <= 1'b0;
      result_flag <= '0;
      path_length <= LengthW'(3);
      scan_open   <= '0;
    end else if (dr_capture) begin
      sib_flag    <= sib_path(sib_open);
      status_flag <= sib_open[StatusSib];
      access_flag <= sib_open[AccessSib];
      result_flag <= result_path(sib_open);
      path_length <= length_of(sib_open);
      scan_open   <= sib_open;
    end
  end

  // TRACKED BIT
  // Counted from the shift that takes it in at TDI; it sits in the TDO flop after as many shifts
  // as the path is long. Pause-DR keeps it; Update-DR, Capture-DR and a reset end it.
  logic               tracking;
  logic               track_value;
  logic [LengthW-1:0] track_count;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tracking    <= 1'b0;
      track_value <= 1'b0;
      track_count <= '0;
    end else if (tap_reset || dr_capture || dr_update) begin
      tracking <= 1'b0;
    end else if (dr_shift) begin
      if (tracking) begin
        if (track_count != '1) track_count <= track_count + 1'b1;
      end else if (track_go) begin
        tracking    <= 1'b1;
        track_value <= tdi;
        track_count <= LengthW'(1);
      end
    end
  end

  // Scan bit that holds the tracked bit, while it is on the path
  logic                            track_on_path;
  logic [LengthW-1:0]              track_bit;
  logic [   SibW-1:0][LengthW-1:0] sib_bit;
  logic [LengthW-1:0]              access_bit;

  assign track_on_path = tracking && track_count <= path_length;
  assign track_bit = path_length - track_count;
  assign sib_bit = sib_scan_bits(scan_open);
  assign access_bit = sib_bit[AccessSib] + 1'b1;

  logic [N-1:0] result_reach;  // result TDRs that a capture now would put on the path

  assign result_reach = result_path(sib_open);

  // KEY
  logic key_right;
  logic start_bit;

  assign start_bit = access_shift[NET_IN_START];
  assign key_right = access_shift[NET_IN_KEY_LSB+:NET_KEY_W] == NET_ACCESS_KEY;

  // PROPERTIES
  // Each property is an immediate assertion over one step (one TCK edge) for the proof and the
  // same rule as concurrent SVA on the step clock for simulation.
`ifdef FORMAL
  // Values one step earlier
  logic                                  tck_p;
  logic                                  trst_n_p;
  logic                                  tap_reset_p;
  logic                                  dr_capture_p;
  logic                                  dr_shift_p;
  logic                                  dr_update_p;
  logic [    SibW-1:0]                   sib_open_p;
  logic [ACCESS_W-1:0]                   access_shift_p;
  logic [ACCESS_W-1:0]                   access_capture_value_p;
  logic [STATUS_W-1:0]                   status_probe_p;
  logic [STATUS_W-1:0]                   status_capture_value_p;
  logic [       N-1:0][NET_RESULT_W-1:0] result_probe_p;
  logic [       N-1:0]                   result_reach_p;

  always @(posedge gclk) begin
    tck_p                  <= tck;
    trst_n_p               <= trst_n;
    tap_reset_p            <= tap_reset;
    dr_capture_p           <= dr_capture;
    dr_shift_p             <= dr_shift;
    dr_update_p            <= dr_update;
    sib_open_p             <= sib_open;
    access_shift_p         <= access_shift;
    access_capture_value_p <= access_capture_value;
    status_probe_p         <= status_probe;
    status_capture_value_p <= status_capture_value;
    result_probe_p         <= result_probe;
    result_reach_p         <= result_reach;
  end

  logic rise;
  logic fall;
  logic steady;  // no trst_n in this step or the one before

  assign rise   = tck && !tck_p;
  assign fall   = !tck && tck_p;
  assign steady = trst_n && trst_n_p;

  // Shift flops that changed only at a rising edge that captured them or shifted them on the path
  function automatic logic held(input logic changed, input logic captured, input logic flag);
    return !steady || !changed || (rise && (captured || (dr_shift_p && flag)));
  endfunction

  // Shift flops that took the capture value at a rising edge that captured them
  function automatic logic loaded(input logic captured, input logic equal);
    return !(steady && rise && captured) || equal;
  endfunction

  // (a) path: every capture, shift and update only on the path fixed at Capture-DR
  logic p_access_capture;
  logic p_access_held;
  logic p_access_value;
  logic p_status_held;
  logic p_status_value;
  logic p_result_held;
  logic p_sib_update;
  logic p_start_on_path;
  // (b) configuration
  logic p_config_change;
  logic p_config_reset;
  logic p_config_unused;
  // (c) key
  logic p_start;
  logic p_key_error;
  // (d) length, at the network's TDO end and at the TDO pin
  logic p_length;
  logic p_tdo;
  // Update-DR finds the tracked bit where it stands in REG_ACCESS
  logic p_payload;

  always_comb begin
    p_access_capture = access_capture == (dr_capture && sib_open[AccessSib]);
    p_access_held =
        held(access_shift != access_shift_p, dr_capture_p && sib_open_p[AccessSib], access_flag);
    p_access_value =
        loaded(dr_capture_p && sib_open_p[AccessSib], access_shift == access_capture_value_p);
    p_status_held =
        held(status_probe != status_probe_p, dr_capture_p && sib_open_p[StatusSib], status_flag);
    p_status_value =
        loaded(dr_capture_p && sib_open_p[StatusSib], status_probe == status_capture_value_p);
    p_result_held = 1'b1;
    for (int c = 0; c < int'(N); c++) begin
      if (!held(result_probe[c] != result_probe_p[c], dr_capture_p && result_reach_p[c],
                result_flag[c])) begin
        p_result_held = 1'b0;
      end
    end
    p_sib_update = 1'b1;
    for (int i = 0; i < int'(SibW); i++) begin
      if (steady && !tap_reset_p && sib_open[i] != sib_open_p[i]
          && !(fall && dr_update_p && sib_flag[i])) begin
        p_sib_update = 1'b0;
      end
    end
    p_start_on_path = !(access_start || access_key_error) || (dr_update && access_flag);

    p_config_change = !steady || sib_open == sib_open_p || (fall && dr_update_p) || tap_reset_p;
    p_config_reset = !(!trst_n || (rise && tap_reset_p)) || sib_open == '0;
    p_config_unused = (sib_open & ~UsedSibs) == '0;

    p_start = access_start == (dr_update && access_flag && start_bit && key_right);
    p_key_error = access_key_error == (dr_update && access_flag && start_bit && !key_right);

    p_length = !(tracking && track_count == path_length) || network_tdo == track_value;
    p_tdo = !(fall && dr_shift && tracking && track_count == path_length) || tdo == track_value;

    p_payload = 1'b1;
    for (int k = 0; k < int'(ACCESS_W); k++) begin
      if (dr_update && track_on_path && access_flag && access_bit + LengthW'(k) == track_bit
          && access_shift[k] != track_value) begin
        p_payload = 1'b0;
      end
    end
  end

  // One group per proof keeps each cone small and names each result.
  always @(*) begin
    if (checking) begin
`ifdef CHECK_PATH
      assert (p_access_capture);
      assert (p_access_held);
      assert (p_access_value);
      assert (p_status_held);
      assert (p_status_value);
      assert (p_result_held);
      assert (p_sib_update);
      assert (p_start_on_path);
`elsif CHECK_CONFIG
      assert (p_config_change);
      assert (p_config_reset);
      assert (p_config_unused);
`elsif CHECK_KEY
      assert (p_start);
      assert (p_key_error);
`elsif CHECK_LENGTH
      assert (p_length);
      assert (p_tdo);
`elsif CHECK_PAYLOAD
      assert (p_payload);
`elsif CHECK_COVER
      // A collar result shifting on the path, a rejected key, and the tracked bit at the TDO pin
      // through an open result
      cover (result_flag[N-1] && dr_shift);
      cover (access_key_error);
      cover (fall && dr_shift && tracking && track_count == path_length && result_flag[0]);
`endif
    end
  end
`else
  // ASSERTIONS
  // Sampled on the step clock: the values are those after the TCK edge of the previous step, and
  // $past gives the values before it.
  property held(shift_flops, captured, flag);
    @(posedge gclk) disable iff (!checking)
    trst_n && $past(trst_n) && !$stable(shift_flops)
        |-> $rose(tck) && ($past(captured) || ($past(dr_shift) && flag));
  endproperty

  property loaded(shift_flops, captured, value);
    @(posedge gclk) disable iff (!checking)
    trst_n && $past(trst_n) && $rose(tck) && $past(captured) |-> shift_flops == $past(value);
  endproperty

  // (a) path
  a_access_capture :
  assert property (@(posedge gclk) disable iff (!checking)
    access_capture == (dr_capture && sib_open[AccessSib]));
  a_access_held :
  assert property (held(access_shift, dr_capture && sib_open[AccessSib], access_flag));
  a_access_value :
  assert property (loaded(access_shift, dr_capture && sib_open[AccessSib], access_capture_value));
  a_status_held :
  assert property (held(status_probe, dr_capture && sib_open[StatusSib], status_flag));
  a_status_value :
  assert property (loaded(status_probe, dr_capture && sib_open[StatusSib], status_capture_value));
  for (genvar c = 0; c < int'(N); c++) begin : g_result
    a_result_held :
    assert property (held(result_probe[c], dr_capture && result_reach[c], result_flag[c]));
  end
  for (genvar i = 0; i < int'(SibW); i++) begin : g_sib
    a_sib_update :
    assert property (@(posedge gclk) disable iff (!checking) trst_n && $past(
        trst_n && !tap_reset
    ) && !$stable(
        sib_open[i]
    ) |-> $fell(
        tck
    ) && $past(
        dr_update
    ) && sib_flag[i]);
  end
  a_start_on_path :
  assert property (@(posedge gclk) disable iff (!checking)
    access_start || access_key_error |-> dr_update && access_flag);

  // (b) configuration
  a_config_change :
  assert property (@(posedge gclk) disable iff (!checking) trst_n && $past(
      trst_n
  ) && !$stable(
      sib_open
  ) |-> ($fell(
      tck
  ) && $past(
      dr_update
  )) || $past(
      tap_reset
  ));
  a_config_reset :
  assert property (@(posedge gclk) disable iff (!checking) !trst_n || ($rose(
      tck
  ) && $past(
      tap_reset
  )) |-> sib_open == '0);
  a_config_unused :
  assert property (@(posedge gclk) disable iff (!checking) (sib_open & ~UsedSibs) == '0);

  // (c) key
  a_start :
  assert property (@(posedge gclk) disable iff (!checking)
    access_start == (dr_update && access_flag && start_bit && key_right));
  a_key_error :
  assert property (@(posedge gclk) disable iff (!checking)
    access_key_error == (dr_update && access_flag && start_bit && !key_right));

  // (d) length, and what Update-DR finds in REG_ACCESS and loads into the SIBs. The SIB load is
  // checked here only, because its proof took about five minutes of CPU.
  logic [SibW-1:0] sib_at_track;  // SIB whose shift flop holds the tracked bit

  always_comb begin
    for (int i = 0; i < int'(SibW); i++) begin
      sib_at_track[i] = track_on_path && sib_flag[i] && sib_bit[i] == track_bit;
    end
  end

  for (genvar i = 0; i < int'(SibW); i++) begin : g_sib_load
    a_sib_load :
    assert property (@(posedge gclk) disable iff (!checking) trst_n && $fell(
        tck
    ) && $past(
        trst_n && dr_update
    ) && sib_at_track[i] |-> sib_open[i] == track_value);
  end
  for (genvar k = 0; k < int'(ACCESS_W); k++) begin : g_payload
    a_payload :
    assert property (@(posedge gclk) disable iff (!checking)
      dr_update && track_on_path && access_flag && access_bit + LengthW'(k) == track_bit
        |-> access_shift[k] == track_value);
  end
  a_length :
  assert property (@(posedge gclk) disable iff (!checking)
    tracking && track_count == path_length |-> network_tdo == track_value);
  a_tdo :
  assert property (@(posedge gclk) disable iff (!checking)
    $fell(tck) && dr_shift && tracking && track_count == path_length |-> tdo == track_value);
`endif

endmodule
