// IEEE 1149.1 controller model that drives the access network's strobes from TMS.
module amb_net_tap
  import amb_pkg::*;
(
    input  logic            tck,
    input  logic            trst_n,
    input  logic            tms,
    input  logic [IR_W-1:0] ir_value,    // instruction taken at Update-IR
    output logic [     3:0] state,
    output logic            network,
    output logic            tap_reset,
    output logic            dr_capture,
    output logic            dr_shift,
    output logic            dr_update
);

  // Same encoding as amb_tap
  localparam logic [3:0] TestLogicReset = 4'd0;
  localparam logic [3:0] RunIdle = 4'd1;
  localparam logic [3:0] SelectDr = 4'd2;
  localparam logic [3:0] CaptureDr = 4'd3;
  localparam logic [3:0] ShiftDr = 4'd4;
  localparam logic [3:0] Exit1Dr = 4'd5;
  localparam logic [3:0] PauseDr = 4'd6;
  localparam logic [3:0] Exit2Dr = 4'd7;
  localparam logic [3:0] UpdateDr = 4'd8;
  localparam logic [3:0] SelectIr = 4'd9;
  localparam logic [3:0] CaptureIr = 4'd10;
  localparam logic [3:0] ShiftIr = 4'd11;
  localparam logic [3:0] Exit1Ir = 4'd12;
  localparam logic [3:0] PauseIr = 4'd13;
  localparam logic [3:0] Exit2Ir = 4'd14;
  localparam logic [3:0] UpdateIr = 4'd15;

  logic [3:0] state_next;
  logic [IR_W-1:0] instruction;

  // CONTROLLER STATE
  always_comb begin
    case (state)
      TestLogicReset: state_next = tms ? TestLogicReset : RunIdle;
      RunIdle:        state_next = tms ? SelectDr : RunIdle;
      SelectDr:       state_next = tms ? SelectIr : CaptureDr;
      CaptureDr:      state_next = tms ? Exit1Dr : ShiftDr;
      ShiftDr:        state_next = tms ? Exit1Dr : ShiftDr;
      Exit1Dr:        state_next = tms ? UpdateDr : PauseDr;
      PauseDr:        state_next = tms ? Exit2Dr : PauseDr;
      Exit2Dr:        state_next = tms ? UpdateDr : ShiftDr;
      UpdateDr:       state_next = tms ? SelectDr : RunIdle;
      SelectIr:       state_next = tms ? TestLogicReset : CaptureIr;
      CaptureIr:      state_next = tms ? Exit1Ir : ShiftIr;
      ShiftIr:        state_next = tms ? Exit1Ir : ShiftIr;
      Exit1Ir:        state_next = tms ? UpdateIr : PauseIr;
      PauseIr:        state_next = tms ? Exit2Ir : PauseIr;
      Exit2Ir:        state_next = tms ? UpdateIr : ShiftIr;
      default:        state_next = tms ? SelectDr : RunIdle;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TestLogicReset;
    end else begin
      state <= state_next;
    end
  end

  // INSTRUCTION
  // The shifted IR bits are left out: any code can arrive at Update-IR.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      instruction <= IR_IDCODE;
    end else if (state == TestLogicReset) begin
      instruction <= IR_IDCODE;
    end else if (state == UpdateIr) begin
      instruction <= ir_value;
    end
  end

  // STROBES
  assign network    = instruction == IR_NETWORK;
  assign tap_reset  = state == TestLogicReset;
  assign dr_capture = (state == CaptureDr) && network;
  assign dr_shift   = (state == ShiftDr) && network;
  assign dr_update  = (state == UpdateDr) && network;

endmodule
