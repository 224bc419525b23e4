// Redundancy analysis unit testbench: directed cases and random maps on shapes from the builds.
module tb_amb_bira;
  import amb_pkg::*;

  localparam amb_cfg_t Default = amb_build(BUILD_DEFAULT);
  localparam amb_cfg_t Maximum = amb_build(BUILD_MAX);
  localparam amb_cfg_t Spare = amb_build(BUILD_SPARE);
  localparam int unsigned Harnesses = 19;
  localparam int unsigned Maps = 300;

  // Small extra shapes: the 4/4 spare set on 8 data bits under both schemes, and 1/1 under RM
  localparam amb_shape_t Tiny44Rm = make_shape(1024, 8, PORT_SP, 8, 2, 4, 4, 0, BIRA_RM, 0);
  localparam amb_shape_t Tiny11Rm = make_shape(256, 8, PORT_SP, 2, 1, 1, 1, 0, BIRA_RM, 0);
  localparam amb_shape_t Tiny22Rm = make_shape(256, 12, PORT_SP, 4, 1, 2, 2, 0, BIRA_RM, 0);

  logic clk;
  logic rst_n;
  logic [Harnesses-1:0] finished;
  int errors[Harnesses];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  tb_amb_bira_harness #(
      .SHAPE(Default.shape[0]),
      .NAME ("default c0 4096x72 RM 4/4"),
      .SEED (1),
      .MAPS (Maps)
  ) u_h0 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[0]),
      .errors(errors[0])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[1]),
      .NAME ("default c1 4096x72 ESP 4/4"),
      .SEED (2),
      .MAPS (Maps)
  ) u_h1 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[1]),
      .errors(errors[1])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[2]),
      .NAME ("default c2 3072x64 ESP 2/2"),
      .SEED (3),
      .MAPS (Maps)
  ) u_h2 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[2]),
      .errors(errors[2])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[4]),
      .NAME ("default c4 2048x39 RM 2/1"),
      .SEED (4),
      .MAPS (Maps)
  ) u_h3 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[3]),
      .errors(errors[3])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[6]),
      .NAME ("default c6 1024x72 RM 2/2 scrambled"),
      .SEED (5),
      .MAPS (Maps)
  ) u_h4 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[4]),
      .errors(errors[4])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[7]),
      .NAME ("default c7 1024x32 ESP 1/1"),
      .SEED (6),
      .MAPS (Maps)
  ) u_h5 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[5]),
      .errors(errors[5])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[10]),
      .NAME ("default c10 256x32 ESP 0/2 scrambled"),
      .SEED (7),
      .MAPS (Maps)
  ) u_h6 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[6]),
      .errors(errors[6])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[9]),
      .NAME ("default c9 640x32 WORD"),
      .SEED (8),
      .MAPS (Maps)
  ) u_h7 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[7]),
      .errors(errors[7])
  );
  tb_amb_bira_harness #(
      .SHAPE(Default.shape[14]),
      .NAME ("default c14 64x32 NONE"),
      .SEED (9),
      .MAPS (Maps)
  ) u_h8 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[8]),
      .errors(errors[8])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[0]),
      .NAME ("spare c0 256x16 ESP 0/1"),
      .SEED (10),
      .MAPS (Maps)
  ) u_h9 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[9]),
      .errors(errors[9])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[1]),
      .NAME ("spare c1 256x16 RM 1/0"),
      .SEED (11),
      .MAPS (Maps)
  ) u_h10 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[10]),
      .errors(errors[10])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[3]),
      .NAME ("spare c3 512x24 RM 3/3"),
      .SEED (12),
      .MAPS (Maps)
  ) u_h11 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[11]),
      .errors(errors[11])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[4]),
      .NAME ("spare c4 1024x8 ESP 4/4"),
      .SEED (13),
      .MAPS (Maps)
  ) u_h12 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[12]),
      .errors(errors[12])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[5]),
      .NAME ("spare c5 1024x40 RM 4/0"),
      .SEED (14),
      .MAPS (Maps)
  ) u_h13 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[13]),
      .errors(errors[13])
  );
  tb_amb_bira_harness #(
      .SHAPE(Spare.shape[6]),
      .NAME ("spare c6 320x20 ESP 0/4"),
      .SEED (15),
      .MAPS (Maps)
  ) u_h14 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[14]),
      .errors(errors[14])
  );
  tb_amb_bira_harness #(
      .SHAPE(Maximum.shape[0]),
      .NAME ("maximum 65536x144 ESP 4/4"),
      .SEED (16),
      .MAPS (Maps)
  ) u_h15 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[15]),
      .errors(errors[15])
  );
  tb_amb_bira_harness #(
      .SHAPE(Tiny44Rm),
      .NAME ("extra 1024x8 RM 4/4"),
      .SEED (17),
      .MAPS (Maps)
  ) u_h16 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[16]),
      .errors(errors[16])
  );
  tb_amb_bira_harness #(
      .SHAPE(Tiny11Rm),
      .NAME ("extra 256x8 RM 1/1"),
      .SEED (18),
      .MAPS (Maps)
  ) u_h17 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[17]),
      .errors(errors[17])
  );
  tb_amb_bira_harness #(
      .SHAPE(Tiny22Rm),
      .NAME ("extra 256x12 RM 2/2"),
      .SEED (19),
      .MAPS (Maps)
  ) u_h18 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[18]),
      .errors(errors[18])
  );

  initial begin
    int total;
    wait (&finished);
    total = 0;
    foreach (errors[h]) total += errors[h];
    if (total == 0) $display("PASS tb_amb_bira");
    else $display("FAIL tb_amb_bira: %0d errors", total);
    $finish;
  end

endmodule
