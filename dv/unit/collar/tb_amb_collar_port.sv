// Collar port unit test over five shapes: both port kinds, both read latencies, spares and scramble.
module tb_amb_collar_port;
  import amb_pkg::*;

  localparam int unsigned Harnesses = 5;

  // Shapes under test
  localparam amb_shape_t ShapeSp1 = make_shape(256, 32, PORT_SP, 2, 1, 1, 2, 8, BIRA_ESP, 0);
  localparam amb_shape_t ShapeSp2 = with_scramble(
      make_shape(1024, 72, PORT_SP, 4, 2, 2, 2, 0, BIRA_RM, 3), 4, 64'h3201, 16'h0004
  );
  localparam amb_shape_t ShapeDual1 = make_shape(512, 24, PORT_1R1W, 2, 1, 2, 2, 0, BIRA_ESP, 1);
  localparam amb_shape_t ShapeDual2 = make_shape(64, 39, PORT_1R1W, 1, 2, 1, 1, 8, BIRA_WORD, 0);
  localparam amb_shape_t ShapeWide = make_shape(128, 144, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0);

  logic clk;
  logic [Harnesses-1:0] done;
  int unsigned errors[Harnesses];

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeSp1),
      .SEED (11),
      .NAME ("sp_lat1_256x32")
  ) u_sp1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeSp2),
      .SEED (12),
      .NAME ("sp_lat2_1024x72_scrambled")
  ) u_sp2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeDual1),
      .SEED (13),
      .NAME ("1r1w_lat1_512x24")
  ) u_dual1 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeDual2),
      .SEED (14),
      .NAME ("1r1w_lat2_64x39")
  ) u_dual2 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeWide),
      .SEED (15),
      .NAME ("sp_lat2_128x144")
  ) u_wide (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int unsigned total;
    fork
      wait (&done);
      begin
        #2_000_000;
        $display("ERROR timeout");
      end
    join_any
    total = (&done) ? 0 : 1;
    for (int h = 0; h < Harnesses; h++) total += errors[h];
    if (total == 0) $display("PASS tb_amb_collar_port");
    else $display("FAIL tb_amb_collar_port: %0d errors", total);
    $finish;
  end

endmodule
