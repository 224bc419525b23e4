// Multi-stage synchronizer for single-bit or independent level signals into the clk domain.
module amb_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] stage;

  // SYNCHRONIZER CHAIN
  // Keep stops synthesis from merging the stages with flops of the same function elsewhere.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {STAGES{RESET_VALUE}};
    end else begin
      stage[0] <= d;
      for (int i = 1; i < int'(STAGES); i++) stage[i] <= stage[i-1];
    end
  end

  assign q = stage[STAGES-1];

  // ASSERTIONS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "amb_sync: at least two stages");
  end

endmodule
