// Test address generator that queues logical addresses in the order of each March element.
module amb_addr_gen
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            load,
    input  logic                            load_raw,
    input  amb_order_e                      load_order,
    input  amb_amode_e                      load_amode,
    input  logic                            load_col_fast,
    input  logic       [MAX_RAW_ADDR_W-1:0] load_walk_base,
    output logic                            load_ready,
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic       [MAX_RAW_ADDR_W-1:0] out_addr,
    output logic                            out_last,
    output logic                            out_pair
);

  // SHAPE CONSTANTS
  localparam int unsigned Mux = int'(SHAPE.mux);
  localparam int unsigned MuxBits = clog2u(Mux);
  localparam int unsigned RepWords = int'(SHAPE.words);
  localparam int unsigned RawWords = shape_raw_words(SHAPE);
  localparam int unsigned RepRows = RepWords / Mux;
  localparam int unsigned RawRows = RawWords / Mux;
  localparam int unsigned AddrW = shape_raw_addr_w(SHAPE);
  localparam int unsigned RowW = AddrW - MuxBits;
  localparam int unsigned ColW = (MuxBits > 0) ? MuxBits : 1;
  localparam int unsigned SlotW = 5;
  localparam int unsigned Slots = 1 << SlotW;
  localparam int unsigned Lanes = 4;  // LFSR states examined per cycle
  // The worst shortfall of in-range LFSR states over any window is 4 addresses, for every space
  // from 64 to 65,568 words, well below the 12 entries queued whenever the producer pauses
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned Prime = 3;  // entries queued before an LFSR element's first take
  localparam int unsigned PtrW = 4;
  localparam int unsigned CountW = PtrW + 1;

  typedef logic [Slots-1:0][AddrW-1:0] bound_table_t;

  typedef struct packed {
    bound_table_t   low;
    bound_table_t   high;
    logic [SlotW:0] count;
  } gray_table_t;

  // GRAY INTERVALS
  // The indices i whose Gray code lies below the depth form at most one interval per address bit
  // plus one, because the code is reflected: the upper half of every level holds the mirror image
  // of the lower half. Walking the intervals in order gives the in-range codes without a bubble.
  function automatic gray_table_t gray_intervals(input int unsigned depth);
    logic [Slots-1:0][31:0] low;
    logic [Slots-1:0][31:0] high;
    logic [31:0] swap;
    int unsigned count;
    int unsigned level;
    int unsigned remain;
    int unsigned base;
    int unsigned size;
    int unsigned half;
    logic mirror;
    logic finished;
    gray_table_t table_out;
    low = '0;
    high = '0;
    count = 0;
    level = clog2u(depth);
    remain = depth;
    base = 0;
    mirror = 1'b0;
    finished = 1'b0;
    for (int step = 0; step <= int'(MAX_RAW_ADDR_W) + 1; step++) begin
      if (!finished) begin
        size = 1 << level;
        half = size >> 1;
        if (remain == size) begin
          low[count]  = base;
          high[count] = base + size - 1;
          count++;
          finished = 1'b1;
        end else if (remain == 0) begin
          finished = 1'b1;
        end else if (remain <= half) begin
          if (mirror) base += half;
          level--;
        end else begin
          low[count]  = mirror ? base + half : base;
          high[count] = mirror ? base + size - 1 : base + half - 1;
          count++;
          remain -= half;
          if (!mirror) base += half;
          mirror = !mirror;
          level--;
        end
      end
    end
    for (int pass = 0; pass < int'(Slots); pass++) begin
      for (int k = 0; k + 1 < int'(count); k++) begin
        if (low[k] > low[k+1]) begin
          swap = low[k];
          low[k] = low[k+1];
          low[k+1] = swap;
          swap = high[k];
          high[k] = high[k+1];
          high[k+1] = swap;
        end
      end
    end
    for (int k = 0; k < int'(Slots); k++) begin
      table_out.low[k]  = AddrW'(low[k]);
      table_out.high[k] = AddrW'(high[k]);
    end
    table_out.count = (SlotW + 1)'(count);
    return table_out;
  endfunction

  localparam gray_table_t RepGray = gray_intervals(RepWords);
  localparam gray_table_t RawGray = gray_intervals(RawWords);
  localparam bound_table_t RepLow = RepGray.low;
  localparam bound_table_t RepHigh = RepGray.high;
  localparam bound_table_t RawLow = RawGray.low;
  localparam bound_table_t RawHigh = RawGray.high;
  localparam int unsigned RepSlots = int'(RepGray.count);
  localparam int unsigned RawSlots = int'(RawGray.count);

  // COMPLEMENT MIDPOINTS
  // Down order is the reverse of up order, so it starts at the middle of the space and walks out.
  localparam int unsigned RepHalf = (RepWords + 1) / 2;
  localparam int unsigned RawHalf = (RawWords + 1) / 2;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
  } cursor_t;

  function automatic cursor_t position(input int unsigned pos, input int unsigned rows,
                                       input logic col_fast);
    cursor_t c;
    if (col_fast) begin
      c.row = RowW'(pos >> MuxBits);
      c.col = ColW'(pos & (Mux - 1));
    end else begin
      c.row = RowW'(pos % rows);
      c.col = ColW'(pos / rows);
    end
    return c;
  endfunction

  // LFSR
  // A Fibonacci LFSR over a primitive polynomial per width, with the state of all zeros
  // spliced in after 2^(n-1), steps through every n-bit value. Up order starts at 0 and down
  // order at 2^(n-1) with the inverse step, which is the exact reverse. Taps are bit t-1 for
  // each term x^t of the polynomial.
  function automatic logic [MAX_RAW_ADDR_W-1:0] lfsr_taps(input int unsigned width);
    logic [MAX_RAW_ADDR_W-1:0] taps;
    case (width)
      6: taps = 17'h00030;
      7: taps = 17'h00060;
      8: taps = 17'h000B8;
      9: taps = 17'h00110;
      10: taps = 17'h00240;
      11: taps = 17'h00500;
      12: taps = 17'h00829;
      13: taps = 17'h0100D;
      14: taps = 17'h02015;
      15: taps = 17'h06000;
      16: taps = 17'h0D008;
      default: taps = 17'h12000;
    endcase
    return taps;
  endfunction

  localparam int unsigned RepLfsrW = clog2u(RepWords);
  localparam int unsigned RawLfsrW = clog2u(RawWords);
  localparam logic [AddrW-1:0] RepTaps = AddrW'(lfsr_taps(RepLfsrW));
  localparam logic [AddrW-1:0] RawTaps = AddrW'(lfsr_taps(RawLfsrW));

  // Down order of width 15 opens with a long run of out-of-range states, so an element that
  // starts on an empty queue waits for three entries first, or it would stall after its first
  // address. No other width needs it.
  localparam logic RepPrimed = RepLfsrW == 15;
  localparam logic RawPrimed = RawLfsrW == 15;

  function automatic logic [AddrW-1:0] lfsr_width_step(input logic [AddrW-1:0] s, input logic up,
                                                       input int unsigned width,
                                                       input logic [AddrW-1:0] taps);
    logic [AddrW-1:0] mask;
    logic [AddrW-1:0] low_mask;
    logic feedback;
    logic [AddrW-1:0] next;
    mask = AddrW'((64'd1 << width) - 1);
    low_mask = AddrW'((64'd1 << (width - 1)) - 1);
    if (up) begin
      feedback = ^(s & taps) ^ ((s & low_mask) == '0);
      next = ((s << 1) & mask) | AddrW'(feedback);
    end else begin
      feedback = s[0] ^ ^(s & (taps << 1) & mask) ^ ((s >> 1) == '0);
      next = (s >> 1) | (AddrW'(feedback) << (width - 1));
    end
    return next;
  endfunction

  function automatic logic [AddrW-1:0] lfsr_step(input logic [AddrW-1:0] s, input logic up,
                                                 input logic raw);
    return raw ? lfsr_width_step(s, up, RawLfsrW, RawTaps) :
        lfsr_width_step(s, up, RepLfsrW, RepTaps);
  endfunction

  typedef struct packed {
    logic [Lanes-1:0][AddrW-1:0] state;
    logic [Lanes-1:0] in_range;
  } batch_t;

  // The first states of an element, from 0 up or from 2^(n-1) down
  function automatic batch_t first_batch(input logic up, input int unsigned words);
    batch_t b;
    logic [AddrW-1:0] state;
    int unsigned width;
    width = clog2u(words);
    state = up ? '0 : AddrW'(1) << (width - 1);
    for (int k = 0; k < int'(Lanes); k++) begin
      b.state[k] = state;
      b.in_range[k] = int'(state) < int'(words);
      state = lfsr_width_step(state, up, width, AddrW'(lfsr_taps(width)));
    end
    return b;
  endfunction

  localparam batch_t RepUpBatch = first_batch(1'b1, RepWords);
  localparam batch_t RepDownBatch = first_batch(1'b0, RepWords);
  localparam batch_t RawUpBatch = first_batch(1'b1, RawWords);
  localparam batch_t RawDownBatch = first_batch(1'b0, RawWords);

  // Start cursors, fixed per shape, so that no division reaches the logic
  localparam cursor_t RepLast = position(RepWords - 1, RepRows, 1'b1);
  localparam cursor_t RawLast = position(RawWords - 1, RawRows, 1'b1);
  localparam cursor_t RepHalfByCol = position(RepHalf, RepRows, 1'b1);
  localparam cursor_t RepHalfByRow = position(RepHalf, RepRows, 1'b0);
  localparam cursor_t RepBelowByCol = position(RepHalf - 1, RepRows, 1'b1);
  localparam cursor_t RepBelowByRow = position(RepHalf - 1, RepRows, 1'b0);
  localparam cursor_t RawHalfByCol = position(RawHalf, RawRows, 1'b1);
  localparam cursor_t RawHalfByRow = position(RawHalf, RawRows, 1'b0);
  localparam cursor_t RawBelowByCol = position(RawHalf - 1, RawRows, 1'b1);
  localparam cursor_t RawBelowByRow = position(RawHalf - 1, RawRows, 1'b0);
  localparam logic RepOdd = RepWords % 2 == 1;
  localparam logic RawOdd = RawWords % 2 == 1;

  // PRODUCER STATE
  typedef enum logic [2:0] {
    KIND_BINARY     = 3'd0,
    KIND_GRAY       = 3'd1,
    KIND_COMPLEMENT = 3'd2,
    KIND_WALKING    = 3'd3,
    KIND_LFSR       = 3'd4
  } kind_e;

  typedef struct packed {
    logic raw;
    logic up;
    logic col_fast;
    kind_e kind;
    logic [AddrW-1:0] walk_base;
    logic [AddrW-1:0] walk_top;  // offset of the last pair, one-hot
    logic [SlotW:0] walk_pairs;
  } config_t;

  typedef struct packed {
    cursor_t a;  // forward cursor, also the binary cursor
    cursor_t b;  // backward cursor of the complement order
    logic phase_b;  // complement: backward cursor next; walking: second address of the pair
    logic [AddrW-1:0] index;  // Gray index i or walking offset
    logic [Lanes-1:0][AddrW-1:0] batch;  // LFSR states of this cycle
    logic [Lanes-1:0] batch_in;  // and which of them lie below the depth
    logic [SlotW-1:0] slot;  // Gray interval
    logic [AddrW-1:0] remaining;
    logic parity;  // position parity in the up sequence, for 55/AA
    logic first;  // no address of the element queued yet
  } state_t;

  // Walking pairs base with base + 2^(n-1) while that stays in range, so the pairs run from
  // n = 1 to the bit length of the distance from the base to the last word. A base out of
  // range walks from address 0, and a base on the last word visits that word alone.
  function automatic config_t make_config(input logic raw, input amb_order_e order,
                                          input amb_amode_e amode, input logic col_fast,
                                          input logic [MAX_RAW_ADDR_W-1:0] walk_base);
    config_t c;
    logic [AddrW-1:0] span;
    c.raw = raw;
    c.up = order != ORDER_DOWN;
    c.col_fast = col_fast;
    case (amode)
      AMODE_GRAY: c.kind = KIND_GRAY;
      AMODE_COMPLEMENT: c.kind = KIND_COMPLEMENT;
      AMODE_WALKING: c.kind = KIND_WALKING;
      AMODE_LFSR: c.kind = KIND_LFSR;
      default: c.kind = KIND_BINARY;
    endcase
    if (walk_base < MAX_RAW_ADDR_W'(raw ? RawWords : RepWords)) c.walk_base = AddrW'(walk_base);
    else c.walk_base = '0;
    span = AddrW'(raw ? RawWords - 1 : RepWords - 1) - c.walk_base;
    c.walk_top = '0;
    c.walk_pairs = '0;
    for (int bit_index = 0; bit_index < int'(AddrW); bit_index++) begin
      if (span[bit_index]) begin
        c.walk_top   = AddrW'(1) << bit_index;
        c.walk_pairs = (SlotW + 1)'(bit_index + 1);
      end
    end
    return c;
  endfunction

  // Each order reads only its own fields of the configuration and state
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic state_t start_state(input config_t c);
    state_t s;
    s = '0;
    s.remaining = AddrW'(c.raw ? RawWords - 1 : RepWords - 1);
    s.first = 1'b1;
    case (c.kind)
      KIND_COMPLEMENT: begin
        if (c.up) begin
          s.a = '0;
          s.b = c.raw ? RawLast : RepLast;
          s.phase_b = 1'b0;
        end else begin
          s.a = c.raw ? (c.col_fast ? RawHalfByCol : RawHalfByRow) :
              (c.col_fast ? RepHalfByCol : RepHalfByRow);
          s.b = c.raw ? (c.col_fast ? RawBelowByCol : RawBelowByRow) :
              (c.col_fast ? RepBelowByCol : RepBelowByRow);
          s.phase_b = c.raw ? RawOdd : RepOdd;
        end
      end
      KIND_GRAY: begin
        if (c.up) begin
          s.index = c.raw ? RawLow[0] : RepLow[0];
          s.slot  = '0;
        end else begin
          s.index = c.raw ? RawHigh[RawSlots-1] : RepHigh[RepSlots-1];
          s.slot  = SlotW'(c.raw ? RawSlots - 1 : RepSlots - 1);
        end
      end
      KIND_LFSR: begin
        s.batch = c.raw ? (c.up ? RawUpBatch.state : RawDownBatch.state) :
            (c.up ? RepUpBatch.state : RepDownBatch.state);
        s.batch_in = c.raw ? (c.up ? RawUpBatch.in_range : RawDownBatch.in_range) :
            (c.up ? RepUpBatch.in_range : RepDownBatch.in_range);
      end
      KIND_WALKING: begin
        s.remaining = (c.walk_pairs == '0) ? '0 : AddrW'({c.walk_pairs, 1'b0} - 1'b1);
        s.index = c.up ? AddrW'(1) : c.walk_top;
        s.phase_b = !c.up && (c.walk_pairs != '0);
      end
      default: begin
        s.a = c.up ? '0 : (c.raw ? RawLast : RepLast);
      end
    endcase
    // Down order starts at position N - 1 of the up sequence
    s.parity = !c.up && s.remaining[0];
    return s;
  endfunction

  function automatic logic [ColW-1:0] step_col(input logic [ColW-1:0] col, input logic up);
    return up ? ColW'((col + 1'b1) & ColW'(Mux - 1)) : ColW'((col - 1'b1) & ColW'(Mux - 1));
  endfunction

  // One step of a cursor through rows and mux selects
  function automatic cursor_t step_cursor(input cursor_t c, input logic up, input logic col_fast,
                                          input logic raw);
    cursor_t n;
    logic [RowW-1:0] row_last;
    logic wrap;
    row_last = RowW'(raw ? RawRows - 1 : RepRows - 1);
    n = c;
    if (col_fast) begin
      wrap  = up ? (c.col == ColW'(Mux - 1)) : (c.col == '0);
      n.col = step_col(c.col, up);
      if (wrap) n.row = up ? c.row + 1'b1 : c.row - 1'b1;
    end else begin
      wrap = up ? (c.row == row_last) : (c.row == '0);
      if (wrap) begin
        n.row = up ? '0 : row_last;
        n.col = step_col(c.col, up);
      end else begin
        n.row = up ? c.row + 1'b1 : c.row - 1'b1;
      end
    end
    return n;
  endfunction

  function automatic logic [AddrW-1:0] cursor_addr(input cursor_t c);
    logic [AddrW-1:0] a;
    a = AddrW'(c.row) << MuxBits;
    if (MuxBits > 0) a = a | AddrW'(c.col);
    return a;
  endfunction

  function automatic state_t step_state(input state_t s, input config_t c);
    state_t n;
    logic [AddrW-1:0] bound;
    logic [AddrW-1:0] target;
    n = s;
    n.remaining = s.remaining - 1'b1;
    n.parity = !s.parity;
    n.first = 1'b0;
    case (c.kind)
      KIND_COMPLEMENT: begin
        if (s.phase_b) n.b = step_cursor(s.b, 1'b0, c.col_fast, c.raw);
        else n.a = step_cursor(s.a, 1'b1, c.col_fast, c.raw);
        n.phase_b = !s.phase_b;
      end
      KIND_GRAY: begin
        if (c.up) begin
          bound  = c.raw ? RawHigh[s.slot] : RepHigh[s.slot];
          target = c.raw ? RawLow[s.slot+1'b1] : RepLow[s.slot+1'b1];
        end else begin
          bound  = c.raw ? RawLow[s.slot] : RepLow[s.slot];
          target = c.raw ? RawHigh[s.slot-1'b1] : RepHigh[s.slot-1'b1];
        end
        if (s.index == bound) begin
          n.index = target;
          n.slot  = c.up ? s.slot + 1'b1 : s.slot - 1'b1;
        end else begin
          n.index = c.up ? s.index + 1'b1 : s.index - 1'b1;
        end
      end
      KIND_WALKING: begin
        if (c.up && s.phase_b) n.index = s.index << 1;
        if (!c.up && !s.phase_b) n.index = s.index >> 1;
        n.phase_b = !s.phase_b;
      end
      default: begin
        n.a = step_cursor(s.a, c.up, c.col_fast, c.raw);
      end
    endcase
    return n;
  endfunction

  function automatic logic [AddrW-1:0] state_addr(input state_t s, input config_t c);
    logic [AddrW-1:0] a;
    case (c.kind)
      KIND_COMPLEMENT: a = s.phase_b ? cursor_addr(s.b) : cursor_addr(s.a);
      KIND_GRAY: a = s.index ^ (s.index >> 1);
      KIND_WALKING: a = s.phase_b ? c.walk_base + s.index : c.walk_base;
      default: a = cursor_addr(s.a);
    endcase
    return a;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTERS
  logic active_q;
  config_t config_q;
  state_t state_q;
  logic pending_valid_q;
  config_t pending_q;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic last;
    logic pair;
    logic prime;  // first address of a primed LFSR element
  } entry_t;

  entry_t [QueueDepth-1:0] queue_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  logic [AddrW:0] space_words;
  config_t load_config;
  logic produce;
  logic pop;
  logic finish;
  entry_t [Lanes-1:0] lane;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0][2:0] lane_slot;  // queue offset of each valid lane
  logic [2:0] lane_count;
  logic [Lanes-1:0][AddrW-1:0] candidate;
  logic [Lanes-1:0] candidate_in;
  logic [Lanes-1:0] remaining_at_least;
  logic [Lanes-1:0] remaining_equal;

  // PRODUCER
  // The producer fills the queue only while it has room for every lane, whatever the consumer
  // does, so no path runs from the consumer's pop into the address arithmetic.
  assign load_config = make_config(load_raw, load_order, load_amode, load_col_fast, load_walk_base);
  assign load_ready = !pending_valid_q;
  assign produce = active_q && (count_q <= CountW'(QueueDepth - Lanes));
  assign pop = out_valid && out_ready;
  assign space_words = config_q.raw ? (AddrW + 1)'(RawWords) : (AddrW + 1)'(RepWords);

  // Four LFSR states a cycle, of which those below the depth enter the queue in order. The
  // next four states and their range checks are registered a cycle ahead, so the queue write
  // sees flops only.
  // Each step reads the local chain, never the array it writes, so no tool sees a loop
  always_comb begin
    logic [AddrW-1:0] chain;
    chain = state_q.batch[Lanes-1];
    for (int k = 0; k < int'(Lanes); k++) begin
      chain = lfsr_step(chain, config_q.up, config_q.raw);
      candidate[k] = chain;
      candidate_in[k] = {1'b0, chain} < space_words;
    end
  end

  // Remaining count against the lane's place in the batch
  for (genvar k = 0; k < Lanes; k++) begin : g_remaining
    if (k == 0) begin : g_first
      assign remaining_at_least[k] = 1'b1;
    end else begin : g_later
      assign remaining_at_least[k] = state_q.remaining > AddrW'(k - 1);
    end
    assign remaining_equal[k] = state_q.remaining == AddrW'(k);
  end

  always_comb begin
    lane = '0;
    lane_valid = '0;
    lane_slot = '0;
    lane_count = '0;
    if (config_q.kind == KIND_LFSR) begin
      for (int k = 0; k < int'(Lanes); k++) begin
        lane_slot[k] = lane_count;
        lane[k].addr = state_q.batch[k];
        lane[k].pair = state_q.parity ^ lane_count[0];
        lane[k].prime = state_q.first && lane_count == '0 && (config_q.raw ? RawPrimed : RepPrimed);
        lane[k].last = remaining_equal[lane_count[1:0]];
        lane_valid[k] = state_q.batch_in[k] && remaining_at_least[lane_count[1:0]];
        if (lane_valid[k]) lane_count = lane_count + 1'b1;
      end
    end else begin
      lane[0].addr = state_addr(state_q, config_q);
      lane[0].last = state_q.remaining == '0;
      lane[0].pair = state_q.parity;
      lane_valid[0] = 1'b1;
      lane_count = 3'd1;
    end
    if (!produce) begin
      lane_valid = '0;
      lane_count = '0;
    end
  end

  always_comb begin
    finish = 1'b0;
    for (int k = 0; k < int'(Lanes); k++) finish = finish || (lane_valid[k] && lane[k].last);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      config_q <= '0;
      state_q <= '0;
      pending_valid_q <= 1'b0;
      pending_q <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      if (produce) begin
        if (config_q.kind == KIND_LFSR) begin
          for (int k = 0; k < int'(Lanes); k++) begin
            state_q.batch[k] <= candidate[k];
            state_q.batch_in[k] <= candidate_in[k];
          end
          state_q.remaining <= state_q.remaining - AddrW'(lane_count);
          state_q.parity <= state_q.parity ^ lane_count[0];
          if (lane_count != '0) state_q.first <= 1'b0;
        end else begin
          state_q <= step_state(state_q, config_q);
        end
      end
      if (!active_q || finish) begin
        if (pending_valid_q) begin
          config_q <= pending_q;
          state_q <= start_state(pending_q);
          active_q <= 1'b1;
          pending_valid_q <= 1'b0;
        end else if (load) begin
          config_q <= load_config;
          state_q  <= start_state(load_config);
          active_q <= 1'b1;
        end else begin
          active_q <= 1'b0;
        end
      end else if (load) begin
        pending_q <= load_config;
        pending_valid_q <= 1'b1;
      end
    end
  end

  // OUTPUT QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      for (int k = 0; k < int'(Lanes); k++) begin
        if (lane_valid[k]) queue_q[write_ptr_q+PtrW'(lane_slot[k])] <= lane[k];
      end
      write_ptr_q <= write_ptr_q + PtrW'(lane_count);
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + CountW'(lane_count) - CountW'(pop);
    end
  end

  assign out_valid = (count_q != '0) && (!queue_q[read_ptr_q].prime || count_q >= CountW'(Prime));
  assign out_addr  = MAX_RAW_ADDR_W'(queue_q[read_ptr_q].addr);
  assign out_last  = queue_q[read_ptr_q].last;
  assign out_pair  = queue_q[read_ptr_q].pair;

  // ASSERTIONS
  initial begin
    assert (shape_ok(SHAPE))
    else $fatal(1, "amb_addr_gen: shape out of range");
    assert (RepSlots < Slots && RawSlots < Slots)
    else $fatal(1, "amb_addr_gen: Gray interval table too small");
  end

  logic hold;
  assign hold = out_valid && !out_ready && !flush;

  assert property (@(posedge clk) disable iff (!rst_n) load |-> load_ready)
  else $error("amb_addr_gen: load while a pending element waits");
  for (genvar k = 0; k < Lanes; k++) begin : g_lane_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_valid[k] |-> ({1'b0, lane[k].addr} < space_words))
    else $error("amb_addr_gen: address out of range");
  end
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(QueueDepth))
  else $error("amb_addr_gen: queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> out_valid && $stable(out_addr))
  else $error("amb_addr_gen: queue head changed before it was taken");

endmodule
