// Online test unit bench: eight port shapes, four with ECC, random traffic and directed cases.
module tb_amb_online
  import amb_pkg::*;
#(
    // One bit per harness, in the order below; a cleared bit leaves that harness out of the build
    parameter logic [7:0] HARNESS_MASK = 8'hff
);

  localparam int unsigned Harnesses = 8;

  // Shapes under test
  localparam amb_shape_t ShapeSp1 = make_shape(96, 32, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
  localparam amb_shape_t ShapeSp2 = with_scramble(
      make_shape(128, 72, PORT_SP, 2, 2, 1, 1, 0, BIRA_ESP, 0), 3, 64'h201, 16'h0001
  );
  localparam amb_shape_t ShapeDual1 = make_shape(64, 24, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0);
  localparam amb_shape_t ShapeDual2 = make_shape(128, 39, PORT_1R1W, 2, 2, 1, 1, 0, BIRA_ESP, 0);
  // ECC shapes: several lanes with spares, several lanes with the CAM, one whole-word lane
  localparam amb_shape_t ShapeEccSp = with_ecc(
      make_shape(128, 78, PORT_SP, 2, 2, 1, 1, 0, BIRA_ESP, 0), ECC_D32
  );
  localparam amb_shape_t ShapeEccDual = with_ecc(
      make_shape(64, 66, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0), ECC_D16
  );
  localparam amb_shape_t ShapeEccWhole = with_ecc(
      with_whole_word(make_shape(64, 72, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)), ECC_D64
  );
  // Whole word of two lanes, for the scrub's mixed-lane rule
  localparam amb_shape_t ShapeEccWhole2 = with_ecc(
      with_whole_word(make_shape(64, 44, PORT_SP, 1, 2, 0, 0, 0, BIRA_NONE, 0)), ECC_D16
  );

  logic clk;
  logic [Harnesses-1:0] done;
  int unsigned errors[Harnesses];
  int unsigned worst[Harnesses];

  initial clk = 1'b0;
  always #5 clk = !clk;

  if (HARNESS_MASK[0]) begin : g_sp1
    tb_amb_online_harness #(
        .SHAPE (ShapeSp1),
        .SEED  (21),
        .REPAIR(1'b0),
        .CYCLES(24000),
        .NAME  ("sp_lat1_96x32")
    ) u_sp1 (
        .clk       (clk),
        .done      (done[0]),
        .errors    (errors[0]),
        .worst_wait(worst[0])
    );
  end else begin : g_sp1_off
    assign done[0] = 1'b1;
    assign errors[0] = 0;
    assign worst[0] = 0;
  end

  if (HARNESS_MASK[1]) begin : g_sp2
    tb_amb_online_harness #(
        .SHAPE (ShapeSp2),
        .SEED  (22),
        .REPAIR(1'b1),
        .CYCLES(24000),
        .NAME  ("sp_lat2_128x72_repaired")
    ) u_sp2 (
        .clk       (clk),
        .done      (done[1]),
        .errors    (errors[1]),
        .worst_wait(worst[1])
    );
  end else begin : g_sp2_off
    assign done[1] = 1'b1;
    assign errors[1] = 0;
    assign worst[1] = 0;
  end

  if (HARNESS_MASK[2]) begin : g_dual1
    tb_amb_online_harness #(
        .SHAPE (ShapeDual1),
        .SEED  (23),
        .REPAIR(1'b1),
        .CYCLES(24000),
        .NAME  ("1r1w_lat1_64x24_cam")
    ) u_dual1 (
        .clk       (clk),
        .done      (done[2]),
        .errors    (errors[2]),
        .worst_wait(worst[2])
    );
  end else begin : g_dual1_off
    assign done[2] = 1'b1;
    assign errors[2] = 0;
    assign worst[2] = 0;
  end

  if (HARNESS_MASK[3]) begin : g_dual2
    tb_amb_online_harness #(
        .SHAPE (ShapeDual2),
        .SEED  (24),
        .REPAIR(1'b1),
        .CYCLES(24000),
        .NAME  ("1r1w_lat2_128x39_repaired")
    ) u_dual2 (
        .clk       (clk),
        .done      (done[3]),
        .errors    (errors[3]),
        .worst_wait(worst[3])
    );
  end else begin : g_dual2_off
    assign done[3] = 1'b1;
    assign errors[3] = 0;
    assign worst[3] = 0;
  end

  if (HARNESS_MASK[4]) begin : g_ecc_sp
    tb_amb_online_harness #(
        .SHAPE (ShapeEccSp),
        .SEED  (25),
        .REPAIR(1'b1),
        .CYCLES(24000),
        .NAME  ("ecc_sp_lat2_128x78_d32_repaired")
    ) u_ecc_sp (
        .clk       (clk),
        .done      (done[4]),
        .errors    (errors[4]),
        .worst_wait(worst[4])
    );
  end else begin : g_ecc_sp_off
    assign done[4] = 1'b1;
    assign errors[4] = 0;
    assign worst[4] = 0;
  end

  if (HARNESS_MASK[5]) begin : g_ecc_dual
    tb_amb_online_harness #(
        .SHAPE (ShapeEccDual),
        .SEED  (26),
        .REPAIR(1'b1),
        .CYCLES(16000),
        .NAME  ("ecc_1r1w_lat1_64x66_d16_cam")
    ) u_ecc_dual (
        .clk       (clk),
        .done      (done[5]),
        .errors    (errors[5]),
        .worst_wait(worst[5])
    );
  end else begin : g_ecc_dual_off
    assign done[5] = 1'b1;
    assign errors[5] = 0;
    assign worst[5] = 0;
  end

  if (HARNESS_MASK[6]) begin : g_ecc_whole
    tb_amb_online_harness #(
        .SHAPE (ShapeEccWhole),
        .SEED  (27),
        .REPAIR(1'b0),
        .CYCLES(16000),
        .NAME  ("ecc_sp_lat1_64x72_d64_whole")
    ) u_ecc_whole (
        .clk       (clk),
        .done      (done[6]),
        .errors    (errors[6]),
        .worst_wait(worst[6])
    );
  end else begin : g_ecc_whole_off
    assign done[6] = 1'b1;
    assign errors[6] = 0;
    assign worst[6] = 0;
  end

  if (HARNESS_MASK[7]) begin : g_ecc_whole2
    tb_amb_online_harness #(
        .SHAPE (ShapeEccWhole2),
        .SEED  (28),
        .REPAIR(1'b0),
        .CYCLES(12000),
        .NAME  ("ecc_sp_lat2_64x44_d16_whole")
    ) u_ecc_whole2 (
        .clk       (clk),
        .done      (done[7]),
        .errors    (errors[7]),
        .worst_wait(worst[7])
    );
  end else begin : g_ecc_whole2_off
    assign done[7] = 1'b1;
    assign errors[7] = 0;
    assign worst[7] = 0;
  end

  initial begin
    int unsigned total;
    int unsigned worst_all;
    fork
      wait (&done);
      begin
        #20_000_000;
        $display("ERROR timeout");
      end
    join_any
    total = (&done) ? 0 : 1;
    if (HARNESS_MASK == '0) begin
      $display("ERROR no harness built");
      total++;
    end
    worst_all = 0;
    for (int h = 0; h < Harnesses; h++) begin
      total += errors[h];
      if (worst[h] > worst_all) worst_all = worst[h];
    end
    $display("worst functional wait over all shapes: %0d cycles", worst_all);
    if (total == 0) $display("PASS tb_amb_online");
    else $display("FAIL tb_amb_online: %0d errors", total);
    $finish;
  end

endmodule
