// IEEE 1149.1 TAP controller with IDCODE, BYPASS and the access network instruction.
module amb_tap
  import amb_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h1A3B_1001
) (
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,
    output logic tap_reset,
    output logic dr_capture,
    output logic dr_shift,
    output logic dr_update,
    input  logic network_tdo
);

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'd0,
    TAP_RUN_IDLE         = 4'd1,
    TAP_SELECT_DR        = 4'd2,
    TAP_CAPTURE_DR       = 4'd3,
    TAP_SHIFT_DR         = 4'd4,
    TAP_EXIT1_DR         = 4'd5,
    TAP_PAUSE_DR         = 4'd6,
    TAP_EXIT2_DR         = 4'd7,
    TAP_UPDATE_DR        = 4'd8,
    TAP_SELECT_IR        = 4'd9,
    TAP_CAPTURE_IR       = 4'd10,
    TAP_SHIFT_IR         = 4'd11,
    TAP_EXIT1_IR         = 4'd12,
    TAP_PAUSE_IR         = 4'd13,
    TAP_EXIT2_IR         = 4'd14,
    TAP_UPDATE_IR        = 4'd15
  } tap_state_e;

  localparam logic [IR_W-1:0] IrCaptureValue = 4'b0001;
  localparam int unsigned IdcodeW = 32;

  tap_state_e state;
  tap_state_e state_next;
  logic [IR_W-1:0] ir_shift;
  logic [IR_W-1:0] instruction;
  logic network;
  logic [IdcodeW-1:0] data_shift;
  logic [IdcodeW-1:0] data_capture;
  logic [IdcodeW-1:0] data_shifted;

  // CONTROLLER STATE
  always_comb begin
    unique case (state)
      TAP_TEST_LOGIC_RESET: state_next = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:         state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:        state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:        state_next = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      default:              state_next = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // The controller follows trst_n without a release synchronizer, as 1149.1 requires it to obey
  // TMS from the first TCK edge; TMS is held high around the release, so that edge stays in reset.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TAP_TEST_LOGIC_RESET;
    end else begin
      state <= state_next;
    end
  end

  assign tap_reset = state == TAP_TEST_LOGIC_RESET;

  // INSTRUCTION REGISTER
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift <= '0;
      instruction <= IR_IDCODE;
    end else begin
      unique case (state)
        TAP_TEST_LOGIC_RESET: instruction <= IR_IDCODE;
        TAP_CAPTURE_IR:       ir_shift <= IrCaptureValue;
        TAP_SHIFT_IR:         ir_shift <= {tdi, ir_shift[IR_W-1:1]};
        TAP_UPDATE_IR:        instruction <= ir_shift;
        default:              ;
      endcase
    end
  end

  // DATA REGISTERS
  // IDCODE and BYPASS share one shift register, whose length follows the instruction. The network
  // keeps its own registers.
  assign data_capture = (instruction == IR_IDCODE) ? IDCODE : '0;

  always_comb begin
    data_shifted = '0;
    if (instruction == IR_IDCODE) begin
      data_shifted = {tdi, data_shift[IdcodeW-1:1]};
    end else begin
      data_shifted[0] = tdi;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      data_shift <= '0;
    end else if (state == TAP_CAPTURE_DR) begin
      data_shift <= data_capture;
    end else if (state == TAP_SHIFT_DR) begin
      data_shift <= data_shifted;
    end
  end

  // ACCESS NETWORK
  assign network    = instruction == IR_NETWORK;
  assign dr_capture = (state == TAP_CAPTURE_DR) && network;
  assign dr_shift   = (state == TAP_SHIFT_DR) && network;
  assign dr_update  = (state == TAP_UPDATE_DR) && network;

  // TEST DATA OUTPUT
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      unique case (state)
        TAP_SHIFT_IR: tdo <= ir_shift[0];
        TAP_SHIFT_DR: tdo <= network ? network_tdo : data_shift[0];
        default:      tdo <= 1'b0;
      endcase
      tdo_en <= (state == TAP_SHIFT_IR) || (state == TAP_SHIFT_DR);
    end
  end

  // ASSERTIONS
  initial begin
    assert (IDCODE[0])
    else $fatal(1, "amb_tap: IDCODE bit 0 must be 1");
  end

  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_network_one_phase :
  assert property (@(posedge tck) disable iff (!trst_n) $onehot0(
      {dr_capture, dr_shift, dr_update}
  ));

  a_network_only_selected :
  assert property (@(posedge tck) disable iff (!trst_n)
      dr_capture || dr_shift || dr_update |-> instruction == IR_NETWORK);

  a_instruction_reset :
  assert property (@(posedge tck) disable iff (!trst_n) tap_reset |=> instruction == IR_IDCODE);

  a_tdo_low_when_disabled :
  assert property (@(posedge tck) disable iff (!trst_n) !tdo_en |-> !tdo);

  a_reset_on_five_tms :
  assert property (@(posedge tck) disable iff (!trst_n)
      tms [* 5] |-> state_next == TAP_TEST_LOGIC_RESET);
  /* verilator lint_on SYNCASYNCNET */

endmodule
