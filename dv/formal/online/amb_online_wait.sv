// Counter of the cycles a presented functional request has waited, for the online port checkers.
module amb_online_wait
  import amb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  amb_func_req_t       func_req,
    input  amb_func_rsp_t       func_rsp,
    output logic                port_open,  // first cycle the port may be open, and every later one
    output logic          [1:0] rd_wait,
    output logic          [1:0] wr_wait
);

  // Counts saturate at 3, one past the bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open <= 1'b0;
      rd_wait   <= '0;
      wr_wait   <= '0;
    end else begin
      port_open <= 1'b1;
      if (port_open && func_req.rd_valid && !func_rsp.rd_ready) begin
        rd_wait <= (rd_wait == 2'd3) ? 2'd3 : rd_wait + 2'd1;
      end else begin
        rd_wait <= '0;
      end
      if (port_open && func_req.wr_valid && !func_rsp.wr_ready) begin
        wr_wait <= (wr_wait == 2'd3) ? 2'd3 : wr_wait + 2'd1;
      end else begin
        wr_wait <= '0;
      end
    end
  end

endmodule
