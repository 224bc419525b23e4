// Fuse array port: one registered request, in-order response tracking and a read data buffer.
module amb_fuse_ctrl
  import amb_pkg::*;
#(
    parameter int unsigned DEPTH = 4,  // requests in flight, read data buffered included
    localparam int unsigned CountW = clog2u(DEPTH + 1),
    localparam int unsigned PtrW = (DEPTH > 1) ? clog2u(DEPTH) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Operations from the controller
    input  logic                   op_valid,
    output logic                   op_ready,
    input  logic                   op_write,
    input  logic [FUSE_ADDR_W-1:0] op_addr,
    input  logic [           31:0] op_wdata,
    // Read data, in request order
    output logic                   rd_valid,
    input  logic                   rd_pop,
    output logic [           31:0] rd_data,
    output logic                   idle,
    // Fuse array
    output logic                   fuse_req_valid,
    input  logic                   fuse_req_ready,
    output logic                   fuse_req_write,
    output logic [FUSE_ADDR_W-1:0] fuse_req_addr,
    output logic [           31:0] fuse_req_wdata,
    input  logic                   fuse_rsp_valid,
    input  logic [           31:0] fuse_rsp_rdata
);

  // REQUEST REGISTER
  logic req_valid_q;
  logic req_write_q;
  logic [FUSE_ADDR_W-1:0] req_addr_q;
  logic [31:0] req_wdata_q;
  logic req_taken;
  logic op_taken;

  // Every request holds a credit from the operation until its read data leaves the buffer, or
  // until its response for a write. The response port has no backpressure, so this bounds it.
  logic [CountW-1:0] sent_count;  // accepted by the array, response not yet back
  logic [CountW-1:0] data_count;  // read data buffered
  logic [CountW:0] reserved;

  assign reserved = (CountW + 1)'(sent_count) + (CountW + 1)'(data_count) + (CountW + 1)'(req_valid_q);
  assign op_ready = (!req_valid_q || fuse_req_ready) && (reserved < (CountW + 1)'(DEPTH));
  assign op_taken = op_valid && op_ready;
  assign req_taken = req_valid_q && fuse_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (op_taken) begin
      req_valid_q <= 1'b1;
      req_write_q <= op_write;
      req_addr_q  <= op_addr;
      req_wdata_q <= op_write ? op_wdata : '0;
    end else if (req_taken) begin
      req_valid_q <= 1'b0;
    end
  end

  assign fuse_req_valid = req_valid_q;
  assign fuse_req_write = req_write_q;
  assign fuse_req_addr  = req_addr_q;
  assign fuse_req_wdata = req_wdata_q;

  // RESPONSE ORDER
  // One bit per request in flight: write responses carry no data and are dropped here.
  logic [DEPTH-1:0] kind_q;  // 1 for a write, oldest in bit 0
  logic rsp_is_write;
  logic rsp_read;

  assign rsp_is_write = kind_q[0];
  assign rsp_read = fuse_rsp_valid && !rsp_is_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= '0;
      sent_count <= '0;
    end else begin
      case ({
        req_taken, fuse_rsp_valid
      })
        2'b10: begin
          kind_q[PtrW'(sent_count)] <= req_write_q;
          sent_count <= sent_count + 1'b1;
        end
        2'b01: begin
          kind_q <= kind_q >> 1;
          sent_count <= sent_count - 1'b1;
        end
        2'b11: begin
          kind_q <= kind_q >> 1;
          kind_q[PtrW'(sent_count-1'b1)] <= req_write_q;
        end
        default: ;
      endcase
    end
  end

  // READ DATA BUFFER
  logic [DEPTH-1:0][31:0] data_q;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic popped;

  assign popped = rd_pop && rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      data_count <= '0;
    end else begin
      if (rsp_read) wr_ptr <= (int'(wr_ptr) == DEPTH - 1) ? '0 : wr_ptr + 1'b1;
      if (popped) rd_ptr <= (int'(rd_ptr) == DEPTH - 1) ? '0 : rd_ptr + 1'b1;
      data_count <= data_count + CountW'(rsp_read) - CountW'(popped);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_read) data_q[wr_ptr] <= fuse_rsp_rdata;
  end

  assign rd_valid = data_count != '0;
  assign rd_data  = data_q[rd_ptr];
  assign idle     = !req_valid_q && (sent_count == '0) && (data_count == '0);

  // ASSERTIONS
  // The reset also disables the assertions, which the linter counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_req_valid && !fuse_req_ready |=> fuse_req_valid &&
      $stable(
      {fuse_req_write, fuse_req_addr, fuse_req_wdata}
  ));
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_rsp_valid |-> sent_count != '0);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= (CountW + 1)'(DEPTH));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> rd_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
