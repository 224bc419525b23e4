// Engine unit testbench over shapes from the builds, run side by side on one clock.
module amb_engine_tb;
  import amb_pkg::*;

  localparam amb_cfg_t Default = amb_build(BUILD_DEFAULT);
  localparam amb_cfg_t Minimum = amb_build(BUILD_MIN);
  localparam amb_cfg_t Maximum = amb_build(BUILD_MAX);
  localparam amb_cfg_t Spare = amb_build(BUILD_SPARE);
  localparam int unsigned Harnesses = 12;

  // Extra shapes for 55/AA by position at mux 1 and 4, and a raw space of LFSR width 15
  localparam amb_shape_t Depth640Mux1 = make_shape(640, 16, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
  localparam amb_shape_t Depth640Mux4 = make_shape(640, 16, PORT_SP, 4, 1, 1, 0, 0, BIRA_ESP, 0);
  localparam amb_shape_t Depth1536Mux1 = make_shape(1536, 16, PORT_SP, 1, 2, 2, 1, 0, BIRA_ESP,
                                                    0);
  localparam amb_shape_t Width15 = make_shape(16384, 8, PORT_SP, 8, 1, 1, 0, 0, BIRA_ESP, 0);

  logic clk;
  logic rst_n;
  logic [Harnesses-1:0] finished;
  int errors[Harnesses];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  // SHAPES
  amb_engine_harness #(
      .SHAPE(Default.shape[9]),
      .NAME ("640x32 mux 2")
  ) u_depth_640 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  amb_engine_harness #(
      .SHAPE        (Default.shape[2]),
      .NAME         ("3072x64 mux 8 R2"),
      .FAIL_PERMILLE(5)
  ) u_depth_3072 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  amb_engine_harness #(
      .SHAPE(Default.shape[5]),
      .NAME ("1536x32 mux 4 R2")
  ) u_depth_1536 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  amb_engine_harness #(
      .SHAPE        (Default.shape[6]),
      .NAME         ("1024x72 scrambled"),
      .FAIL_PERMILLE(10)
  ) u_scrambled (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[3]),
      .errors  (errors[3])
  );

  amb_engine_harness #(
      .SHAPE(Default.shape[10]),
      .NAME ("256x32 scrambled C2")
  ) u_small_scrambled (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[4]),
      .errors  (errors[4])
  );

  amb_engine_harness #(
      .SHAPE(Spare.shape[3]),
      .NAME ("512x24 mux 2 R3")
  ) u_spare_rows (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[5]),
      .errors  (errors[5])
  );

  amb_engine_harness #(
      .SHAPE(Minimum.shape[0]),
      .NAME ("64x8")
  ) u_minimum (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[6]),
      .errors  (errors[6])
  );

  amb_engine_harness #(
      .SHAPE    (Maximum.shape[0]),
      .NAME     ("65536x144 R4"),
      .ADDR_ONLY(1'b1)
  ) u_maximum (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[7]),
      .errors  (errors[7])
  );

  amb_engine_harness #(
      .SHAPE     (Depth640Mux1),
      .NAME      ("640x16 mux 1"),
      .PAIRS_ONLY(1'b1)
  ) u_depth_640_mux_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[8]),
      .errors  (errors[8])
  );

  amb_engine_harness #(
      .SHAPE     (Depth640Mux4),
      .NAME      ("640x16 mux 4 R1"),
      .PAIRS_ONLY(1'b1)
  ) u_depth_640_mux_4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[9]),
      .errors  (errors[9])
  );

  amb_engine_harness #(
      .SHAPE     (Depth1536Mux1),
      .NAME      ("1536x16 mux 1 R2"),
      .PAIRS_ONLY(1'b1)
  ) u_depth_1536_mux_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[10]),
      .errors  (errors[10])
  );

  // Raw space of 16,392 words, whose LFSR down order opens with a long out-of-range run
  amb_engine_harness #(
      .SHAPE    (Width15),
      .NAME     ("16384x8 mux 8 R1"),
      .ADDR_ONLY(1'b1)
  ) u_width_15 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[11]),
      .errors  (errors[11])
  );

  // RESULT
  initial begin
    int total;
    wait (rst_n);
    wait (&finished);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total != 0) $fatal(1, "amb_engine_tb: %0d errors", total);
    $display("amb_engine_tb: PASS");
    $finish;
  end

endmodule
