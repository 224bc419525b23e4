// Collar port unit test over ten shapes: both port kinds, both read latencies, spares, scramble and ECC.
module tb_amb_collar_port;
  import amb_pkg::*;

  localparam int unsigned Harnesses = 10;

  // Shapes under test
  localparam amb_shape_t ShapeSp1 = make_shape(256, 32, PORT_SP, 2, 1, 1, 2, 8, BIRA_ESP, 0);
  localparam amb_shape_t ShapeSp2 = with_scramble(
      make_shape(1024, 72, PORT_SP, 4, 2, 2, 2, 0, BIRA_RM, 3), 4, 64'h3201, 16'h0004
  );
  localparam amb_shape_t ShapeDual1 = make_shape(512, 24, PORT_1R1W, 2, 1, 2, 2, 0, BIRA_ESP, 1);
  localparam amb_shape_t ShapeDual2 = make_shape(64, 39, PORT_1R1W, 1, 2, 1, 1, 8, BIRA_WORD, 0);
  localparam amb_shape_t ShapeWide = make_shape(128, 144, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0);
  // ECC shapes: every lane width, one to three lanes, whole-word
  localparam amb_shape_t ShapeEcc64 = with_ecc(
      make_shape(256, 144, PORT_SP, 4, 2, 1, 1, 0, BIRA_ESP, 0), ECC_D64
  );
  localparam amb_shape_t ShapeEcc16 = with_ecc(
      make_shape(128, 66, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 1), ECC_D16
  );
  localparam amb_shape_t ShapeEcc128 = with_ecc(
      make_shape(512, 137, PORT_SP, 4, 1, 1, 2, 0, BIRA_RM, 2), ECC_D128
  );
  localparam amb_shape_t ShapeEccWhole = with_ecc(
      with_whole_word(make_shape(64, 44, PORT_SP, 1, 2, 0, 0, 0, BIRA_NONE, 3)), ECC_D16
  );
  localparam amb_shape_t ShapeEcc32 = with_ecc(
      make_shape(64, 39, PORT_1R1W, 1, 2, 1, 1, 8, BIRA_WORD, 0), ECC_D32
  );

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

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeEcc64),
      .SEED (16),
      .NAME ("ecc_sp_lat2_256x144_d64")
  ) u_ecc64 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeEcc16),
      .SEED (17),
      .NAME ("ecc_1r1w_lat1_128x66_d16_cam")
  ) u_ecc16 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeEcc128),
      .SEED (18),
      .NAME ("ecc_sp_lat1_512x137_d128")
  ) u_ecc128 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeEccWhole),
      .SEED (19),
      .NAME ("ecc_sp_lat2_64x44_d16_whole")
  ) u_ecc_whole (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_amb_collar_port_harness #(
      .SHAPE(ShapeEcc32),
      .SEED (20),
      .NAME ("ecc_1r1w_lat2_64x39_d32_cam")
  ) u_ecc32 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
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
