// Reset synchronizer that asserts asynchronously and releases after the last stage fills.
module amb_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  // The chain is clocked by design and its last stage is the reset of every flop behind it.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage;
  /* verilator lint_on SYNCASYNCNET */

  // RELEASE CHAIN
  // Keep stops synthesis from merging these flops with any other flop of the same function, which
  // would give the chain's output and the reset tree a shared driver outside the synchronizer.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage[0] <= 1'b1;
      for (int i = 1; i < int'(STAGES); i++) stage[i] <= stage[i-1];
    end
  end

  assign rst_n_sync = stage[STAGES-1];

  // ASSERTIONS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "amb_rst_sync: at least two stages");
  end

endmodule
