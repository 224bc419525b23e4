// Collar unit test: March C- and the fail counters through the whole collar on four shapes.
module tb_amb_collar;
  import amb_pkg::*;

  localparam int unsigned Harnesses = 4;

  // Shapes under test
  localparam amb_shape_t ShapeSp = make_shape(256, 32, PORT_SP, 2, 1, 1, 2, 0, BIRA_ESP, 0);
  localparam amb_shape_t ShapeDual = make_shape(128, 24, PORT_1R1W, 4, 2, 2, 1, 0, BIRA_ESP, 0);
  localparam amb_shape_t ShapeBare = make_shape(512, 16, PORT_SP, 4, 2, 0, 0, 0, BIRA_NONE, 0);
  localparam amb_shape_t ShapeScrambled = with_scramble(
      make_shape(256, 32, PORT_SP, 2, 1, 0, 2, 0, BIRA_ESP, 5), 3, 64'h201, 16'h0001
  );

  logic clk;
  logic [Harnesses-1:0] done;
  int unsigned errors[Harnesses];

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_amb_collar_harness #(
      .SHAPE    (ShapeSp),
      .COLLAR_ID(3),
      .SEED     (21),
      .NAME     ("collar_sp_lat1_256x32")
  ) u_sp (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_amb_collar_harness #(
      .SHAPE    (ShapeDual),
      .COLLAR_ID(17),
      .SEED     (22),
      .NAME     ("collar_1r1w_lat2_128x24")
  ) u_dual (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_amb_collar_harness #(
      .SHAPE    (ShapeScrambled),
      .COLLAR_ID(63),
      .SEED     (23),
      .NAME     ("collar_sp_lat1_256x32_scrambled")
  ) u_scrambled (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_amb_collar_harness #(
      .SHAPE    (ShapeBare),
      .COLLAR_ID(0),
      .SEED     (24),
      .NAME     ("collar_sp_lat2_512x16_bare")
  ) u_bare (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int unsigned total;
    fork
      wait (&done);
      begin
        #20_000_000;
        $display("ERROR timeout");
      end
    join_any
    total = (&done) ? 0 : 1;
    for (int h = 0; h < Harnesses; h++) total += errors[h];
    if (total == 0) $display("PASS tb_amb_collar");
    else $display("FAIL tb_amb_collar: %0d errors", total);
    $finish;
  end

endmodule
