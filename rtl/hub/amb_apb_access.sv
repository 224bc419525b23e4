// Register access front end: APB and TAP arbitration, wait states and the response.
module amb_apb_access
  import amb_pkg::*;
  import amb_apb_pkg::*;
(
    input logic clk,
    input logic rst_n,  // core reset, release already synchronized to clk
    // APB4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    // TAP register access
    input logic tap_req,
    input logic tap_write,
    input logic [APB_ADDR_W-1:0] tap_addr,
    input logic [31:0] tap_wdata,
    output logic tap_done,
    output logic [31:0] tap_rdata,
    output logic tap_error,
    // Access under decode
    output amb_access_state_e access_state,
    output logic access_from_tap,
    output logic access_write,
    output logic [APB_ADDR_W-1:0] access_addr,
    output logic [31:0] access_wdata,
    output logic [3:0] access_strobe,
    output logic apb_collision,
    input logic access_error,
    input logic width_wait,
    input logic [31:0] current,
    input logic window_read,
    input logic [COLLAR_ID_W-1:0] window_collar,
    input logic [COLLAR_REG_W-1:0] window_reg,
    // Collar register window
    output logic coll_rd_req,
    output logic [COLLAR_ID_W-1:0] coll_rd_collar,
    output logic [COLLAR_REG_W-1:0] coll_rd_addr,
    input logic coll_rd_ack,
    input logic [31:0] coll_rd_data
);

  // Arbitration
  logic apb_pending;
  logic apb_taken;
  logic apb_waited;
  logic tap_pending;
  logic tap_taken;
  logic grant_apb;
  logic grant_tap;
  logic apb_reject;

  // Response
  logic [31:0] response_data;
  logic response_error;

  // ARBITRATION
  // One access at a time. A waiting APB access goes before a new TAP one; when both are new in
  // the same cycle the TAP wins, and a command from the APB in that cycle is rejected.
  assign apb_pending = psel && !apb_taken;
  assign tap_pending = tap_req && !tap_taken;
  assign grant_apb = (access_state == ACCESS_IDLE) && apb_pending && (apb_waited || !tap_pending);
  assign grant_tap = (access_state == ACCESS_IDLE) && tap_pending && !grant_apb;
  assign apb_collision = grant_tap && apb_pending && pwrite && tap_write
      && (paddr[APB_ADDR_W-1:2] == REG_CMD[15:2]) && (tap_addr[APB_ADDR_W-1:2] == REG_CMD[15:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_taken <= 1'b0;
      apb_waited <= 1'b0;
      tap_taken <= 1'b0;
      apb_reject <= '0;
      access_from_tap <= 1'b0;
      access_write <= 1'b0;
      access_addr <= '0;
      access_wdata <= '0;
      access_strobe <= '0;
    end else begin
      apb_reject <= apb_collision;
      if (grant_apb || apb_collision) begin
        apb_taken  <= 1'b1;
        apb_waited <= 1'b0;
      end else if (pready) begin
        apb_taken <= 1'b0;
      end else if (apb_pending) begin
        apb_waited <= 1'b1;
      end

      if (grant_tap) begin
        tap_taken <= 1'b1;
      end else if (tap_done) begin
        tap_taken <= 1'b0;
      end

      if (grant_apb) begin
        access_from_tap <= 1'b0;
        access_write <= pwrite;
        access_addr <= paddr;
        access_wdata <= pwdata;
        access_strobe <= pwrite ? pstrb : 4'h0;
      end else if (grant_tap) begin
        access_from_tap <= 1'b1;
        access_write <= tap_write;
        access_addr <= tap_addr;
        access_wdata <= tap_wdata;
        access_strobe <= tap_write ? 4'hF : 4'h0;
      end
    end
  end

  // ACCESS SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state <= ACCESS_IDLE;
      response_data <= '0;
      response_error <= 1'b0;
      pready <= 1'b0;
      pslverr <= 1'b0;
      tap_done <= 1'b0;
      coll_rd_req <= 1'b0;
      coll_rd_collar <= '0;
      coll_rd_addr <= '0;
    end else begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      tap_done <= 1'b0;
      coll_rd_req <= 1'b0;
      unique case (access_state)
        ACCESS_IDLE: begin
          if (grant_apb || grant_tap) access_state <= ACCESS_DECODE;
        end
        ACCESS_DECODE: begin
          if (width_wait) begin
            access_state <= ACCESS_DECODE;
          end else if (window_read && !access_write) begin
            coll_rd_req <= 1'b1;
            coll_rd_collar <= window_collar;
            coll_rd_addr <= window_reg;
            access_state <= ACCESS_COLLAR;
          end else begin
            response_data <= access_write ? '0 : current;
            response_error <= access_error;
            pready <= !access_from_tap;
            pslverr <= !access_from_tap && access_error;
            tap_done <= access_from_tap;
            access_state <= ACCESS_RESPOND;
          end
        end
        ACCESS_COLLAR: begin
          if (coll_rd_ack) begin
            response_data <= coll_rd_data;
            response_error <= 1'b0;
            pready <= !access_from_tap;
            tap_done <= access_from_tap;
            access_state <= ACCESS_RESPOND;
          end
        end
        ACCESS_RESPOND: access_state <= ACCESS_IDLE;
        default: access_state <= ACCESS_IDLE;
      endcase

      // The rejected APB command is answered beside the TAP access, which holds the register file.
      if (apb_reject) begin
        pready  <= 1'b1;
        pslverr <= 1'b1;
      end
    end
  end

  assign prdata = response_data;
  assign tap_rdata = response_data;
  assign tap_error = response_error;

  // ASSERTIONS
  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // A reset that starts low has no falling edge, so the flops take it at the first clock edge
  // and the check starts one edge later.
  a_apb_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !pready);

  a_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !access_from_tap || $past(
      apb_collision, 2
  ));

  a_tap_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tap_done |=> !tap_done);

  a_collar_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) coll_rd_req |=> !coll_rd_req);

  a_collar_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      coll_rd_ack |-> access_state == ACCESS_COLLAR);
  /* verilator lint_on SYNCASYNCNET */

endmodule
