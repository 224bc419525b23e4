// Engine unit testbench over shapes from the builds, run side by side on one clock.
module amb_engine_tb;
  import amb_pkg::*;

  localparam amb_cfg_t Default = amb_build(BUILD_DEFAULT);
  localparam amb_cfg_t Minimum = amb_build(BUILD_MIN);
  localparam amb_cfg_t Maximum = amb_build(BUILD_MAX);
  localparam amb_cfg_t Spare = amb_build(BUILD_SPARE);
  localparam int unsigned Harnesses = 8;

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
