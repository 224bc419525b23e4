// Runs every Monte Carlo lane of the redundancy analysis side by side, one amb_bira per lane.
module tb_bira_mc;
  import amb_pkg::*;

  // SHAPES
  // Lane order and names match the map generator's lanes().
  localparam amb_shape_t R1C1 = make_shape(512, 64, PORT_SP, 4, 1, 1, 1, 0, BIRA_ESP, 0);
  localparam amb_shape_t R2C1 = make_shape(2048, 39, PORT_SP, 4, 1, 2, 1, 0, BIRA_ESP, 0);
  localparam amb_shape_t R2C2 = with_scramble(
      make_shape(1024, 72, PORT_SP, 4, 2, 2, 2, 0, BIRA_ESP, 0), 4, 64'h3201, 16'h0004
  );
  localparam amb_shape_t R4C4 = make_shape(4096, 72, PORT_SP, 8, 2, 4, 4, 0, BIRA_ESP, 0);
  localparam amb_shape_t R0C2 = with_scramble(
      make_shape(256, 32, PORT_SP, 2, 1, 0, 2, 0, BIRA_ESP, 0), 3, 64'h201, 16'h0001
  );
  localparam amb_shape_t R4C0 = make_shape(1024, 40, PORT_SP, 4, 1, 4, 0, 0, BIRA_ESP, 0);
  localparam amb_shape_t R0C4 = make_shape(320, 20, PORT_SP, 2, 1, 0, 4, 0, BIRA_ESP, 0);
  localparam amb_shape_t R3C3 = make_shape(512, 24, PORT_SP, 2, 1, 3, 3, 0, BIRA_ESP, 0);
  localparam amb_shape_t W640 = make_shape(640, 32, PORT_SP, 2, 1, 0, 0, 8, BIRA_WORD, 0);
  localparam amb_shape_t W128 = make_shape(128, 64, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0);
  localparam int unsigned LANES = 18;

  function automatic amb_shape_t with_bira(input amb_shape_t shape, input amb_bira_e bira);
    amb_shape_t result;
    result = shape;
    result.bira = bira;
    return result;
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES-1:0] finished;

  always #1 clk = ~clk;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // LANES
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R1C1, BIRA_ESP)),
      .NAME ("r1c1_esp"),
      .SEED (11)
  ) u_lane0 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[0])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R1C1, BIRA_RM)),
      .NAME ("r1c1_rm"),
      .SEED (12)
  ) u_lane1 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[1])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R2C1, BIRA_ESP)),
      .NAME ("r2c1_esp"),
      .SEED (21)
  ) u_lane2 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[2])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R2C1, BIRA_RM)),
      .NAME ("r2c1_rm"),
      .SEED (22)
  ) u_lane3 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[3])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R2C2, BIRA_ESP)),
      .NAME ("r2c2_esp"),
      .SEED (31)
  ) u_lane4 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[4])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R2C2, BIRA_RM)),
      .NAME ("r2c2_rm"),
      .SEED (32)
  ) u_lane5 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[5])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R4C4, BIRA_ESP)),
      .NAME ("r4c4_esp"),
      .SEED (41)
  ) u_lane6 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[6])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R4C4, BIRA_RM)),
      .NAME ("r4c4_rm"),
      .SEED (42)
  ) u_lane7 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[7])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R0C2, BIRA_ESP)),
      .NAME ("r0c2_esp"),
      .SEED (51)
  ) u_lane8 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[8])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R0C2, BIRA_RM)),
      .NAME ("r0c2_rm"),
      .SEED (52)
  ) u_lane9 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[9])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R4C0, BIRA_ESP)),
      .NAME ("r4c0_esp"),
      .SEED (61)
  ) u_lane10 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[10])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R4C0, BIRA_RM)),
      .NAME ("r4c0_rm"),
      .SEED (62)
  ) u_lane11 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[11])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R0C4, BIRA_ESP)),
      .NAME ("r0c4_esp"),
      .SEED (71)
  ) u_lane12 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[12])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R0C4, BIRA_RM)),
      .NAME ("r0c4_rm"),
      .SEED (72)
  ) u_lane13 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[13])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R3C3, BIRA_ESP)),
      .NAME ("r3c3_esp"),
      .SEED (81)
  ) u_lane14 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[14])
  );
  tb_bira_mc_lane #(
      .SHAPE(with_bira(R3C3, BIRA_RM)),
      .NAME ("r3c3_rm"),
      .SEED (82)
  ) u_lane15 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[15])
  );
  tb_bira_mc_lane #(
      .SHAPE(W640),
      .NAME ("w640x32"),
      .SEED (91)
  ) u_lane16 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[16])
  );
  tb_bira_mc_lane #(
      .SHAPE(W128),
      .NAME ("w128x64"),
      .SEED (92)
  ) u_lane17 (
      .clk(clk),
      .rst_n(rst_n),
      .finished(finished[17])
  );

  // END
  initial begin
    longint cycles;
    cycles = 0;
    while (finished !== '1) begin
      @(posedge clk);
      cycles++;
    end
    $display("tb_bira_mc: all lanes finished after %0d cycles", cycles);
    $finish;
  end

endmodule
