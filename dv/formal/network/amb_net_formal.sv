// Formal harness of the access network under a free TMS, TDI, instruction and capture data.
module amb_net_formal
  import amb_pkg::*;
#(
    parameter  int unsigned NUM_COLLARS = 2,
    parameter  int unsigned ACCESS_W    = 10,
    parameter  int unsigned STATUS_W    = 2,
    localparam int unsigned N           = NUM_COLLARS,
    localparam int unsigned SibW        = NET_ROOT_SIBS + NET_MAX_BANKS + MAX_COLLARS
) (
    input logic                                     gclk,
    input logic                                     trst_n,
    input logic                                     tms,
    input logic                                     tdi,
    input logic [       IR_W-1:0]                   ir_value,
    input logic [   ACCESS_W-1:0]                   access_capture_value,
    input logic [   STATUS_W-1:0]                   status_capture_value,
    input logic [MAX_COLLARS-1:0][NET_RESULT_W-1:0] collar_result,
    input logic                                     track_go
);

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

  always @(*) begin
    if (!checking) assume (!trst_n);
  end

  // CONTROLLER
  logic [3:0] state;
  logic       network;
  logic       tap_reset;
  logic       dr_capture;
  logic       dr_shift;
  logic       dr_update;

  amb_net_tap u_tap (
      .tck       (tck),
      .trst_n    (trst_n),
      .tms       (tms),
      .ir_value  (ir_value),
      .state     (state),
      .network   (network),
      .tap_reset (tap_reset),
      .dr_capture(dr_capture),
      .dr_shift  (dr_shift),
      .dr_update (dr_update)
  );

  // DESIGN UNDER PROOF
  logic                tdo;
  logic                access_capture;
  logic                access_start;
  logic                access_key_error;
  logic [ACCESS_W-1:0] access_shift;
  logic [    SibW-1:0] sib_open;

  // The network is elaborated on its own with the same parameters, so it is named bare here.
  amb_tap_network dut (
      .tck                 (tck),
      .trst_n              (trst_n),
      .tap_reset           (tap_reset),
      .dr_capture          (dr_capture),
      .dr_shift            (dr_shift),
      .dr_update           (dr_update),
      .tdi                 (tdi),
      .tdo                 (tdo),
      .access_capture      (access_capture),
      .access_start        (access_start),
      .access_key_error    (access_key_error),
      .access_shift        (access_shift),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value),
      .collar_result       (collar_result),
      .sib_open            (sib_open)
  );

  // The proof script connects these to dut.status_shift and dut.result_shift after flattening,
  // because the network is read without its own concurrent assertions and so in a separate
  // elaboration, where a hierarchical reference cannot reach it.
  logic [STATUS_W-1:0] status_probe;
  logic [N-1:0][NET_RESULT_W-1:0] result_probe;

  // PROPERTIES
  amb_net_check #(
      .NUM_COLLARS(N),
      .ACCESS_W   (ACCESS_W),
      .STATUS_W   (STATUS_W)
  ) u_check (
      .gclk                (gclk),
      .checking            (checking),
      .tck                 (tck),
      .trst_n              (trst_n),
      .tap_reset           (tap_reset),
      .dr_capture          (dr_capture),
      .dr_shift            (dr_shift),
      .dr_update           (dr_update),
      .tdi                 (tdi),
      .tdo                 (tdo),
      .access_capture      (access_capture),
      .access_start        (access_start),
      .access_key_error    (access_key_error),
      .access_shift        (access_shift),
      .access_capture_value(access_capture_value),
      .status_capture_value(status_capture_value),
      .sib_open            (sib_open),
      .status_probe        (status_probe),
      .result_probe        (result_probe),
      .track_go            (track_go),
      .path_length         (),
      .tracking            (),
      .track_count         (),
      .access_flag         (),
      .result_flag         ()
  );

endmodule
