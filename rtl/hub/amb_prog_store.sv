// March program store: built-in programs, the loadable element store and the slot fetch arbiter.
module amb_prog_store
  import amb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Register port
    input  logic                                         prog_wr_en,
    input  logic      [STORE_IDX_W-1:0]                  prog_wr_idx,
    input  logic                                         prog_wr_hi,
    input  logic      [           31:0]                  prog_wr_data,
    input  logic      [STORE_IDX_W-1:0]                  prog_rd_idx,
    output logic      [           31:0]                  prog_rd_lo,
    output logic      [           31:0]                  prog_rd_hi,
    input  logic      [ USER_PROGS-1:0][STORE_IDX_W-1:0] prog_base,
    input  logic      [ USER_PROGS-1:0][ ELEM_IDX_W-1:0] prog_last,
    // Program length lookup
    input  logic      [  PROG_ID_W-1:0]                  info_prog,
    output logic      [ ELEM_IDX_W-1:0]                  info_last,
    // Slot fetch port
    input  logic      [  NUM_SLOTS-1:0]                  fetch_req,
    input  logic      [  NUM_SLOTS-1:0][  PROG_ID_W-1:0] fetch_prog,
    input  logic      [  NUM_SLOTS-1:0][ ELEM_IDX_W-1:0] fetch_elem,
    output logic      [  NUM_SLOTS-1:0]                  fetch_gnt,
    output logic      [  NUM_SLOTS-1:0]                  fetch_valid,
    output amb_elem_t                                    fetch_data
);

  localparam int unsigned SlotW = (NUM_SLOTS > 1) ? clog2u(NUM_SLOTS) : 1;
  localparam int unsigned UserW = clog2u(USER_PROGS);

  typedef enum logic [1:0] {
    BUILTIN_MARCH_CM = 2'd0,
    BUILTIN_MARCH_CP = 2'd1,
    BUILTIN_CHECKER  = 2'd2
  } builtin_e;

  // BUILT-IN PROGRAMS
  function automatic amb_op_t op(input amb_opkind_e kind, input logic pol);
    amb_op_t o;
    o.kind = kind;
    o.pol  = pol;
    return o;
  endfunction

  function automatic amb_elem_t element(input amb_order_e order, input amb_bg_e bg,
                                        input int unsigned count, input amb_op_t op0,
                                        input amb_op_t op1, input amb_op_t op2);
    amb_elem_t e;
    e = '0;
    e.order = order;
    e.amode = AMODE_BINARY;
    e.col_fast = 1'b0;
    e.bg = bg;
    e.last_op = OP_IDX_W'(count - 1);
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.ops[2] = op2;
    return e;
  endfunction

  // Unused operation slots hold read-of-0, which last_op excludes.
  function automatic amb_elem_t builtin_elem(input builtin_e prog,
                                             input logic [ELEM_IDX_W-1:0] idx);
    amb_op_t   r0;
    amb_op_t   r1;
    amb_op_t   w0;
    amb_op_t   w1;
    amb_op_t   nop;
    amb_elem_t e;
    r0  = op(OP_READ, 1'b0);
    r1  = op(OP_READ, 1'b1);
    w0  = op(OP_WRITE, 1'b0);
    w1  = op(OP_WRITE, 1'b1);
    nop = op(OP_READ, 1'b0);
    e   = element(ORDER_EITHER, BG_SOLID, 1, w0, nop, nop);
    case (prog)
      BUILTIN_MARCH_CP: begin
        case (idx)
          5'd0: e = element(ORDER_EITHER, BG_SOLID, 1, w0, nop, nop);
          5'd1: e = element(ORDER_UP, BG_SOLID, 3, r0, w1, r1);
          5'd2: e = element(ORDER_UP, BG_SOLID, 3, r1, w0, r0);
          5'd3: e = element(ORDER_DOWN, BG_SOLID, 3, r0, w1, r1);
          5'd4: e = element(ORDER_DOWN, BG_SOLID, 3, r1, w0, r0);
          default: e = element(ORDER_EITHER, BG_SOLID, 1, r0, nop, nop);
        endcase
      end
      BUILTIN_CHECKER: begin
        case (idx)
          5'd0: e = element(ORDER_EITHER, BG_CHECKER, 1, w0, nop, nop);
          5'd1: e = element(ORDER_EITHER, BG_CHECKER, 1, r0, nop, nop);
          5'd2: e = element(ORDER_EITHER, BG_CHECKER, 1, w1, nop, nop);
          default: e = element(ORDER_EITHER, BG_CHECKER, 1, r1, nop, nop);
        endcase
      end
      default: begin
        case (idx)
          5'd0: e = element(ORDER_EITHER, BG_SOLID, 1, w0, nop, nop);
          5'd1: e = element(ORDER_UP, BG_SOLID, 2, r0, w1, nop);
          5'd2: e = element(ORDER_UP, BG_SOLID, 2, r1, w0, nop);
          5'd3: e = element(ORDER_DOWN, BG_SOLID, 2, r0, w1, nop);
          5'd4: e = element(ORDER_DOWN, BG_SOLID, 2, r1, w0, nop);
          default: e = element(ORDER_EITHER, BG_SOLID, 1, r0, nop, nop);
        endcase
      end
    endcase
    return e;
  endfunction

  // Program identifiers 12 to 15 are refused by the registers; they run March C- here.
  function automatic logic is_user(input logic [PROG_ID_W-1:0] prog);
    return (prog >= PROG_USER0) && (prog < PROG_USER0 + PROG_ID_W'(USER_PROGS));
  endfunction

  function automatic builtin_e builtin_of(input logic [PROG_ID_W-1:0] prog);
    builtin_e builtin;
    case (prog)
      PROG_MARCH_CP: builtin = BUILTIN_MARCH_CP;
      PROG_CHECKER: builtin = BUILTIN_CHECKER;
      default: builtin = BUILTIN_MARCH_CM;
    endcase
    return builtin;
  endfunction

  // PROGRAM LENGTH
  always_comb begin
    if (is_user(info_prog)) begin
      info_last = prog_last[UserW'(info_prog-PROG_USER0)];
    end else if (builtin_of(info_prog) == BUILTIN_CHECKER) begin
      info_last = ELEM_IDX_W'(3);
    end else begin
      info_last = ELEM_IDX_W'(5);
    end
  end

  // LOADABLE STORE
  amb_elem_t [STORE_ELEMS-1:0] store_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_q <= '0;
    end else if (prog_wr_en) begin
      if (prog_wr_hi) begin
        store_q[prog_wr_idx] <= elem_from_regs(store_q[prog_wr_idx].ops, prog_wr_data);
      end else begin
        store_q[prog_wr_idx].ops <= prog_wr_data;
      end
    end
  end

  assign prog_rd_lo = store_q[prog_rd_idx].ops;
  assign prog_rd_hi = elem_hi_word(store_q[prog_rd_idx]);

  // FETCH ARBITER
  logic [SlotW-1:0] last_gnt_q;
  logic [SlotW-1:0] gnt_slot;
  logic gnt_any;

  always_comb begin
    logic [SlotW:0] candidate;
    gnt_any  = 1'b0;
    gnt_slot = '0;
    for (int unsigned step = 1; step <= NUM_SLOTS; step++) begin
      candidate = {1'b0, last_gnt_q} + (SlotW + 1)'(step);
      if (candidate >= (SlotW + 1)'(NUM_SLOTS)) candidate -= (SlotW + 1)'(NUM_SLOTS);
      if (!gnt_any && fetch_req[candidate[SlotW-1:0]]) begin
        gnt_any  = 1'b1;
        gnt_slot = candidate[SlotW-1:0];
      end
    end
  end

  always_comb begin
    fetch_gnt = '0;
    if (gnt_any) fetch_gnt[gnt_slot] = 1'b1;
  end

  // FETCH ADDRESS STAGE
  logic                       addr_valid_q;
  logic     [      SlotW-1:0] addr_slot_q;
  logic                       addr_user_q;
  builtin_e                   addr_builtin_q;
  logic     [ ELEM_IDX_W-1:0] addr_elem_q;
  logic     [STORE_IDX_W-1:0] addr_index_q;
  logic     [  PROG_ID_W-1:0] gnt_prog;
  logic     [ ELEM_IDX_W-1:0] gnt_elem;

  assign gnt_prog = fetch_prog[gnt_slot];
  assign gnt_elem = fetch_elem[gnt_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_gnt_q <= '0;
      addr_valid_q <= 1'b0;
      addr_slot_q <= '0;
      addr_user_q <= 1'b0;
      addr_builtin_q <= BUILTIN_MARCH_CM;
      addr_elem_q <= '0;
      addr_index_q <= '0;
    end else begin
      addr_valid_q <= gnt_any;
      if (gnt_any) begin
        last_gnt_q <= gnt_slot;
        addr_slot_q <= gnt_slot;
        addr_user_q <= is_user(gnt_prog);
        addr_builtin_q <= builtin_of(gnt_prog);
        addr_elem_q <= gnt_elem;
        addr_index_q <= prog_base[UserW'(gnt_prog-PROG_USER0)] + STORE_IDX_W'(gnt_elem);
      end
    end
  end

  // FETCH READ STAGE
  amb_elem_t data_q;
  logic [NUM_SLOTS-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q  <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= '0;
      if (addr_valid_q) begin
        valid_q[addr_slot_q] <= 1'b1;
        data_q <= addr_user_q ? store_q[addr_index_q] : builtin_elem(addr_builtin_q, addr_elem_q);
      end
    end
  end

  assign fetch_valid = valid_q;
  assign fetch_data  = data_q;

  // ASSERTIONS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    assert property (@(posedge clk) disable iff (!rst_n) fetch_gnt[s] |-> fetch_req[s])
    else $error("amb_prog_store: grant without request on slot %0d", s);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_gnt))
  else $error("amb_prog_store: more than one fetch grant");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_valid))
  else $error("amb_prog_store: more than one fetch response");

  assert property (@(posedge clk) disable iff (!rst_n) (|fetch_req) |-> (|fetch_gnt))
  else $error("amb_prog_store: requests left without a grant");

endmodule
