// Four-phase request and acknowledge between the TAP register access and the core register file.
module amb_tap_bridge
  import amb_pkg::*;
(
    // TAP side
    input logic tck,
    input logic trst_n,
    input logic tap_reset,
    input logic access_capture,
    input logic access_start,
    input logic access_key_error,
    input logic [NET_ACCESS_W-1:0] access_shift,
    output logic [NET_ACCESS_W-1:0] access_capture_value,
    output logic [NET_STATUS_W-1:0] status_capture_value,
    // Core side
    input logic clk,
    input logic rst_n,  // core reset, release already synchronized to clk
    output logic tap_req,
    output logic tap_write,
    output logic [APB_ADDR_W-1:0] tap_addr,
    output logic [31:0] tap_wdata,
    input logic tap_done,
    input logic [31:0] tap_rdata,
    input logic tap_error,
    input logic [NET_STATUS_W-1:0] status_word
);

  localparam int unsigned SyncStages = 2;

  typedef enum logic [1:0] {
    LINK_IDLE    = 2'd0,
    LINK_REQUEST = 2'd1,
    LINK_RETURN  = 2'd2
  } link_state_e;

  typedef enum logic [1:0] {
    CORE_IDLE   = 2'd0,
    CORE_ACCESS = 2'd1,
    CORE_ACK    = 2'd2
  } core_state_e;

  // TCK domain
  logic tck_core_rst_n;
  logic core_live;  // core out of reset at the last TCK edge
  logic ack_tck;
  link_state_e link_state;
  logic req;
  logic pending;
  logic start;
  logic outstanding;
  logic [SyncStages-1:0] tap_warm;
  logic update_start;
  logic owed;
  logic taken;
  logic dropped;
  logic lost_pending;
  logic rejected;
  logic held;
  logic held_error;
  logic held_lost;
  logic [31:0] held_rdata;
  logic access_write;
  logic [APB_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic [NET_STATUS_W-1:0] status_tck;
  logic [NET_STATUS_W-1:0] status_previous;
  logic [NET_STATUS_W-1:0] status_stable;

  // Core domain
  logic req_core;
  logic [SyncStages-1:0] warm;
  logic sync_valid;
  logic seen_low;
  logic accept;
  logic stale;
  core_state_e core_state;
  logic ack;
  logic ack_error;
  logic ack_lost;
  logic [31:0] ack_rdata;

  // RESETS
  // The owed record is the copy of the TAP side's report that a TAP reset leaves alone, and the
  // TAP side's own flops are the copy that a core reset leaves alone. Each copy rebuilds the other
  // on the third TCK edge after its reset ends, so only resets closer than that lose the report.
  amb_rst_sync #(
      .STAGES(SyncStages)
  ) u_tck_core_reset (
      .clk       (tck),
      .rst_n     (rst_n),
      .rst_n_sync(tck_core_rst_n)
  );

  // TCK SIDE
  // These flops share the controller's trst_n without a release synchronizer. Test-Logic-Reset
  // holds them clear over the first edges after the release, so a recovery violation is harmless.
  amb_sync #(
      .WIDTH (1),
      .STAGES(SyncStages)
  ) u_ack_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (ack),
      .q    (ack_tck)
  );

  // The core reset asserts asynchronously, so it enters the take logic through this one flop,
  // and every flop of a take acts on the sampled value. Only the owed record resets from it.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      core_live <= 1'b0;
    end else begin
      core_live <= tck_core_rst_n;
    end
  end

  assign start = access_start;
  assign outstanding = pending || (link_state == LINK_REQUEST) || held;
  assign taken = access_capture && (held || lost_pending);
  assign dropped = owed && !outstanding && !lost_pending && !access_capture && tap_warm[SyncStages-1];

  // Request, held result and start checks
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      link_state <= LINK_IDLE;
      req <= 1'b0;
      pending <= 1'b0;
      rejected <= 1'b0;
      held <= 1'b0;
      held_error <= 1'b0;
      held_lost <= 1'b0;
      held_rdata <= '0;
    end else if (tap_reset) begin
      link_state <= LINK_IDLE;
      req <= 1'b0;
      pending <= 1'b0;
      rejected <= 1'b0;
      held <= 1'b0;
    end else begin
      if (access_capture) begin
        held <= 1'b0;
        rejected <= 1'b0;
      end

      // A start with a wrong key performs nothing and is reported as rejected.
      if ((start && outstanding) || access_key_error) begin
        rejected <= 1'b1;
      end else if (start) begin
        pending <= 1'b1;
      end

      unique case (link_state)
        LINK_IDLE: begin
          if (pending && !ack_tck) begin
            pending <= 1'b0;
            req <= 1'b1;
            link_state <= LINK_REQUEST;
          end
        end
        LINK_REQUEST: begin
          // The response is stable from before ack rises until req falls, so it is taken as is. A
          // core reset ends that guarantee while the synchronizer still carries ack. core_live
          // falls at the first edge after the reset, so from the second edge nothing is taken
          // until the core is out of reset, and the request is then answered lost.
          if (ack_tck && core_live) begin
            req <= 1'b0;
            held <= 1'b1;
            held_error <= ack_error;
            held_lost <= ack_lost;
            held_rdata <= ack_rdata;
            link_state <= LINK_RETURN;
          end
        end
        LINK_RETURN: begin
          if (!ack_tck) begin
            link_state <= LINK_IDLE;
          end
        end
        default: link_state <= LINK_IDLE;
      endcase
    end
  end

  // Access payload
  // A TAP reset leaves the payload alone, because the core can still take a request that the reset
  // dropped while it crosses the synchronizer, and must then perform the access that was issued.
  always_ff @(posedge tck) begin
    if (start && !outstanding) begin
      access_write <= access_shift[NET_IN_WRITE];
      access_addr  <= access_shift[NET_IN_ADDR_LSB+:APB_ADDR_W];
      access_wdata <= access_shift[NET_IN_WDATA_LSB+:32];
    end
  end

  // Owed record
  // An access starts at the falling edge in Update-DR, where 1149.1 updates a data register, so
  // that edge is kept until the next rising edge, which a TAP reset in between cannot stop.
  always_ff @(negedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      update_start <= 1'b0;
    end else begin
      update_start <= start;
    end
  end

  // A capture takes the report at the rising edge that leaves Capture-DR, as the TAP side does.
  always_ff @(posedge tck or negedge tck_core_rst_n) begin
    if (!tck_core_rst_n) begin
      owed <= 1'b0;
    end else begin
      owed <= (owed && !taken) || update_start || pending || (link_state == LINK_REQUEST)
          || ((held || lost_pending) && !access_capture);
    end
  end

  // The report is set again from the owed record only once trst_n has been high for the same
  // number of edges, so that both reset orders need the same separation.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_warm <= '0;
    end else begin
      tap_warm <= {tap_warm[SyncStages-2:0], 1'b1};
    end
  end

  // Test-Logic-Reset keeps this flop, so it records its own drop and needs no owed record.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      lost_pending <= 1'b0;
    end else if (dropped || (tap_reset && outstanding)) begin
      lost_pending <= 1'b1;
    end else if (access_capture) begin
      lost_pending <= 1'b0;
    end
  end

  // Capture value
  always_comb begin
    access_capture_value = '0;
    access_capture_value[NET_OUT_READY] = held;
    access_capture_value[NET_OUT_ERROR] = (held && held_error) || rejected;
    access_capture_value[NET_OUT_REJECTED] = rejected;
    access_capture_value[NET_OUT_LOST] = (held && held_lost) || lost_pending;
    access_capture_value[NET_OUT_RDATA_LSB+:32] = held ? held_rdata : '0;
  end

  // Status word
  // Bits cross one by one, so a word is taken only when two samples agree, to avoid a torn field.
  amb_sync #(
      .WIDTH (NET_STATUS_W),
      .STAGES(SyncStages)
  ) u_status_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (status_word),
      .q    (status_tck)
  );

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_previous <= '0;
      status_stable   <= '0;
    end else begin
      status_previous <= status_tck;
      if (status_tck == status_previous) status_stable <= status_tck;
    end
  end

  assign status_capture_value = status_stable;

  // CORE SIDE
  amb_sync #(
      .WIDTH (1),
      .STAGES(SyncStages)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req),
      .q    (req_core)
  );

  // The synchronizer output means nothing until it has refilled after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
    end else begin
      warm <= {warm[SyncStages-2:0], 1'b1};
    end
  end

  assign sync_valid = warm[SyncStages-1];

  // Only a request rise seen after reset is performed. A request already high when reset ends
  // is answered as lost without an access, so the TAP side completes its handshake.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_low <= 1'b0;
    end else if (accept) begin
      seen_low <= 1'b0;
    end else if (sync_valid && !req_core) begin
      seen_low <= 1'b1;
    end
  end

  assign accept = (core_state == CORE_IDLE) && sync_valid && req_core && seen_low;
  assign stale  = (core_state == CORE_IDLE) && sync_valid && req_core && !seen_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_state <= CORE_IDLE;
      tap_req <= 1'b0;
      tap_write <= 1'b0;
      tap_addr <= '0;
      tap_wdata <= '0;
      ack <= 1'b0;
    end else begin
      unique case (core_state)
        CORE_IDLE: begin
          if (accept) begin
            tap_req <= 1'b1;
            tap_write <= access_write;
            tap_addr <= access_addr;
            tap_wdata <= access_wdata;
            core_state <= CORE_ACCESS;
          end else if (stale) begin
            ack <= 1'b1;
            core_state <= CORE_ACK;
          end
        end
        CORE_ACCESS: begin
          if (tap_done) begin
            tap_req <= 1'b0;
            // A request that fell during the access was dropped by a TAP reset; its result is
            // discarded so that a later request is never answered with it.
            if (seen_low || !req_core) begin
              core_state <= CORE_IDLE;
            end else begin
              ack <= 1'b1;
              core_state <= CORE_ACK;
            end
          end
        end
        CORE_ACK: begin
          if (!req_core) begin
            ack <= 1'b0;
            core_state <= CORE_IDLE;
          end
        end
        default: core_state <= CORE_IDLE;
      endcase
    end
  end

  // Response
  // The response is data under the handshake and has no reset. A core reset clears ack at once
  // while the TCK synchronizer may still carry it, so the response must not change under it.
  always_ff @(posedge clk) begin
    if ((core_state == CORE_IDLE) && stale) begin
      ack_error <= 1'b0;
      ack_lost  <= 1'b1;
      ack_rdata <= '0;
    end else if ((core_state == CORE_ACCESS) && tap_done) begin
      ack_error <= tap_error;
      ack_lost  <= 1'b0;
      ack_rdata <= tap_rdata;
    end
  end

  // ASSERTIONS
  // A trst_n pulse between two TCK edges is invisible to disable iff, so the held request is
  // tracked by a flop that the pulse clears.
  logic request_waiting;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      request_waiting <= 1'b0;
    end else begin
      request_waiting <= req && !ack_tck && !tap_reset;
    end
  end

  // Lint counts the disable iff below as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_request_waits_return :
  assert property (@(posedge tck) disable iff (!trst_n) $rose(req) |-> !$past(ack_tck));

  a_request_held_until_ack :
  assert property (@(posedge tck) disable iff (!trst_n) request_waiting |-> req);

  a_one_result_per_request :
  assert property (@(posedge tck) disable iff (!trst_n) $rose(held) |-> $past(req));

  a_return_without_request :
  assert property (@(posedge tck) disable iff (!trst_n) link_state == LINK_RETURN |-> !req);

  a_ack_rise_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ack) |-> $past(req_core));

  a_ack_fall_needs_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ack) |-> !$past(req_core));

  a_ack_until_release :
  assert property (@(posedge clk) disable iff (!rst_n) ack && req_core |=> ack);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tap_req && !tap_done |=> tap_req && $stable(
      tap_write
  ) && $stable(
      tap_addr
  ) && $stable(
      tap_wdata
  ));

  a_done_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) tap_done |-> tap_req);

  a_no_access_while_acknowledged :
  assert property (@(posedge clk) disable iff (!rst_n) !(tap_req && ack));

  a_payload_only_at_start :
  assert property (@(posedge tck) !(start && !outstanding) |=> $stable(
      access_write
  ) && $stable(
      access_addr
  ) && $stable(
      access_wdata
  ));

  // The owed record is written on the third edge after a core reset, so the check starts after it.
  a_report_owed :
  assert property (@(posedge tck) disable iff (!trst_n || !tck_core_rst_n) $past(
      tck_core_rst_n
  ) && (outstanding || lost_pending) |-> owed);

  a_capture_takes_report :
  assert property (@(posedge tck) disable iff (!trst_n || !tck_core_rst_n)
      taken && !pending && (link_state != LINK_REQUEST) |=> !owed && !lost_pending);

  a_report_after_settle :
  assert property (@(posedge tck) disable iff (!trst_n) !lost_pending ##1 lost_pending |-> $past(
      (tap_reset && outstanding) || tap_warm[SyncStages-1]
  ));

  a_no_result_in_core_reset :
  assert property (@(posedge tck) disable iff (!trst_n) $rose(held) |-> $past(core_live));
  /* verilator lint_on SYNCASYNCNET */

endmodule
