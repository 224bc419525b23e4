// Engine unit harness: descriptor and fail-queue stubs, a reference access stream and its checks.
module amb_engine_harness
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter string NAME = "shape",
    parameter bit ADDR_ONLY = 1'b0,  // address orders only, for the largest shapes
    parameter bit PAIRS_ONLY = 1'b0,  // 55/AA positions only, for extra mux and depth points
    parameter int unsigned FAIL_PERMILLE = 30  // compared reads that the stub fails
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   errors
);

  // SHAPE
  localparam int unsigned Mux = int'(SHAPE.mux);
  localparam int unsigned MuxBits = clog2u(Mux);
  localparam int unsigned Words = int'(SHAPE.words);
  localparam int unsigned RawWords = shape_raw_words(SHAPE);
  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned ResolveLatency = 4;

  // ENGINE
  amb_mode_e mode;
  logic diag;
  logic start;
  logic abort_run;
  logic elem_valid;
  logic elem_last;
  amb_elem_t elem;
  amb_run_param_t param;
  logic elem_taken;
  logic done;
  logic busy;
  logic stalled;
  logic rerun;
  logic [31:0] op_count;
  logic [31:0] elem_count;
  logic test_valid;
  amb_test_op_t test_op;
  logic [7:0] queue_free;
  logic cmp_resolved;
  logic capture_en;
  logic local_reset;
  logic engine_rst_n;

  // The harness can reset its own engine in the middle of a run
  assign engine_rst_n = rst_n && !local_reset;

  amb_collar_engine #(
      .SHAPE    (SHAPE),
      .COLLAR_ID(0)
  ) u_engine (
      .clk         (clk),
      .rst_n       (engine_rst_n),
      .mode        (mode),
      .diag        (diag),
      .start       (start),
      .abort_run   (abort_run),
      .elem_valid  (elem_valid),
      .elem_last   (elem_last),
      .elem        (elem),
      .param       (param),
      .elem_taken  (elem_taken),
      .done        (done),
      .busy        (busy),
      .stalled     (stalled),
      .rerun       (rerun),
      .op_count    (op_count),
      .elem_count  (elem_count),
      .test_valid  (test_valid),
      .test_op     (test_op),
      .queue_free  (queue_free),
      .cmp_resolved(cmp_resolved),
      .capture_en  (capture_en)
  );

  // REFERENCE MODEL
  typedef struct {
    bit rd;
    bit wr;
    bit cmp;
    logic [MAX_IO_W-1:0] data;
    int elem;
    int op;
    int addr;
    int rep;
    bit op_last;
    bit first;  // first access of its element
    bit walking;
    bit pairs;  // 55/AA background
    bit primed;  // LFSR of width 15, which waits for three queued addresses before it starts
    int prev_length;  // accesses of the element before, on a first access
    int pause_before;  // cycles of a pause element right before, or -1
  } access_t;

  typedef struct {
    int elem;
    int op;
    int addr;
  } record_t;

  access_t expected[$];
  record_t expected_records[$];

  function automatic amb_op_t mkop(amb_opkind_e kind, bit pol);
    amb_op_t o;
    o.kind = kind;
    o.pol  = pol;
    return o;
  endfunction

  function automatic amb_elem_t mkelem(amb_order_e order, amb_amode_e amode, bit col_fast,
                                       amb_bg_e bg, int count, amb_op_t op0, amb_op_t op1 = '0,
                                       amb_op_t op2 = '0, amb_op_t op3 = '0, amb_op_t op4 = '0);
    amb_elem_t e;
    e = '0;
    e.order = order;
    e.amode = amode;
    e.col_fast = col_fast;
    e.bg = bg;
    e.last_op = 3'(count - 1);
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.ops[2] = op2;
    e.ops[3] = op3;
    e.ops[4] = op4;
    return e;
  endfunction

  function automatic amb_elem_t pause_elem();
    return mkelem(ORDER_UP, AMODE_BINARY, 1'b1, BG_SOLID, 1, mkop(OP_PAUSE, 1'b0));
  endfunction

  function automatic int space_words(bit raw);
    return raw ? RawWords : Words;
  endfunction

  function automatic int ceil_log2(int value);
    int width = 0;
    while ((1 << width) < value) width++;
    return width;
  endfunction

  int walk_base;

  // LFSR terms per width, bit t-1 for each term x^t of the primitive polynomial
  function automatic int lfsr_taps(int width);
    case (width)
      6: return 'h00030;
      7: return 'h00060;
      8: return 'h000B8;
      9: return 'h00110;
      10: return 'h00240;
      11: return 'h00500;
      12: return 'h00829;
      13: return 'h0100D;
      14: return 'h02015;
      15: return 'h06000;
      16: return 'h0D008;
      default: return 'h12000;
    endcase
  endfunction

  // The LFSR with the zero state spliced in after 2^(n-1)
  function automatic int lfsr_next(int state, int width);
    int feedback;
    feedback = $countones(state & lfsr_taps(width)) % 2;
    if ((state & ((1 << (width - 1)) - 1)) == 0) feedback = feedback ^ 1;
    return ((state << 1) & ((1 << width) - 1)) | feedback;
  endfunction

  // Address order as the specification defines it, with the odd positions of the up sequence marked
  function automatic void address_order(amb_elem_t e, bit raw, ref int seq[$], ref bit second[$]);
    int n;
    int rows;
    int base;
    int pos[$];
    int up[$];
    bit up_second[$];
    n = space_words(raw);
    rows = n / Mux;
    seq.delete();
    second.delete();
    case (e.amode)
      AMODE_LFSR: begin
        int state;
        state = 0;
        for (int i = 0; i < (1 << ceil_log2(n)); i++) begin
          if (state < n) up.push_back(state);
          state = lfsr_next(state, ceil_log2(n));
        end
      end
      AMODE_WALKING: begin
        base = (walk_base < n) ? walk_base : 0;
        for (int k = 1; k <= ceil_log2(n); k++) begin
          if (base + (1 << (k - 1)) < n) begin
            up.push_back(base);
            up_second.push_back(1'b0);
            up.push_back(base + (1 << (k - 1)));
            up_second.push_back(1'b1);
          end
        end
        if (up.size() == 0) begin
          up.push_back(base);
          up_second.push_back(1'b0);
        end
      end
      AMODE_GRAY: begin
        for (int i = 0; i < (1 << ceil_log2(n)); i++) begin
          int g;
          g = i ^ (i >> 1);
          if (g < n) up.push_back(g);
        end
      end
      AMODE_COMPLEMENT: begin
        for (int k = 0; k < n; k++) pos.push_back((k % 2 == 0) ? k / 2 : n - 1 - k / 2);
        foreach (pos[k]) up.push_back(e.col_fast ? pos[k] : (pos[k] % rows) * Mux + pos[k] / rows);
      end
      default: begin
        if (e.col_fast) begin
          for (int a = 0; a < n; a++) up.push_back(a);
        end else begin
          for (int c = 0; c < Mux; c++) for (int r = 0; r < rows; r++) up.push_back(r * Mux + c);
        end
      end
    endcase
    if (up_second.size() == 0) foreach (up[k]) up_second.push_back(k % 2 == 1);
    if (e.order == ORDER_DOWN) begin
      for (int k = up.size() - 1; k >= 0; k--) begin
        seq.push_back(up[k]);
        second.push_back(up_second[k]);
      end
    end else begin
      seq = up;
      second = up_second;
    end
  endfunction

  // Physical row parity and mux select of a logical address
  function automatic void physical(int addr, output bit row_odd, output int select);
    int row;
    int logical_row;
    if (addr >= Words) begin
      row = (addr - Words) >> MuxBits;
      select = (addr - Words) % Mux;
    end else begin
      logical_row = addr >> MuxBits;
      row = logical_row;
      for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
        row[i] = logical_row[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
      end
      select = addr % Mux;
    end
    row_odd = row[0];
  endfunction

  function automatic logic [MAX_IO_W-1:0] background(amb_bg_e bg, int addr, bit second, bit pol,
                                                     bit raw);
    logic [MAX_IO_W-1:0] data;
    bit row_odd;
    int select;
    int width;
    bit column_odd;
    physical(addr, row_odd, select);
    width = raw ? IoW : DataW;
    data  = '0;
    for (int i = 0; i < width; i++) begin
      column_odd = ((i * Mux + select) % 2) == 1;
      case (bg)
        BG_CHECKER: data[i] = row_odd ^ column_odd;
        BG_ROW_STRIPE: data[i] = row_odd;
        BG_COL_STRIPE: data[i] = column_odd;
        BG_PAIR_55AA: data[i] = (i % 2 == 0) ^ second;
        default: data[i] = 1'b0;
      endcase
      data[i] = data[i] ^ pol;
    end
    return data;
  endfunction

  function automatic bit stub_fails(int elem_index, int op, int addr);
    return ((addr * 7919 + elem_index * 104729 + op * 1299709) % 1000) < FAIL_PERMILLE;
  endfunction

  function automatic void build_expected(amb_elem_t prog[$], bit raw, int hammer, int pause);
    int seq[$];
    bit second[$];
    int pending_pause;
    int length;
    int prev_length;
    expected.delete();
    prev_length = 0;
    expected_records.delete();
    pending_pause = -1;
    foreach (prog[ei]) begin
      amb_elem_t e;
      bit first;
      e = prog[ei];
      if (e.ops[0].kind == OP_PAUSE) begin
        pending_pause = ((pending_pause < 0) ? 0 : pending_pause) + pause;
        continue;
      end
      address_order(e, raw, seq, second);
      first  = 1'b1;
      length = 0;
      foreach (seq[ai]) begin
        bit read_pol;
        read_pol = 1'b0;
        for (int k = 0; k <= int'(e.last_op); k++) begin
          amb_op_t o;
          int repeats;
          bit pol;
          bit is_read;
          bit is_write;
          o = e.ops[k];
          is_read = o.kind == OP_READ || o.kind == OP_HAMMER_READ;
          is_write = o.kind == OP_WRITE || o.kind == OP_INV_WRITE || o.kind == OP_HAMMER_WRITE;
          repeats = (o.kind == OP_HAMMER_READ || o.kind == OP_HAMMER_WRITE) ?
              ((hammer == 0) ? 1 : hammer) : 1;
          pol = (o.kind == OP_INV_WRITE) ? !read_pol : o.pol;
          if (is_read) read_pol = o.pol;
          for (int r = 0; r < repeats; r++) begin
            access_t x;
            x.rd = is_read;
            x.wr = is_write;
            x.cmp = is_read;
            x.data = background(e.bg, seq[ai], second[ai], pol, raw);
            x.walking = e.amode == AMODE_WALKING;
            x.pairs = e.bg == BG_PAIR_55AA;
            x.primed = e.amode == AMODE_LFSR && ceil_log2(space_words(raw)) == 15;
            x.elem = ei;
            x.op = k;
            x.addr = seq[ai];
            x.rep = r;
            x.op_last = r == repeats - 1;
            x.first = first;
            x.pause_before = first ? pending_pause : -1;
            x.prev_length = prev_length;
            expected.push_back(x);
            length++;
            first = 1'b0;
          end
          if (is_read && stub_fails(ei, k, seq[ai])) begin
            record_t rec;
            rec.elem = ei;
            rec.op   = k;
            rec.addr = seq[ai];
            expected_records.push_back(rec);
          end
        end
      end
      pending_pause = -1;
      prev_length   = length;
    end
  endfunction

  // HUB STUB
  // One register stage each way, like the default link
  amb_elem_t hub_prog[$];
  bit hub_active;
  int hub_index;
  int hub_credit;

  always @(posedge clk) begin
    elem_valid <= 1'b0;
    if (hub_active) begin
      if (rerun) begin
        hub_index  = 0;
        hub_credit = 1;
      end
      if (elem_taken) hub_credit++;
      if (hub_credit > 0 && hub_index < hub_prog.size()) begin
        elem_valid <= 1'b1;
        elem <= hub_prog[hub_index];
        elem_last <= hub_index == hub_prog.size() - 1;
        hub_index++;
        hub_credit--;
      end
    end
  end

  // FAIL QUEUE STUB
  int queue_capacity;
  int queue_count;
  int pop_interval;
  int pop_timer;
  bit queue_lost;
  longint cycle;
  longint resolve_due[$];
  bit resolve_fail[$];
  record_t resolve_record[$];
  bit pushing;
  record_t push_record;
  record_t captured[$];

  assign queue_free = 8'(queue_capacity - queue_count);

  always @(posedge clk) begin
    int count_next;
    count_next = queue_count;
    cycle <= cycle + 1;
    cmp_resolved <= 1'b0;
    // A record is pushed in the cycle of its resolve pulse and shows in queue_free a cycle later
    if (pushing) begin
      if (count_next < queue_capacity) begin
        count_next = count_next + 1;
        captured.push_back(push_record);
      end else if (diag) begin
        queue_lost = 1'b1;
      end
    end
    pushing <= 1'b0;
    if (resolve_due.size() > 0 && resolve_due[0] == cycle) begin
      cmp_resolved <= 1'b1;
      pushing <= resolve_fail[0];
      push_record <= resolve_record[0];
      void'(resolve_due.pop_front());
      void'(resolve_fail.pop_front());
      void'(resolve_record.pop_front());
    end
    if (test_valid && test_op.cmp && test_op.tag.op_last) begin
      record_t rec;
      rec.elem = int'(test_op.tag.elem);
      rec.op   = int'(test_op.tag.op);
      rec.addr = int'(test_op.tag.addr);
      resolve_due.push_back(cycle + ResolveLatency);
      resolve_fail.push_back(stub_fails(rec.elem, rec.op, rec.addr));
      resolve_record.push_back(rec);
    end
    pop_timer = pop_timer + 1;
    if (pop_timer >= pop_interval) begin
      pop_timer = 0;
      if (count_next > 0) count_next = count_next - 1;
    end
    queue_count <= count_next;
    // The stub's datapath resets with the engine, and its queue empties at every start
    if (start) queue_count <= 0;
    if (local_reset) begin
      cmp_resolved <= 1'b0;
      pushing <= 1'b0;
      queue_count <= 0;
      resolve_due.delete();
      resolve_fail.delete();
      resolve_record.delete();
    end
  end

  // ACCESS CHECKER
  bit checking;
  int pointer;
  int replay_until;
  bit after_rerun;
  longint last_cycle;
  int observed;
  int reruns;
  int max_turnaround;
  int bubbles;
  int mismatches;
  int last_op_last;
  bit access_after_done;
  bit pair_seen;
  bit pair_bit;
  int pair_addr;
  int pair_checks;
  int visits[];  // per address of the current element, production runs only

  function automatic void report(string text);
    if (errors < 20) $display("[%s] ERROR: %s", NAME, text);
    errors++;
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endfunction

  // An engine out of reset issues nothing until it is started
  bit started_since_reset;
  always @(posedge clk or negedge engine_rst_n) begin
    if (!engine_rst_n) started_since_reset <= 1'b0;
    else if (start) started_since_reset <= 1'b1;
    else if (test_valid && !started_since_reset) report("access after reset before any start");
  end

  always @(posedge clk) begin
    if (checking && rerun) begin
      if (pointer < expected.size() && (expected[pointer].op != 0 || expected[pointer].rep != 0))
        report($sformatf("stall point %0d is not an address boundary", pointer));
      replay_until = pointer;
      pointer = 0;
      after_rerun = 1'b1;
      reruns++;
    end
    if (checking && test_valid) begin
      access_t x;
      bit expect_capture;
      int visited;
      observed++;
      if (done) access_after_done = 1'b1;
      if (!capture_en && !stalled) report("replayed access without stalled");
      if (pointer >= expected.size()) begin
        report("access beyond the end of the program");
      end else begin
        x = expected[pointer];
        expect_capture = pointer >= replay_until;
        if (test_op.rd !== x.rd || test_op.wr !== x.wr ||
            test_op.cmp !== (x.cmp && expect_capture) ||
            int'(test_op.tag.elem) != x.elem || int'(test_op.tag.op) != x.op ||
            int'(test_op.tag.addr) != x.addr || int'(test_op.tag.repeat_idx) != x.rep ||
            test_op.tag.op_last !== x.op_last || capture_en !== expect_capture ||
            (x.wr && test_op.wr_data !== x.data) || (x.rd && test_op.exp_data !== x.data)) begin
          mismatches++;
          report($sformatf(
                 {
                   "access %0d: got rd%0d wr%0d cmp%0d cap%0d e%0d o%0d a%0d r%0d l%0d d%h, ",
                   "want rd%0d wr%0d cmp%0d cap%0d e%0d o%0d a%0d r%0d l%0d d%h"
                 },
                 pointer,
                 test_op.rd,
                 test_op.wr,
                 test_op.cmp,
                 capture_en,
                 test_op.tag.elem,
                 test_op.tag.op,
                 test_op.tag.addr,
                 test_op.tag.repeat_idx,
                 test_op.tag.op_last,
                 test_op.wr_data | test_op.exp_data,
                 x.rd,
                 x.wr,
                 x.cmp && expect_capture,
                 expect_capture,
                 x.elem,
                 x.op,
                 x.addr,
                 x.rep,
                 x.op_last,
                 x.data
                 ));
        end
        // Timing against the previous access of the same segment
        if (pointer > 0 && !after_rerun) begin
          longint idle;
          idle = cycle - last_cycle - 1;
          if (!x.first) begin
            if (idle != 0) begin
              bubbles++;
              report($sformatf(
                     "bubble of %0d cycles inside element %0d at access %0d", idle, x.elem, pointer
                     ));
            end
          end else if (x.pause_before >= 0) begin
            if (x.pause_before >= 16 && idle != x.pause_before)
              report($sformatf("pause of %0d cycles gave %0d idle cycles", x.pause_before, idle));
            if (x.pause_before < 16 && (idle < x.pause_before || idle > x.pause_before + 10))
              report($sformatf(
                     "short pause of %0d cycles gave %0d idle cycles", x.pause_before, idle));
          end else begin
            if (idle > max_turnaround) max_turnaround = int'(idle);
            // The next descriptor is held in time after an element of 16 accesses or more. A
            // width-15 LFSR element may add up to 4 cycles to fill its queue first.
            if (idle > 6 || (idle > (x.primed ? 6 : 2) && x.prev_length >= 16))
              report($sformatf("turnaround of %0d cycles before element %0d", idle, x.elem));
          end
        end
        // 55/AA data alternates between consecutive addresses of an element in every order,
        // seen on operation 0, whose polarity is the same at every address
        if (x.op == 0 && x.rep == 0) begin
          if (x.first) pair_seen = 1'b0;
          if (x.pairs && (test_op.wr || test_op.rd)) begin
            bit data_bit;
            data_bit = test_op.wr ? test_op.wr_data[0] : test_op.exp_data[0];
            if (pair_seen && int'(test_op.tag.addr) != pair_addr) begin
              pair_checks++;
              if (data_bit == pair_bit)
                report($sformatf(
                       "55/AA data repeats at access %0d: address %0d after %0d in element %0d",
                       pointer, test_op.tag.addr, pair_addr, x.elem));
            end
            pair_seen = 1'b1;
            pair_bit  = data_bit;
            pair_addr = int'(test_op.tag.addr);
          end
        end
        if (visits.size() > 0 && x.op == 0 && x.rep == 0 && !x.walking) begin
          if (x.first) foreach (visits[a]) visits[a] = 0;
          visited = int'(test_op.tag.addr);
          visits[visited] = visits[visited] + 1;
        end
        last_op_last = test_op.tag.op_last;
        pointer++;
        // Every address of an element exactly once
        if (visits.size() > 0 && !x.walking &&
            (pointer == expected.size() || expected[pointer].first)) begin
          int missing;
          int repeated;
          missing  = 0;
          repeated = 0;
          for (int a = 0; a < space_words(mode == MODE_RAW); a++) begin
            if (visits[a] == 0) missing++;
            if (visits[a] > 1) repeated++;
          end
          if (missing != 0 || repeated != 0)
            report($sformatf(
                   "element %0d: %0d addresses missed, %0d visited twice", x.elem, missing, repeated
                   ));
        end
      end
      last_cycle  = cycle;
      after_rerun = 1'b0;
    end
  end

  // RUN ONE PROGRAM
  task automatic run_program_body(string label, amb_elem_t prog[$], bit raw, bit diag_mode,
                                  int hammer, int pause, int capacity, int pops_every,
                                  int abort_after, int cut_after, bit reset_before);
    longint started;
    longint limit;
    int errors_before;
    string summary;
    errors_before = errors;
    build_expected(prog, raw, hammer, pause);
    @(posedge clk);
    mode <= raw ? MODE_RAW : MODE_REPAIRED;
    diag <= diag_mode;
    param.hammer_count <= HAMMER_W'(hammer);
    param.pause_cycles <= PAUSE_W'(pause);
    param.walk_base <= MAX_RAW_ADDR_W'(walk_base);
    if (reset_before) begin
      // Reset in the middle of the previous run, then start in the first cycle after it
      checking   = 1'b0;
      hub_active = 1'b0;
      local_reset <= 1'b1;
      repeat (3) @(posedge clk);
      captured.delete();
      local_reset <= 1'b0;
    end else begin
      @(posedge clk);
    end
    queue_capacity = capacity;
    pop_interval = pops_every;
    pop_timer = 0;
    queue_lost = 1'b0;
    captured.delete();
    pointer = 0;
    replay_until = 0;
    after_rerun = 1'b0;
    observed = 0;
    reruns = 0;
    max_turnaround = 0;
    bubbles = 0;
    mismatches = 0;
    access_after_done = 1'b0;
    pair_seen = 1'b0;
    pair_checks = 0;
    if (diag_mode || abort_after >= 0) visits = new[0];
    else visits = new[space_words(raw)];
    hub_prog   = prog;
    hub_index  = 0;
    hub_credit = 1;
    start <= 1'b1;
    hub_active = 1'b1;
    checking   = 1'b1;
    @(posedge clk);
    start <= 1'b0;
    started = cycle;
    @(posedge clk);
    limit = longint'(expected.size()) * (diag_mode ? 400 : 2) + 20000;
    if (abort_after >= 0) begin
      repeat (abort_after) @(posedge clk);
      abort_run <= 1'b1;
      @(posedge clk);
      abort_run <= 1'b0;
    end
    if (cut_after >= 0) begin
      // Left running for the next run's reset
      repeat (cut_after) @(posedge clk);
      checking = 1'b0;
      $display("[%s] %-28s cut after %0d accesses", NAME, label, pointer);
      if (errors != errors_before) $display("[%s] %-28s FAIL", NAME, label);
      return;
    end
    while (!done && cycle - started < limit) @(posedge clk);
    if (!done) report($sformatf("%s: done not reached in %0d cycles", label, limit));
    repeat (20) @(posedge clk);
    checking   = 1'b0;
    hub_active = 1'b0;

    // Results
    if (busy) report($sformatf("%s: busy after done", label));
    if (access_after_done) report($sformatf("%s: access while done", label));
    if (resolve_due.size() != 0) report($sformatf("%s: done with reads unresolved", label));
    if (queue_lost) report($sformatf("%s: diagnostic record lost at a full queue", label));
    if (op_count != 32'(observed))
      report($sformatf("%s: op_count %0d, accesses seen %0d", label, op_count, observed));
    if (abort_after < 0) begin
      if (pointer != expected.size())
        report($sformatf("%s: %0d of %0d accesses seen", label, pointer, expected.size()));
      if (elem_count != 32'(prog.size()))
        report($sformatf("%s: elem_count %0d, want %0d", label, elem_count, prog.size()));
      if (captured.size() != expected_records.size()) begin
        report($sformatf(
               "%s: %0d records captured, want %0d", label, captured.size(), expected_records.size()
               ));
      end else begin
        foreach (captured[k]) begin
          if (captured[k] != expected_records[k]) begin
            report($sformatf(
                   "%s: record %0d is e%0d o%0d a%0d, want e%0d o%0d a%0d",
                   label,
                   k,
                   captured[k].elem,
                   captured[k].op,
                   captured[k].addr,
                   expected_records[k].elem,
                   expected_records[k].op,
                   expected_records[k].addr
                   ));
            break;
          end
        end
      end
    end else begin
      if (pointer == 0 || pointer >= expected.size())
        report($sformatf("%s: abort did not stop inside the program (%0d accesses)", label, pointer
               ));
      if (!last_op_last) report($sformatf("%s: abort stopped inside an operation", label));
    end
    summary = $sformatf("%0d accesses, %0d records, %0d reruns, turnaround max %0d", observed,
                        captured.size(), reruns, max_turnaround);
    $display("[%s] %-28s %s: %s, %0d 55/AA steps, %0d cycles", NAME, label,
             (errors == errors_before) ? "pass" : "FAIL", summary, pair_checks, cycle - started);
  endtask

  // RUN REQUESTS
  // Each call of a task is inlined, and the run body at some 35 calls per harness took most of
  // the bench's C++ compile. The calls now hand their arguments to one process, which runs the
  // body in the same time step.
  bit run_request = 1'b0;
  string run_label;
  amb_elem_t run_prog[$];
  bit run_raw;
  bit run_diag;
  int run_hammer;
  int run_pause;
  int run_capacity;
  int run_pops_every;
  int run_abort_after;
  int run_cut_after;
  bit run_reset_before;

  task automatic run_program(string label, amb_elem_t prog[$], bit raw, bit diag_mode, int hammer,
                             int pause, int capacity, int pops_every, int abort_after = -1,
                             int cut_after = -1, bit reset_before = 1'b0);
    run_label = label;
    run_prog = prog;
    run_raw = raw;
    run_diag = diag_mode;
    run_hammer = hammer;
    run_pause = pause;
    run_capacity = capacity;
    run_pops_every = pops_every;
    run_abort_after = abort_after;
    run_cut_after = cut_after;
    run_reset_before = reset_before;
    run_request = 1'b1;
    wait (!run_request);
  endtask

  initial begin
    forever begin
      wait (run_request);
      run_program_body(run_label, run_prog, run_raw, run_diag, run_hammer, run_pause, run_capacity,
                       run_pops_every, run_abort_after, run_cut_after, run_reset_before);
      run_request = 1'b0;
    end
  end

  // PROGRAMS
  function automatic void march_cm(ref amb_elem_t prog[$], input amb_bg_e bg, input bit col_fast);
    prog.delete();
    prog.push_back(mkelem(ORDER_EITHER, AMODE_BINARY, col_fast, bg, 1, mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(
                   ORDER_UP, AMODE_BINARY, col_fast, bg, 2, mkop(OP_READ, 0), mkop(OP_WRITE, 1)));
    prog.push_back(mkelem(
                   ORDER_UP, AMODE_BINARY, col_fast, bg, 2, mkop(OP_READ, 1), mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(
                   ORDER_DOWN, AMODE_BINARY, col_fast, bg, 2, mkop(OP_READ, 0), mkop(OP_WRITE, 1)));
    prog.push_back(mkelem(
                   ORDER_DOWN, AMODE_BINARY, col_fast, bg, 2, mkop(OP_READ, 1), mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(ORDER_EITHER, AMODE_BINARY, col_fast, bg, 1, mkop(OP_READ, 0)));
  endfunction

  function automatic void march_cp(ref amb_elem_t prog[$], input amb_amode_e amode,
                                   input bit col_fast);
    prog.delete();
    prog.push_back(mkelem(ORDER_EITHER, amode, col_fast, BG_SOLID, 1, mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(
                   ORDER_UP,
                   amode,
                   col_fast,
                   BG_SOLID,
                   3,
                   mkop(
                       OP_READ, 0
                   ),
                   mkop(
                       OP_WRITE, 1
                   ),
                   mkop(
                       OP_READ, 1)
                   ));
    prog.push_back(mkelem(
                   ORDER_UP,
                   amode,
                   col_fast,
                   BG_SOLID,
                   3,
                   mkop(
                       OP_READ, 1
                   ),
                   mkop(
                       OP_WRITE, 0
                   ),
                   mkop(
                       OP_READ, 0)
                   ));
    prog.push_back(mkelem(
                   ORDER_DOWN,
                   amode,
                   col_fast,
                   BG_SOLID,
                   3,
                   mkop(
                       OP_READ, 0
                   ),
                   mkop(
                       OP_WRITE, 1
                   ),
                   mkop(
                       OP_READ, 1)
                   ));
    prog.push_back(mkelem(
                   ORDER_DOWN,
                   amode,
                   col_fast,
                   BG_SOLID,
                   3,
                   mkop(
                       OP_READ, 1
                   ),
                   mkop(
                       OP_WRITE, 0
                   ),
                   mkop(
                       OP_READ, 0)
                   ));
    prog.push_back(mkelem(ORDER_EITHER, amode, col_fast, BG_SOLID, 1, mkop(OP_READ, 0)));
  endfunction

  // One write per address, so the generator must supply an address every cycle
  function automatic void orders(ref amb_elem_t prog[$]);
    prog.delete();
    for (int up = 0; up < 2; up++) begin
      amb_order_e order;
      order = up ? ORDER_UP : ORDER_DOWN;
      prog.push_back(mkelem(order, AMODE_BINARY, 1'b1, BG_SOLID, 1, mkop(OP_WRITE, 0)));
      prog.push_back(mkelem(order, AMODE_BINARY, 1'b0, BG_SOLID, 1, mkop(OP_WRITE, 1)));
      prog.push_back(mkelem(order, AMODE_GRAY, 1'b1, BG_SOLID, 1, mkop(OP_WRITE, 0)));
      prog.push_back(mkelem(order, AMODE_COMPLEMENT, 1'b1, BG_SOLID, 1, mkop(OP_WRITE, 1)));
      prog.push_back(mkelem(order, AMODE_COMPLEMENT, 1'b0, BG_SOLID, 1, mkop(OP_READ, 0)));
      prog.push_back(mkelem(order, AMODE_LFSR, 1'b1, BG_SOLID, 1, mkop(OP_WRITE, 1)));
    end
    prog.push_back(mkelem(ORDER_EITHER, AMODE_BINARY, 1'b0, BG_SOLID, 1, mkop(OP_READ, 1)));
  endfunction

  // Backgrounds, hammer, inverse writes and pauses
  function automatic void mixed(ref amb_elem_t prog[$]);
    prog.delete();
    prog.push_back(mkelem(ORDER_UP, AMODE_BINARY, 1'b1, BG_CHECKER, 1, mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(
                   ORDER_UP,
                   AMODE_BINARY,
                   1'b1,
                   BG_CHECKER,
                   4,
                   mkop(
                       OP_READ, 0
                   ),
                   mkop(
                       OP_HAMMER_WRITE, 1
                   ),
                   mkop(
                       OP_HAMMER_READ, 1
                   ),
                   mkop(
                       OP_INV_WRITE, 1)
                   ));
    prog.push_back(pause_elem());
    prog.push_back(
        mkelem(
        ORDER_DOWN, AMODE_BINARY, 1'b0, BG_ROW_STRIPE, 2, mkop(OP_INV_WRITE, 0), mkop(OP_READ, 1)));
    prog.push_back(
        mkelem(ORDER_UP, AMODE_GRAY, 1'b1, BG_COL_STRIPE, 2, mkop(OP_READ, 1), mkop(OP_WRITE, 0)));
    prog.push_back(pause_elem());
    prog.push_back(pause_elem());
    prog.push_back(
        mkelem(ORDER_DOWN, AMODE_LFSR, 1'b0, BG_CHECKER, 2, mkop(OP_READ, 0), mkop(OP_WRITE, 1)));
    prog.push_back(mkelem(
                   ORDER_DOWN,
                   AMODE_COMPLEMENT,
                   1'b1,
                   BG_PAIR_55AA,
                   3,
                   mkop(
                       OP_READ, 0
                   ),
                   mkop(
                       OP_INV_WRITE, 0
                   ),
                   mkop(
                       OP_READ, 1)
                   ));
    prog.push_back(mkelem(
                   ORDER_EITHER,
                   AMODE_BINARY,
                   1'b1,
                   BG_PAIR_55AA,
                   5,
                   mkop(
                       OP_WRITE, 1
                   ),
                   mkop(
                       OP_HAMMER_READ, 1
                   ),
                   mkop(
                       OP_READ, 1
                   ),
                   mkop(
                       OP_HAMMER_WRITE, 0
                   ),
                   mkop(
                       OP_READ, 0)
                   ));
  endfunction

  // 55/AA by position in every address mode, both orders and both field orders. Each element
  // writes, and the next reads back in the same mode and field order before writing again.
  function automatic void pairs(ref amb_elem_t prog[$]);
    amb_amode_e modes[4];
    modes = '{AMODE_BINARY, AMODE_GRAY, AMODE_COMPLEMENT, AMODE_LFSR};
    prog.delete();
    foreach (modes[m]) begin
      for (int col_fast = 0; col_fast < 2; col_fast++) begin
        amb_elem_t e;
        if (modes[m] != AMODE_BINARY && modes[m] != AMODE_COMPLEMENT && col_fast == 1) continue;
        e = mkelem(ORDER_UP, modes[m], 1'(col_fast), BG_PAIR_55AA, 1, mkop(OP_WRITE, 0));
        prog.push_back(e);
        e.order = ORDER_DOWN;
        e.last_op = 3'd1;
        e.ops[0] = mkop(OP_READ, 0);
        e.ops[1] = mkop(OP_WRITE, 1);
        prog.push_back(e);
        e.order = ORDER_UP;
        e.last_op = 3'd0;
        e.ops[0] = mkop(OP_READ, 1);
        prog.push_back(e);
        e.order = ORDER_DOWN;
        e.ops[0] = mkop(OP_WRITE, 1);
        prog.push_back(e);
      end
    end
    prog.push_back(mkelem(ORDER_DOWN, AMODE_WALKING, 1'b0, BG_PAIR_55AA, 1, mkop(OP_WRITE, 0)));
    prog.push_back(mkelem(ORDER_UP, AMODE_WALKING, 1'b1, BG_PAIR_55AA, 1, mkop(OP_READ, 0)));
  endfunction

  // Walking pairs, with the 55/AA background on the second address of each pair
  function automatic void walking(ref amb_elem_t prog[$]);
    prog.delete();
    prog.push_back(mkelem(ORDER_UP, AMODE_WALKING, 1'b1, BG_PAIR_55AA, 1, mkop(OP_WRITE, 0)));
    prog.push_back(
        mkelem(ORDER_DOWN, AMODE_WALKING, 1'b1, BG_PAIR_55AA, 2, mkop(OP_READ, 0), mkop(OP_WRITE, 1)
        ));
    prog.push_back(mkelem(
                   ORDER_EITHER,
                   AMODE_WALKING,
                   1'b0,
                   BG_CHECKER,
                   3,
                   mkop(
                       OP_READ, 1
                   ),
                   mkop(
                       OP_INV_WRITE, 0
                   ),
                   mkop(
                       OP_HAMMER_READ, 0)
                   ));
    prog.push_back(mkelem(ORDER_UP, AMODE_BINARY, 1'b1, BG_SOLID, 1, mkop(OP_READ, 0)));
  endfunction

  // TEST LIST
  initial begin
    amb_elem_t prog[$];
    int walk_bases[$];
    string only;
    string name;
    finished = 1'b0;
    errors = 0;
    checking = 1'b0;
    hub_active = 1'b0;
    cycle = 0;
    pushing = 1'b0;
    queue_capacity = 4;
    queue_count = 0;
    pop_interval = 1;
    pop_timer = 0;
    mode = MODE_REPAIRED;
    diag = 1'b0;
    start = 1'b0;
    abort_run = 1'b0;
    elem_valid = 1'b0;
    elem_last = 1'b0;
    elem = '0;
    param = '0;
    cmp_resolved = 1'b0;
    local_reset = 1'b0;
    walk_base = 0;
    @(posedge rst_n);
    repeat (3) @(posedge clk);
    name = NAME;
    walk_bases = '{0, 5, Words / 2 + 3, RawWords - 2};

    // Every polynomial of the table has the full period, widths no shape here reaches included
    if (ADDR_ONLY) begin
      for (int width = 6; width <= 17; width++) begin
        int state;
        int period;
        state  = 0;
        period = 0;
        do begin
          state = lfsr_next(state, width);
          period++;
        end while (state != 0 && period <= (1 << width));
        if (period != (1 << width))
          report($sformatf("LFSR of width %0d has period %0d", width, period));
      end
    end
    if ($value$plusargs("only=%s", only) && only != name) begin
      finished = 1'b1;
    end else if (PAIRS_ONLY) begin
      pairs(prog);
      run_program("55/AA positions repaired", prog, 1'b0, 1'b0, 1, 1, 4, 1);
      if (RawWords != Words) run_program("55/AA positions raw", prog, 1'b1, 1'b0, 1, 1, 4, 1);
    end else begin

      if (!ADDR_ONLY) begin
        pairs(prog);
        run_program("55/AA positions repaired", prog, 1'b0, 1'b0, 1, 1, 4, 1);
        if (RawWords != Words) run_program("55/AA positions raw", prog, 1'b1, 1'b0, 1, 1, 4, 1);
      end
      orders(prog);
      run_program("orders repaired", prog, 1'b0, 1'b0, 1, 1, 4, 1);
      if (RawWords != Words) run_program("orders raw", prog, 1'b1, 1'b0, 1, 1, 4, 1);

      if (!ADDR_ONLY) begin
        march_cm(prog, BG_SOLID, 1'b1);
        run_program("March C- repaired", prog, 1'b0, 1'b0, 16, 1024, 4, 1);
        march_cm(prog, BG_CHECKER, 1'b0);
        run_program("March C- raw row-fast", prog, 1'b1, 1'b0, 16, 1024, 4, 1);
        march_cp(prog, AMODE_GRAY, 1'b1);
        run_program("March C+ Gray raw", prog, 1'b1, 1'b0, 16, 1024, 4, 1);
        mixed(prog);
        run_program("mixed hammer 3 pause 20", prog, 1'b1, 1'b0, 3, 20, 4, 1);
        run_program("mixed hammer 0 pause 1", prog, 1'b0, 1'b0, 0, 1, 4, 1);
        run_program("mixed hammer 1 pause 0", prog, 1'b0, 1'b0, 1, 0, 4, 1);
        run_program("mixed hammer 5 pause 100", prog, 1'b0, 1'b0, 5, 100, 4, 1);

        // Diagnostic runs with a fail queue that fills. Every stall reruns the program from its
        // start, so the slowest pops and the four-entry queue, which stalls on reads in flight
        // alone, run on small shapes only.
        march_cp(prog, AMODE_LFSR, 1'b1);
        run_program("diag March C+ LFSR raw", prog, 1'b1, 1'b1, 16, 1024, 16, 25);
        mixed(prog);
        run_program("diag mixed repaired", prog, 1'b0, 1'b1, 3, 40, 16, 40);
        run_program("diag mixed queue 12", prog, 1'b1, 1'b1, 2, 16, 12, (Words <= 640) ? 90 : 12);
        if (Words <= 64) begin
          march_cp(prog, AMODE_BINARY, 1'b1);
          run_program("diag March C+ queue 4", prog, 1'b1, 1'b1, 16, 1024, 4, 25);
          mixed(prog);
          run_program("diag mixed queue 4", prog, 1'b0, 1'b1, 3, 40, 4, 30);
          march_cm(prog, BG_SOLID, 1'b1);
          run_program("diag March C- queue 4 fast", prog, 1'b0, 1'b1, 16, 1024, 4, 1);
        end

        // Aborts
        march_cm(prog, BG_SOLID, 1'b1);
        run_program("abort production", prog, 1'b0, 1'b0, 16, 1024, 4, 1, 3 * Words + 17);
        mixed(prog);
        run_program("abort in hammer", prog, 1'b0, 1'b0, 40, 20, 4, 1, Words + 30);
        march_cp(prog, AMODE_BINARY, 1'b1);
        run_program("abort diagnostic", prog, 1'b0, 1'b1, 16, 1024, 4, 25, 2 * Words);

        // Walking from several bases, the last word alone and a base out of range
        walking(prog);
        foreach (walk_bases[k]) begin
          walk_base = walk_bases[k];
          run_program($sformatf("walking base %0d", walk_base), prog, walk_bases[k] >= Words, 1'b0,
                      3, 1, 4, 1);
        end
        walk_base = Words - 1;
        run_program("walking last word", prog, 1'b0, 1'b0, 2, 1, 4, 1);
        walk_base = RawWords + 5;
        run_program("walking out of range", prog, 1'b1, 1'b0, 2, 1, 4, 1);
        walk_base = RawWords;
        run_program("walking base at the raw depth", prog, 1'b1, 1'b0, 2, 1, 4, 1);
        walk_base = Words;
        run_program("walking base at the depth", prog, 1'b0, 1'b0, 2, 1, 4, 1);
        walk_base = 0;

        // Resets in mid-run, each followed by a start in the first cycle after it
        mixed(prog);
        run_program("cut in hammer", prog, 1'b1, 1'b0, 7, 20, 4, 1, -1, Words + 11);
        march_cm(prog, BG_CHECKER, 1'b1);
        run_program("March C- after reset", prog, 1'b0, 1'b0, 16, 1024, 4, 1, -1, -1, 1'b1);
        march_cp(prog, AMODE_COMPLEMENT, 1'b1);
        run_program("cut in diag stall", prog, 1'b0, 1'b1, 16, 1024, 4, 40, -1, 3 * Words);
        mixed(prog);
        run_program("diag mixed after reset", prog, 1'b1, 1'b1, 3, 30, 16, 20, -1, -1, 1'b1);
      end
    end

    finished = 1'b1;
  end

endmodule
