// Two-entry skid buffer that registers valid, data and ready.
module amb_skid #(
    parameter type data_t = logic [31:0]
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  logic  skid_valid;
  data_t skid_data;
  logic  out_load;

  // Ready is the inverse of a flop, so no input sees a combinational path from out_ready.
  assign in_ready = !skid_valid;
  assign out_load = out_ready || !out_valid;

  // VALID FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_load) begin
      out_valid  <= skid_valid || in_valid;
      skid_valid <= 1'b0;
    end else if (in_valid && in_ready) begin
      skid_valid <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (!out_load && in_valid && in_ready) begin
      skid_data <= in_data;
    end
  end

  // ASSERTIONS
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_skid_only_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
  a_in_held :
  assume property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

endmodule
