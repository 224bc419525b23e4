// Collar port with online test on one shape, checked against a plain-memory reference.
module tb_amb_online_harness
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned SEED = 1,
    parameter bit REPAIR = 1'b0,
    parameter int unsigned CYCLES = 20000,
    parameter string NAME = "shape"
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned worst_wait
);

  localparam int unsigned Words = int'(SHAPE.words);
  localparam int unsigned Mux = int'(SHAPE.mux);
  localparam int unsigned DataW = int'(SHAPE.data_bits);
  localparam int unsigned BeW = shape_be_w(SHAPE);
  localparam int unsigned IoW = shape_io_w(SHAPE);
  localparam int unsigned SpareRows = int'(SHAPE.spare_rows);
  localparam int unsigned SpareCols = int'(SHAPE.spare_cols);
  localparam int unsigned SpareWords = int'(SHAPE.spare_words);
  localparam int unsigned SpareMacroWords = (SpareRows > 0) ? SpareRows * Mux : 1;
  localparam int unsigned Lat = int'(SHAPE.read_lat);
  localparam int unsigned RowSlots = (SpareRows > 0) ? SpareRows : 1;
  localparam int unsigned CamEntries = (SpareWords > 0) ? SpareWords : 1;
  localparam int unsigned ShiftW = (SpareCols > 0) ? clog2u(SpareCols + 1) : 1;
  localparam bit Dual = (SHAPE.port == PORT_1R1W);
  localparam int unsigned SkipIo = 5;  // IO taken out of the data path when a column is repaired
  localparam logic [31:0] MisrPoly = 32'h0040_0007;
  // ECC lanes; a shape without ECC is one lane of plain data bits
  localparam bit Ecc = shape_has_ecc(SHAPE);
  localparam int unsigned FuncW = shape_func_w(SHAPE);
  localparam int unsigned FuncLat = shape_func_lat(SHAPE);
  localparam int unsigned Lanes = shape_lanes(SHAPE);
  localparam int unsigned LaneW = Ecc ? shape_lane_w(SHAPE) : DataW;
  localparam int unsigned LaneBytes = Ecc ? ecc_data_w(SHAPE.ecc) / 8 : BeW;
  localparam amb_ecc_e RefCode = Ecc ? SHAPE.ecc : ECC_D16;
  localparam int unsigned RefDataW = Lanes * ecc_data_w(RefCode);
  localparam int unsigned RefCodeW = Lanes * (ecc_data_w(RefCode) + ecc_check_w(RefCode));

  // DUT SIGNALS
  logic rst_n;
  amb_mode_e mode;
  logic func_en;
  logic repair_hold;
  amb_online_ctl_t online;
  logic [RowSlots-1:0] spare_row_valid;
  logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr;
  // Zero from time 0, before the sequence starts, so the steering never sees a shift past its IOs
  logic [DataW-1:0][ShiftW-1:0] io_rd_shift = '0;
  logic [IoW-1:0][ShiftW-1:0] io_wr_shift = '0;
  logic [CamEntries-1:0] cam_valid;
  logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr;
  logic test_busy;
  logic test_rd_valid;
  amb_test_rd_t test_rd;
  logic test_rd_raw;
  logic test_rd_capture;
  amb_func_req_t func_req;
  amb_func_rsp_t func_rsp;
  amb_mem_req_t mem_req;
  amb_mem_rsp_t mem_rsp;
  amb_mem_req_t spare_req;
  amb_mem_rsp_t spare_rsp;
  logic online_busy;
  logic online_err;
  logic online_pass;
  logic [15:0] online_passes;
  logic online_err_valid;
  logic [MAX_RAW_ADDR_W-1:0] online_err_addr;
  logic [31:0] online_misr_exp;
  logic [31:0] online_misr_obs;
  amb_ecc_inject_t inject;
  logic inject_armed;
  logic inject_taken;
  amb_ecc_event_t ecc_event;
  logic [15:0] scrub_writes;
  logic [15:0] scrub_demands;
  logic [15:0] scrub_drops;

  amb_collar_port #(
      .SHAPE(SHAPE)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode),
      .func_en         (func_en),
      .test_hold       (1'b0),
      .spare_row_valid (spare_row_valid),
      .spare_row_addr  (spare_row_addr),
      .io_rd_shift     (io_rd_shift),
      .io_wr_shift     (io_wr_shift),
      .cam_valid       (cam_valid),
      .cam_addr        (cam_addr),
      .test_valid      (1'b0),
      .test_op         ('0),
      .test_capture    (1'b0),
      .test_busy       (test_busy),
      .test_rd_valid   (test_rd_valid),
      .test_rd         (test_rd),
      .test_rd_raw     (test_rd_raw),
      .test_rd_capture (test_rd_capture),
      .func_req        (func_req),
      .func_rsp        (func_rsp),
      .mem_req         (mem_req),
      .mem_rsp         (mem_rsp),
      .spare_req       (spare_req),
      .spare_rsp       (spare_rsp),
      .online          (online),
      .repair_hold     (repair_hold),
      .online_busy     (online_busy),
      .online_err      (online_err),
      .online_pass     (online_pass),
      .online_passes   (online_passes),
      .online_err_valid(online_err_valid),
      .online_err_addr (online_err_addr),
      .online_misr_exp (online_misr_exp),
      .online_misr_obs (online_misr_obs),
      .scrub_writes    (scrub_writes),
      .scrub_demands   (scrub_demands),
      .scrub_drops     (scrub_drops),
      .inject          (inject),
      .inject_armed    (inject_armed),
      .inject_taken    (inject_taken),
      .ecc_event       (ecc_event)
  );

  amb_online_tb_sram #(
      .WORDS(Words),
      .IO_W (IoW),
      .LAT  (Lat),
      .PORT (SHAPE.port)
  ) u_main (
      .clk(clk),
      .req(mem_req),
      .rsp(mem_rsp)
  );

  amb_online_tb_sram #(
      .WORDS(SpareMacroWords),
      .IO_W (IoW),
      .LAT  (Lat),
      .PORT (SHAPE.port)
  ) u_spare (
      .clk(clk),
      .req(spare_req),
      .rsp(spare_rsp)
  );

  // ENGINE PROBES
  // Used for stimulus timing and coverage only, never for expected values.
  logic probe_held;
  int probe_state;
  logic probe_first;
  logic probe_invert;
  logic probe_second;
  logic probe_restore;
  logic probe_read1_pending;
  logic probe_steal;
  logic [15:0] probe_addr;
  logic [DataW-1:0] probe_wr_data;

  assign probe_held = u_port.u_transparent.held_q;
  assign probe_state = int'(u_port.u_transparent.state_q);
  assign probe_first = u_port.u_transparent.first_go;
  assign probe_invert = u_port.u_transparent.invert_go;
  assign probe_second = u_port.u_transparent.second_go;
  assign probe_restore = u_port.u_transparent.restore_go;
  assign probe_read1_pending = (u_port.u_transparent.state_q == 3'd2);
  assign probe_steal = u_port.u_transparent.steal_q;
  assign probe_addr = 16'(u_port.u_transparent.addr_q);
  assign probe_wr_data = u_port.u_transparent.eng_wr_data;

  // Scrub: the cycles of the write-back and the lanes it writes
  logic probe_wb;
  logic probe_wb_pending;
  logic [Lanes-1:0] probe_wb_lanes;

  assign probe_wb = u_port.u_transparent.eng_wr_go && (u_port.u_transparent.state_q == 3'd7);
  assign probe_wb_pending = (u_port.u_transparent.state_q == 3'd7) && u_port.u_transparent.wr_pend;
  assign probe_wb_lanes = Lanes'(u_port.u_transparent.eng_wr_gran);

  // RANDOM
  int unsigned rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic logic [DataW-1:0] rnd_data();
    logic [DataW-1:0] value;
    for (int i = 0; i < int'(DataW); i += 16) value[i+:16] = 16'(rnd());
    return value;
  endfunction

  // PHYSICAL PLACEMENT
  // From the specification: row bits scrambled, word {row, mux select}, spare row k at words
  // k x mux, and data bit i on IO i, or on IO i + 1 from the skipped IO up.
  function automatic int unsigned phys_row(int unsigned addr);
    int unsigned row;
    int unsigned result;
    row = addr / Mux;
    result = row;
    for (int i = 0; i < int'(SHAPE.scramble_bits); i++) begin
      result[i] = row[SHAPE.row_perm[i]] ^ SHAPE.row_invert[i];
    end
    return result;
  endfunction

  function automatic int unsigned io_of(int unsigned data_bit);
    if (REPAIR && (SpareCols > 0) && (data_bit >= SkipIo)) return data_bit + 1;
    return data_bit;
  endfunction

  int unsigned repaired_row;  // physical row served by spare row 0
  int unsigned cam_word;  // word held in CAM entry 0

  function automatic bit in_spare_row(int unsigned addr);
    return REPAIR && (SpareRows > 0) && (phys_row(addr) == repaired_row);
  endfunction

  function automatic bit in_cam(int unsigned addr);
    return REPAIR && (SpareWords > 0) && (addr == cam_word);
  endfunction

  function automatic logic [DataW-1:0] backdoor(int unsigned addr);
    logic [  IoW-1:0] io;
    logic [DataW-1:0] value;
    if (in_spare_row(addr)) io = u_spare.peek(addr % Mux);
    else io = u_main.peek(phys_row(addr) * Mux + addr % Mux);
    for (int i = 0; i < int'(DataW); i++) value[i] = io[io_of(i)];
    return value;
  endfunction

  // REFERENCE
  // Stored bits of every word. On an ECC shape a write stores the codeword of its lanes.
  logic [DataW-1:0] ref_mem[Words];

  typedef amb_ecc_ref_pkg::amb_ecc_ref#(RefCode, Lanes) code_ref;

  function automatic logic [Lanes-1:0] lane_enables(logic [MAX_BE_W-1:0] be);
    logic [Lanes-1:0] enables;
    for (int l = 0; l < int'(Lanes); l++) enables[l] = SHAPE.whole_word || be[l*LaneBytes];
    return enables;
  endfunction

  function automatic logic [MAX_BE_W-1:0] lane_bytes(logic [Lanes-1:0] enables);
    logic [MAX_BE_W-1:0] be;
    be = '0;
    for (int b = 0; b < int'(Lanes * LaneBytes); b++) be[b] = enables[b/LaneBytes];
    return be;
  endfunction

  function automatic logic [DataW-1:0] encode(logic [DataW-1:0] data);
    if (!Ecc) return data;
    return DataW'(code_ref::encode(RefDataW'(data)));
  endfunction

  // A write of the enabled bytes, or lanes, with the injected inversions
  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] base, logic [DataW-1:0] data,
                                             logic [MAX_BE_W-1:0] be, logic [DataW-1:0] invert);
    logic [DataW-1:0] value;
    logic [DataW-1:0] code;
    logic [Lanes-1:0] enables;
    value = base;
    if (Ecc) begin
      enables = lane_enables(be);
      code = encode(data) ^ invert;
      for (int i = 0; i < int'(DataW); i++) if (enables[i/LaneW]) value[i] = code[i];
    end else begin
      for (int i = 0; i < int'(DataW); i++) if (be[i/8]) value[i] = data[i];
    end
    return value;
  endfunction

  // Stored bits that the armed injection inverts in a write with these byte enables
  function automatic logic [DataW-1:0] inject_bits(logic [MAX_BE_W-1:0] be);
    logic [DataW-1:0] bits;
    bits = '0;
    if (Ecc && inject_armed && (int'(inject.lane) < int'(Lanes)) && lane_enables(
            be
        ) [inject.lane]) begin
      for (int p = 0; p < 2; p++) begin
        if (inject.pos_valid[p]) bits[int'(inject.lane)*LaneW+int'(inject.pos[p])] = 1'b1;
      end
    end
    return bits;
  endfunction

  typedef struct {
    logic [FuncW-1:0] data;
    logic corrected;
    logic uncorrectable;
    int unsigned lane;
    logic [ECC_SYN_W-1:0] syndrome;
  } decoded_t;

  function automatic decoded_t decode(logic [DataW-1:0] word);
    code_ref::decoded_t value;
    decoded_t result;
    result = '{default: '0};
    result.data = FuncW'(word);
    if (!Ecc) return result;
    value = code_ref::decode(RefCodeW'(word));
    result.data = FuncW'(value.data);
    result.corrected = value.corrected;
    result.uncorrectable = value.uncorrectable;
    result.lane = value.lane;
    result.syndrome = value.syndrome;
    return result;
  endfunction

  function automatic logic [DataW-1:0] fix(logic [DataW-1:0] word);
    if (!Ecc) return word;
    return DataW'(code_ref::fix(RefCodeW'(word)));
  endfunction

  function automatic logic [31:0] fold(logic [DataW-1:0] word);
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < int'(DataW); i++) value[i%32] ^= word[i];
    return value;
  endfunction

  function automatic logic [31:0] misr_step(logic [31:0] state, logic [31:0] data);
    logic [31:0] next;
    next = {state[30:0], 1'b0} ^ data;
    if (state[31]) next ^= MisrPoly;
    return next;
  endfunction

  // REQUESTS
  // One request per port, held until taken, as the functional port requires.
  logic rd_pend;
  int unsigned rd_req_addr;
  longint unsigned rd_present;
  logic wr_pend;
  int unsigned wr_req_addr;
  logic [DataW-1:0] wr_req_data;
  logic [MAX_BE_W-1:0] wr_req_be;
  longint unsigned wr_present;
  logic rd_taken;
  logic wr_taken;

  typedef struct {
    longint unsigned due;
    logic [DataW-1:0] data;
    int unsigned addr;
  } read_t;

  read_t reads[$];

  // The first read of a word saves it with its correctable lanes corrected. Until it returns,
  // reads of the lanes that no write has touched still see the macro.
  typedef struct {
    longint unsigned due;
    int unsigned addr;
    logic [Lanes-1:0] written;
  } first_t;

  typedef struct {
    longint unsigned due;
    int unsigned addr;
    decoded_t result;
  } online_event_t;

  first_t firsts[$];
  online_event_t online_events[$];
  int unsigned func_events;
  int unsigned online_ce;
  int unsigned online_ue;
  int unsigned injections_taken;
  int unsigned window_injections;
  amb_ecc_event_t last_online_event;
  longint unsigned cycle;
  int unsigned reads_checked;
  int unsigned writes_taken;
  int unsigned window_writes;
  int unsigned window_reads;
  int unsigned steal_cycles;
  int unsigned passes_seen;
  int unsigned wait_hist[4];
  bit track_misr;
  int unsigned misr_next_addr;
  logic [31:0] misr_model;
  logic [31:0] misr_done[$];
  int unsigned word_tests;

  // Window phases at which functional accesses to the held word were taken
  typedef enum int {
    PH_FIRST,
    PH_FETCH,
    PH_INVERT_WAIT,
    PH_INVERT,
    PH_SECOND_WAIT,
    PH_SECOND,
    PH_RESTORE_WAIT,
    PH_RESTORE,
    PH_COUNT
  } phase_e;

  int unsigned cover_wr[PH_COUNT];
  int unsigned cover_rd[PH_COUNT];
  int unsigned cover_rd_partial;

  function automatic phase_e phase_now();
    if (probe_first) return PH_FIRST;
    if (probe_invert) return PH_INVERT;
    if (probe_second) return PH_SECOND;
    if (probe_restore) return PH_RESTORE;
    case (int'(u_port.u_transparent.state_q))
      3: return PH_FETCH;
      4: return PH_INVERT_WAIT;
      5: return PH_SECOND_WAIT;
      default: return PH_RESTORE_WAIT;
    endcase
  endfunction

  // Recent port history, printed with a wait error
  string history[$];

  task automatic show_history();
    foreach (history[k]) $display("  %s", history[k]);
  endtask

  task automatic error(string text);
    errors++;
    if (errors < 20) $display("ERROR %s cycle %0d: %s", NAME, cycle, text);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  // SCRUB MODEL
  // From the scrub rules of the specification. The probes give only the cycles in which the
  // engine's scrub read, its choice of the next word and its write-back happen. Which word is
  // chosen, which lanes are written back and with what data come from the model.
  typedef struct {
    bit busy;  // from the scrub read through the end of the word scrub
    bit returned;
    bit demand;
    longint unsigned read_cycle;
    int unsigned addr;
    logic [DataW-1:0] fixed;
    logic [Lanes-1:0] ce;
    logic [Lanes-1:0] ue;
    logic [Lanes-1:0] written;
    logic [Lanes-1:0] wb;
  } scrub_word_t;

  bit scrub_on;
  bit scrub_quiet;  // no traffic: each word scrub takes its fixed time
  scrub_word_t sw;
  int unsigned m_queue[$];
  bit m_last_demand;
  bit m_pop;
  int unsigned m_patrol;
  bit m_expect_valid;
  bit m_expect_demand;
  int unsigned m_expect_addr;
  int m_prev_state;
  longint unsigned m_last_read;
  int unsigned m_writebacks;
  int unsigned m_demands;
  int unsigned m_drops;
  int unsigned m_passes;
  int unsigned passes_at_start;
  int stuck_addr;  // a stuck data bit that every write of the word leaves as it is
  int unsigned stuck_bit;
  logic stuck_value;
  int unsigned m_inserts;
  int unsigned m_duplicates;
  int unsigned m_alternations;
  longint unsigned pass_cycles[$];
  // Coverage: functional writes by cycle after the scrub read, late writes, drops, partial lanes
  int unsigned cover_scrub_wr[6];
  int unsigned cover_scrub_late;
  int unsigned cover_scrub_drop;
  int unsigned cover_scrub_partial;
  int unsigned cover_scrub_whole_skip;
  int unsigned cover_scrub_rd;

  function automatic void scrub_model_start();
    m_queue.delete();
    m_last_demand = 1'b0;
    m_pop = 1'b0;
    m_patrol = 0;
    m_expect_valid = 1'b0;
    m_last_read = 0;
    m_writebacks = 0;
    m_demands = 0;
    m_drops = 0;
    m_passes = 0;
    passes_at_start = passes_seen;
    sw.busy = 1'b0;
  endfunction

  function automatic void lane_flags(logic [DataW-1:0] word, output logic [Lanes-1:0] ce,
                                     output logic [Lanes-1:0] ue);
    logic [DataW-1:0] fixed;
    fixed = fix(word);
    for (int l = 0; l < int'(Lanes); l++) begin
      ce[l] = fixed[l*LaneW+:LaneW] != word[l*LaneW+:LaneW];
      ue[l] = !ce[l] && (code_ref::syndrome(word[l*LaneW+:LaneW]) != '0);
    end
  endfunction

  // The engine starts wanting a scrub read: the word it must choose, from the queue as it stands
  // at the start of this cycle
  task automatic scrub_cycle_start();
    if (scrub_on && (probe_state == 2) && (m_prev_state != 2)) begin
      m_expect_valid  = 1'b1;
      m_expect_demand = (m_queue.size() != 0) && !m_last_demand;
      if ((m_queue.size() != 0) && m_last_demand) m_alternations++;
      m_expect_addr = m_expect_demand ? m_queue[0] : m_patrol;
      m_last_demand = m_expect_demand;
    end
    m_prev_state = probe_state;
  endtask

  // The scrub read reaches the macro in this cycle, before this cycle's functional write
  task automatic scrub_read(int unsigned addr);
    if (!m_expect_valid) error($sformatf("scrub read of %0d with no word chosen", addr));
    else if (addr != m_expect_addr)
      error($sformatf(
            "scrub read of %0d, expected %0d (%s)",
            addr,
            m_expect_addr,
            m_expect_demand ? "demand" : "patrol"
            ));
    if (sw.busy) error($sformatf("scrub read of %0d before word %0d ended", addr, sw.addr));
    if (scrub_quiet && (m_last_read != 0) &&
        (cycle - m_last_read != longint'(Lat + 2 + online.rate)))
      error($sformatf(
            "word scrub took %0d cycles, expected %0d", cycle - m_last_read, Lat + 2 + online.rate
            ));
    m_last_read = cycle;
    sw.busy = 1'b1;
    sw.returned = 1'b0;
    sw.demand = m_expect_demand;
    sw.read_cycle = cycle;
    sw.addr = addr;
    sw.fixed = fix(ref_mem[addr]);
    lane_flags(ref_mem[addr], sw.ce, sw.ue);
    sw.written = '0;
    sw.wb = '0;
    m_pop = sw.demand;
    if (!sw.demand) m_patrol = (addr + 1) % Words;
    m_expect_valid = 1'b0;
  endtask

  // A functional write taken in this cycle, already written to the reference
  task automatic scrub_write(int unsigned addr, logic [Lanes-1:0] lanes);
    if (!sw.busy || (addr != sw.addr)) return;
    cover_scrub_wr[(cycle-sw.read_cycle>5)?5 : int'(cycle-sw.read_cycle)]++;
    sw.written |= lanes;
    if (sw.returned) begin
      if ((sw.wb & lanes) != '0) cover_scrub_late++;
      sw.wb &= ~lanes;
    end
  endtask

  // A functional read response with a corrected lane, in the cycle it is presented
  task automatic scrub_demand(int unsigned addr);
    bit queued;
    if (!(scrub_on && online.enable)) return;
    queued = 1'b0;
    foreach (m_queue[k]) if (m_queue[k] == addr) queued = 1'b1;
    if (queued || (sw.busy && (sw.addr == addr))) m_duplicates++;
    else if (m_queue.size() >= 4) m_drops++;
    else begin
      m_queue.push_back(addr);
      m_inserts++;
    end
  endtask

  // Return, write-back and end of the word scrub, then the head leaves and a release empties
  task automatic scrub_cycle_end();
    bit ended;
    ended = 1'b0;
    if (probe_wb && !(sw.busy && sw.returned && (sw.wb != '0)))
      error($sformatf("write-back of %0d with none pending", probe_addr));
    if (sw.busy) begin
      if (!sw.returned && (cycle == sw.read_cycle + Lat)) begin
        sw.returned = 1'b1;
        if (SHAPE.whole_word) begin
          sw.wb = ((sw.ce != '0) && (sw.ue == '0) && (sw.written == '0)) ? '1 : '0;
          if ((sw.ce != '0) && (sw.wb == '0)) cover_scrub_whole_skip++;
        end else begin
          sw.wb = sw.ce & ~sw.written;
          if ((sw.ce & sw.written) != '0) cover_scrub_partial++;
        end
        if (sw.wb == '0) ended = 1'b1;
      end else if (sw.returned && probe_wb) begin
        if (probe_wb_lanes != sw.wb)
          error($sformatf(
                "write-back of %0d with lanes %b, expected %b", sw.addr, probe_wb_lanes, sw.wb));
        for (int i = 0; i < int'(DataW); i++) begin
          if (sw.wb[i/LaneW]) begin
            if (probe_wr_data[i] != sw.fixed[i])
              error($sformatf("write-back of %0d: bit %0d is not the corrected read", sw.addr, i));
            ref_mem[sw.addr][i] = sw.fixed[i];
          end
        end
        m_writebacks++;
        ended = 1'b1;
      end else if (sw.returned && (sw.wb == '0)) begin
        cover_scrub_drop++;
        ended = 1'b1;
      end
      if (ended) begin
        if (sw.demand) m_demands++;
        else if (sw.addr == Words - 1) m_passes++;
        sw.busy = 1'b0;
      end
    end
    if (m_pop) begin
      if ((m_queue.size() == 0) || (m_queue[0] != sw.addr))
        error($sformatf("demand word %0d read but not at the queue head", sw.addr));
      else void'(m_queue.pop_front());
      m_pop = 1'b0;
    end
    if (!online.enable && !online_busy) m_queue.delete();
  endtask

  // MONITOR
  always @(posedge clk) begin
    logic rd_go;
    logic wr_go;
    logic held_now;
    rd_go = func_req.rd_valid && func_rsp.rd_ready;
    wr_go = func_req.wr_valid && func_rsp.wr_ready;
    held_now = probe_held || (probe_first && !scrub_on);
    if (!rst_n) begin
      reads.delete();
      firsts.delete();
      online_events.delete();
      if (func_rsp.rd_ready || func_rsp.wr_ready || func_rsp.rd_valid)
        error("port active in reset");
      if (inject_taken || ecc_event.valid) error("ECC outputs active in reset");
    end else begin
      if (stuck_addr >= 0) ref_mem[stuck_addr][stuck_bit] = stuck_value;
      if (Ecc) scrub_cycle_start();
      if (!Dual && (func_rsp.rd_ready != func_rsp.wr_ready)) error("SP readies differ");
      history.push_back($sformatf(
                        "%0d rd %0d/%0d wr %0d/%0d steal %0d hold %0d state %0d usable %0d en %0d",
                        cycle,
                        func_req.rd_valid,
                        func_rsp.rd_ready,
                        func_req.wr_valid,
                        func_rsp.wr_ready,
                        probe_steal,
                        u_port.rd_order_hold,
                        u_port.u_transparent.state_q,
                        u_port.usable,
                        func_en
                        ));
      if (history.size() > 8) void'(history.pop_front());
      if (probe_steal) steal_cycles++;

      // Engine writes carry the reference value, inverted for the inverse write
      if (probe_invert) begin
        word_tests++;
        if (probe_wr_data != ~ref_mem[probe_addr])
          error($sformatf(
                "inverse write of %0d carries %h, reference %h",
                probe_addr,
                probe_wr_data,
                ref_mem[probe_addr]
                ));
        if (track_misr) begin
          if (int'(probe_addr) != misr_next_addr)
            error($sformatf("word %0d tested, expected %0d next", probe_addr, misr_next_addr));
          misr_model = misr_step(misr_model, fold(~ref_mem[probe_addr]));
          misr_next_addr = (int'(probe_addr) + 1) % Words;
          if (int'(probe_addr) == Words - 1) begin
            misr_done.push_back(misr_model);
            misr_model = '0;
          end
        end
      end
      if (probe_restore && (probe_wr_data != ref_mem[probe_addr]))
        error($sformatf(
              "restore of %0d carries %h, reference %h",
              probe_addr,
              probe_wr_data,
              ref_mem[probe_addr]
              ));

      // The first read: the expected online error, and the save that corrects the word
      if (probe_first) begin
        decoded_t result;
        result = decode(ref_mem[probe_addr]);
        if (result.corrected || result.uncorrectable)
          online_events.push_back('{due: cycle + FuncLat, addr: int'(probe_addr), result: result
                                  });
        if (scrub_on) scrub_read(int'(probe_addr));
        else firsts.push_back('{due: cycle + Lat, addr: int'(probe_addr), written: '0});
      end

      // A functional write to the held word never reaches a macro in the window
      if (held_now && mem_req.wr_en && !probe_invert && !probe_restore && !in_spare_row(
              probe_addr
          ) && (int'(mem_req.wr_addr) == phys_row(
              probe_addr
          ) * Mux + probe_addr % Mux))
        error($sformatf("functional write reached held word %0d", probe_addr));
      if (held_now && spare_req.wr_en && !probe_invert && !probe_restore && in_spare_row(
              probe_addr
          ) && (int'(spare_req.wr_addr) == probe_addr % Mux))
        error($sformatf("functional write reached held word %0d in the spare row", probe_addr));

      // 1R1W order: a same-word pair goes in the order presented, together when presented together
      if (Dual && rd_pend && wr_pend && (rd_req_addr == wr_req_addr)) begin
        if ((wr_present < rd_present) && rd_go)
          error($sformatf("read of %0d taken with or before an older write", rd_req_addr));
        if ((wr_present < rd_present) && rd_go) show_history();
        if ((rd_present < wr_present) && wr_go && !rd_go)
          error($sformatf("write of %0d taken before an older read", wr_req_addr));
        if ((rd_present == wr_present) && (rd_go != wr_go))
          error($sformatf("same-cycle read and write of %0d taken apart", rd_req_addr));
      end

      // Reads see the reference before this cycle's write
      if (rd_go) begin
        int unsigned waited;
        waited = int'(cycle - rd_present);
        if (waited > worst_wait) worst_wait = waited;
        wait_hist[(waited>3)?3 : waited]++;
        if (waited > 2) begin
          error($sformatf("read of %0d waited %0d cycles", rd_req_addr, waited));
          show_history();
        end
        reads.push_back('{due: cycle + FuncLat, data: ref_mem[rd_req_addr], addr: rd_req_addr});
        if (probe_held && (rd_req_addr == int'(probe_addr))) begin
          cover_rd[phase_now()]++;
          window_reads++;
          if (!u_port.u_transparent.full_q && (u_port.u_transparent.mask_q != '0))
            cover_rd_partial++;
        end
        rd_taken <= 1'b1;
      end
      if (wr_go) begin
        int unsigned waited;
        waited = int'(cycle - wr_present);
        if (waited > worst_wait) worst_wait = waited;
        wait_hist[(waited>3)?3 : waited]++;
        if (waited > 2) error($sformatf("write of %0d waited %0d cycles", wr_req_addr, waited));
        if (held_now && (wr_req_addr == int'(probe_addr))) begin
          cover_wr[phase_now()]++;
          window_writes++;
        end
        begin
          logic [DataW-1:0] invert;
          invert = inject_bits(wr_req_be);
          if (inject_taken != (invert != '0))
            error($sformatf("write of %0d: injection taken %0d", wr_req_addr, inject_taken));
          if (invert != '0) begin
            injections_taken++;
            if (held_now && (wr_req_addr == int'(probe_addr))) window_injections++;
            inject_armed <= 1'b0;
          end
          ref_mem[wr_req_addr] = merge(ref_mem[wr_req_addr], wr_req_data, wr_req_be, invert);
        end
        if (Ecc) scrub_write(wr_req_addr, lane_enables(wr_req_be));
        foreach (firsts[k]) begin
          if (firsts[k].addr == wr_req_addr) firsts[k].written |= lane_enables(wr_req_be);
        end
        writes_taken++;
        wr_taken <= 1'b1;
      end else if (inject_taken) begin
        error("injection taken with no functional write");
      end

      // From the cycle after the first read returns, the unwritten lanes read corrected
      if ((firsts.size() != 0) && (firsts[0].due == cycle)) begin
        first_t first;
        logic [DataW-1:0] fixed;
        first = firsts.pop_front();
        fixed = fix(ref_mem[first.addr]);
        for (int i = 0; i < int'(DataW); i++) begin
          if (!first.written[i/LaneW]) ref_mem[first.addr][i] = fixed[i];
        end
      end

      // Read data returns exactly after the macro latency
      if (func_rsp.rd_valid) begin
        if (reads.size() == 0) begin
          error("read data with no read outstanding");
        end else begin
          read_t expect_read;
          decoded_t expect_data;
          expect_read = reads.pop_front();
          expect_data = decode(expect_read.data);
          if (expect_read.due != cycle)
            error($sformatf(
                  "read of %0d returned at %0d, due %0d", expect_read.addr, cycle, expect_read.due
                  ));
          if (func_rsp.rd_data != MAX_DATA_W'(expect_data.data))
            error($sformatf(
                  "read of %0d gave %h, expected %h",
                  expect_read.addr,
                  func_rsp.rd_data,
                  expect_data.data
                  ));
          if ((func_rsp.rd_corrected != expect_data.corrected) ||
              (func_rsp.rd_uncorrectable != expect_data.uncorrectable))
            error($sformatf(
                  "read of %0d flagged corrected %0d uncorrectable %0d, expected %0d %0d",
                  expect_read.addr,
                  func_rsp.rd_corrected,
                  func_rsp.rd_uncorrectable,
                  expect_data.corrected,
                  expect_data.uncorrectable
                  ));
          if (ecc_event.valid != (expect_data.corrected || expect_data.uncorrectable))
            error($sformatf("read of %0d: ECC event %0d", expect_read.addr, ecc_event.valid));
          else if (ecc_event.valid) check_event(ecc_event, 1'b0, expect_read.addr, expect_data);
          if (ecc_event.valid) func_events++;
          if (Ecc && expect_data.corrected) scrub_demand(expect_read.addr);
          if (scrub_on && sw.busy && (sw.addr == expect_read.addr)) cover_scrub_rd++;
          reads_checked++;
        end
      end
      // Online errors of first reads, registered like the read data
      if ((online_events.size() != 0) && (online_events[0].due == cycle)) begin
        online_event_t expect_event;
        expect_event = online_events.pop_front();
        if (!ecc_event.valid || !ecc_event.online)
          error($sformatf("first read of %0d: no online ECC event", expect_event.addr));
        else check_event(ecc_event, 1'b1, expect_event.addr, expect_event.result);
        if (expect_event.result.uncorrectable) online_ue++;
        else online_ce++;
        last_online_event = ecc_event;
      end else if (ecc_event.valid && ecc_event.online) begin
        error($sformatf("online ECC event at %0d with no first-read error", ecc_event.addr));
      end
      if (!func_rsp.rd_valid && ecc_event.valid && !ecc_event.online)
        error("functional ECC event with no read data");
      if (!Ecc && (inject_taken || ecc_event.valid || func_rsp.rd_corrected ||
                   func_rsp.rd_uncorrectable))
        error("ECC output set on a shape without ECC");

      if ((reads.size() != 0) && (reads[0].due < cycle)) begin
        error($sformatf("read of %0d due at %0d never returned", reads[0].addr, reads[0].due));
        void'(reads.pop_front());
      end

      if (Ecc) scrub_cycle_end();

      if (online_pass) begin
        passes_seen++;
        pass_cycles.push_back(cycle);
        if (pass_cycles.size() > 4) void'(pass_cycles.pop_front());
        if (track_misr) begin
          if (misr_done.size() == 0) begin
            error("pass ended before the model saw the last word");
          end else begin
            logic [31:0] expect_sig;
            expect_sig = misr_done.pop_front();
            if (online_misr_exp != expect_sig)
              error($sformatf("expected signature %h, model %h", online_misr_exp, expect_sig));
          end
        end
      end
    end
    cycle++;
  end

  task automatic check_event(amb_ecc_event_t got, logic online_read, int unsigned addr,
                             decoded_t result);
    if ((got.online != online_read) || (got.ue != result.uncorrectable) ||
        (int'(got.addr) != addr) || (int'(got.lane) != result.lane) ||
        (got.syndrome != result.syndrome))
      error($sformatf(
            "event online %0d ue %0d address %0d lane %0d syndrome %h, expected %0d %0d %0d %0d %h",
            got.online,
            got.ue,
            got.addr,
            got.lane,
            got.syndrome,
            online_read,
            result.uncorrectable,
            addr,
            result.lane,
            result.syndrome
            ));
  endtask

  // DRIVER
  task automatic drive();
    func_req = '0;
    func_req.rd_valid = rd_pend;
    func_req.rd_addr = 16'(rd_req_addr);
    func_req.wr_valid = wr_pend;
    func_req.wr_addr = 16'(wr_req_addr);
    func_req.wr_data = MAX_DATA_W'(wr_req_data);
    func_req.wr_be = wr_req_be;
    // Bits above the shape's width carry noise
    func_req.rd_addr[15] = func_req.rd_addr[15] | ((Words <= 32768) && rnd() [0]);
    func_req.wr_addr[15] = func_req.wr_addr[15] | ((Words <= 32768) && rnd() [0]);
    if (DataW < MAX_DATA_W) func_req.wr_data[MAX_DATA_W-1] = rnd() [1];
  endtask

  // Address for random traffic: the held word and its neighbours, a hot set, or anywhere
  function automatic int unsigned pick_addr();
    int unsigned roll;
    roll = rnd() % 100;
    if (roll < 25) return int'(probe_addr);
    if (roll < 45) return (int'(probe_addr) + (rnd() % 3)) % Words;
    if (roll < 65) return (rnd() % 4) * (Words / 4) + 1;
    return rnd() % Words;
  endfunction

  function automatic logic [MAX_BE_W-1:0] pick_be();
    int unsigned roll;
    roll = rnd() % 10;
    if (roll == 0) return '0;
    if (roll < 4) return '1;
    if (Ecc) return lane_bytes(Lanes'(rnd()));
    return MAX_BE_W'(rnd());
  endfunction

  // Now and then an injection of one or two positions in a random lane
  task automatic maybe_arm();
    if (Ecc && !inject_armed && (rnd() % 64 == 0)) begin
      inject.lane = ECC_LANE_W'(rnd() % Lanes);
      inject.pos_valid = (rnd() % 2 == 0) ? 2'b01 : 2'b11;
      inject.pos[0] = ECC_POS_W'(rnd() % LaneW);
      inject.pos[1] = ECC_POS_W'(rnd() % LaneW);
      inject_armed = 1'b1;
    end
  endtask

  task automatic new_read(int unsigned addr);
    rd_pend = 1'b1;
    rd_req_addr = addr;
    rd_present = cycle;
  endtask

  task automatic new_write(int unsigned addr, logic [DataW-1:0] data, logic [MAX_BE_W-1:0] be);
    wr_pend = 1'b1;
    wr_req_addr = addr;
    wr_req_data = data;
    wr_req_be = be;
    wr_present = cycle;
  endtask

  // One cycle: retire what was taken, add random requests at the given load, drive.
  task automatic step(int unsigned load);
    @(negedge clk);
    if (rd_taken) rd_pend = 1'b0;
    if (wr_taken) wr_pend = 1'b0;
    rd_taken = 1'b0;
    wr_taken = 1'b0;
    if (load > 0) maybe_arm();
    if (load > 0) begin
      if (Dual) begin
        if (!rd_pend && (rnd() % 100 < load)) new_read(pick_addr());
        if (!wr_pend && (rnd() % 100 < load)) new_write(pick_addr(), rnd_data(), pick_be());
      end else if (!rd_pend && !wr_pend && (rnd() % 100 < load)) begin
        if (rnd() % 2 == 0) new_read(pick_addr());
        else new_write(pick_addr(), rnd_data(), pick_be());
      end
    end
    drive();
  endtask

  task automatic settle();
    int unsigned guard;
    guard = 0;
    while ((rd_pend || wr_pend || rd_taken || wr_taken) && guard < 20) begin
      step(0);
      guard++;
    end
    repeat (Lat + 2) step(0);
    if (rd_pend || wr_pend) error("requests never taken");
    if (reads.size() != 0) error("reads outstanding after settling");
  endtask

  task automatic online_set(logic enable, int unsigned rate, int unsigned threshold);
    step(0);
    if (enable && !online.enable && scrub_on) scrub_model_start();
    online.enable = enable;
    online.scrub = scrub_on;
    online.rate = 16'(rate);
    online.steal_threshold = 8'(threshold);
    mode = enable ? MODE_ONLINE : MODE_FUNC;
  endtask

  task automatic online_stop();
    int unsigned guard;
    online_set(1'b0, online.rate, online.steal_threshold);
    guard = 0;
    while (online_busy && guard < 2000) begin
      step(0);
      guard++;
    end
    if (online_busy) error("online test never released the port");
  endtask

  // Wait until the engine's next first read is pending with the port idle.
  task automatic sync_first_read();
    int unsigned guard;
    guard = 0;
    while (!(probe_read1_pending && !rd_pend && !wr_pend) && guard < 5000) begin
      step(0);
      guard++;
    end
    if (guard >= 5000) error("engine never reached a first read");
  endtask

  task automatic check_clean(string what);
    if (online_err || online_err_valid)
      error($sformatf("%s: online error at %0d without a fault", what, online_err_addr));
  endtask

  // Every word read back through the functional port, and placed where the repair puts it
  task automatic read_back(string what);
    for (int a = 0; a < int'(Words); a++) begin
      step(0);
      new_read(a);
      drive();
      while (rd_pend && !rd_taken) step(0);
    end
    settle();
    for (int a = 0; a < int'(Words); a++) begin
      if (!in_cam(a) && (backdoor(a) != ref_mem[a]))
        error($sformatf("%s: word %0d holds %h, reference %h", what, a, backdoor(a), ref_mem[a]));
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    online.enable = 1'b0;
    rd_pend = 1'b0;
    wr_pend = 1'b0;
    rd_taken = 1'b0;
    wr_taken = 1'b0;
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (func_rsp.rd_ready || func_rsp.wr_ready) error("ready high in the first cycle after reset");
  endtask

  // Functional writes of every word, with the online test off
  task automatic fill_words();
    for (int a = 0; a < int'(Words); a++) begin
      step(0);
      new_write(a, rnd_data(), '1);
      drive();
      while (wr_pend && !wr_taken) step(0);
    end
    settle();
  endtask

  // Random traffic with the online test running
  task automatic traffic(int unsigned cycles, int unsigned load, int unsigned rate,
                         int unsigned threshold, string what);
    int unsigned passes_before;
    int unsigned reads_before;
    passes_before = passes_seen;
    reads_before = reads_checked;
    track_misr = 1'b1;
    misr_model = '0;
    misr_next_addr = 0;
    misr_done.delete();
    online_set(1'b1, rate, threshold);
    repeat (cycles) step(load);
    online_stop();
    settle();
    track_misr = 1'b0;
    check_clean(what);
    if (online_misr_exp != online_misr_obs) error($sformatf("%s: signatures differ", what));
    $display("%s: %s: %0d passes, %0d reads checked, %0d steal cycles", NAME, what,
             passes_seen - passes_before, reads_checked - reads_before, steal_cycles);
    if (passes_seen - passes_before < 2) error($sformatf("%s: fewer than two passes", what));
  endtask

  // WINDOW CASES
  // After the first read becomes pending, present accesses to the held word at an offset.
  // Kind 0: write, 1: read, 2: write and read together (1R1W), 3: write then read next cycle,
  // 4: read then write next cycle (1R1W).
  task automatic window_case(int unsigned offset, int unsigned kind);
    int unsigned addr;
    sync_first_read();
    repeat (offset) step(0);
    addr = int'(probe_addr);
    case (kind)
      0: new_write(addr, rnd_data(), pick_be());
      1: new_read(addr);
      2: begin
        new_write(addr, rnd_data(), pick_be());
        if (Dual) new_read(addr);
      end
      3: new_write(addr, rnd_data(), pick_be());
      default: new_read(addr);
    endcase
    drive();
    if (kind >= 3) begin
      step(0);
      if (kind == 3) begin
        if (Dual || !wr_pend) new_read(addr);
      end else if (Dual || !rd_pend) begin
        new_write(addr, rnd_data(), pick_be());
      end
      drive();
    end
    settle();
  endtask

  // ECC CASES
  task automatic flip_stored(int unsigned addr, int unsigned index);
    if (in_spare_row(addr)) u_spare.flip(addr % Mux, io_of(index));
    else u_main.flip(phys_row(addr) * Mux + addr % Mux, io_of(index));
    ref_mem[addr][index] = !ref_mem[addr][index];
  endtask

  // Passes of the online test over clean memory but for the word under test
  task automatic run_passes(int unsigned passes);
    int unsigned passes_before;
    int unsigned guard;
    passes_before = passes_seen;
    online_set(1'b1, 0, 0);
    guard = 0;
    while ((passes_seen - passes_before < passes) && guard < Words * 40 * passes) begin
      step(0);
      guard++;
    end
    online_stop();
    settle();
    if (passes_seen - passes_before < passes) error("online passes never completed");
  endtask

  task automatic ecc_cases();
    int unsigned addr;
    int unsigned index;
    int unsigned other;
    int unsigned ce_before;
    int unsigned ue_before;
    int unsigned events_before;
    logic [DataW-1:0] clean;

    step(0);
    inject_armed = 1'b0;
    fill_words();
    addr = rnd() % Words;
    while (in_cam(addr)) addr = (addr + 1) % Words;
    clean = ref_mem[addr];

    // A soft error in one stored bit: reported once by the first read, then corrected in
    // memory by the restore
    index = rnd() % DataW;
    flip_stored(addr, index);
    ce_before = online_ce;
    ue_before = online_ue;
    run_passes(2);
    if (online_ce != ce_before + 1 || online_ue != ue_before)
      error($sformatf(
            "soft error: %0d corrected and %0d uncorrectable online errors",
            online_ce - ce_before,
            online_ue - ue_before
            ));
    if (last_online_event.ue || int'(last_online_event.addr) != addr ||
        int'(last_online_event.lane) != index / LaneW ||
        last_online_event.syndrome != code_ref::column(
            index % LaneW
        ))
      error("soft error: wrong online event");
    if (backdoor(addr) != clean) error("soft error not corrected in memory by the restore");
    check_clean("soft error");

    // Two in one lane: uncorrectable on every pass, written back as read
    other = index / LaneW * LaneW + (index % LaneW + 1 + rnd() % (LaneW - 1)) % LaneW;
    flip_stored(addr, index);
    flip_stored(addr, other);
    ue_before = online_ue;
    run_passes(2);
    if (online_ue < ue_before + 2) error("two-bit error not reported on every pass");
    if (!last_online_event.ue || int'(last_online_event.addr) != addr ||
        int'(last_online_event.lane) != index / LaneW)
      error("two-bit error: wrong online event");
    clean[index] = !clean[index];
    clean[other] = !clean[other];
    if (backdoor(addr) != clean) error("two-bit error not written back as read");
    check_clean("two-bit error");

    // The functional read reports it, and a write of the word clears it
    events_before = func_events;
    step(0);
    new_read(addr);
    drive();
    settle();
    if (func_events != events_before + 1) error("two-bit error not reported by a functional read");
    step(0);
    new_write(addr, rnd_data(), '1);
    drive();
    settle();
  endtask

  // SCRUB CASES
  // A word that neither the word CAM nor a spare row serves, so a flip reaches its cells
  function automatic int unsigned plain_word(int unsigned addr);
    int unsigned a;
    a = addr % Words;
    while (in_cam(a) || in_spare_row(a)) a = (a + 1) % Words;
    return a;
  endfunction

  // One soft error: a bit in a random lane, now and then a second bit in that lane or another
  task automatic soft_error(int unsigned addr);
    int unsigned lane;
    int unsigned roll;
    lane = rnd() % Lanes;
    flip_stored(addr, lane * LaneW + rnd() % LaneW);
    roll = rnd() % 8;
    if (roll == 0) flip_stored(addr, lane * LaneW + (rnd() % LaneW));
    else if (roll == 1) flip_stored(addr, ((lane + 1) % Lanes) * LaneW + rnd() % LaneW);
  endtask

  task automatic scrub_check(string what);
    if (int'(scrub_writes) != m_writebacks || int'(scrub_demands) != m_demands ||
        int'(scrub_drops) != m_drops)
      error($sformatf(
            "%s: counts %0d/%0d/%0d, expected %0d/%0d/%0d write-backs/demands/drops",
            what,
            scrub_writes,
            scrub_demands,
            scrub_drops,
            m_writebacks,
            m_demands,
            m_drops
            ));
    if (online_err || online_err_valid || online_misr_exp != '0 || online_misr_obs != '0)
      error($sformatf("%s: signature or compare error state after scrubbing", what));
    if (sw.busy) error($sformatf("%s: word scrub never ended", what));
    if (passes_seen - passes_at_start != m_passes)
      error($sformatf("%s: %0d passes, expected %0d", what, passes_seen - passes_at_start, m_passes
            ));
  endtask

  task automatic scrub_stop(string what);
    online_stop();
    settle();
    scrub_check(what);
  endtask

  // Without traffic: every word scrub and every pass take their fixed time, with or without a
  // write-back, from the specification's pass time
  task automatic scrub_quiet_passes(int unsigned rate);
    int unsigned guard;
    int unsigned passes_before;
    for (int n = 0; n < int'(Words) / 6; n++) soft_error(plain_word(rnd()));
    passes_before = passes_seen;
    scrub_quiet   = 1'b1;
    online_set(1'b1, rate, 0);
    guard = 0;
    while ((passes_seen < passes_before + 3) && (guard < Words * (Lat + 3 + rate) * 4)) begin
      step(0);
      guard++;
    end
    if (passes_seen < passes_before + 3) error("scrub passes never completed");
    else if (pass_cycles[$] - pass_cycles[$-1] != longint'(Words * (Lat + 2 + rate)))
      error($sformatf(
            "scrub pass at rate %0d took %0d cycles, expected %0d",
            rate,
            pass_cycles[$] - pass_cycles[$-1],
            Words * (Lat + 2 + rate)
            ));
    scrub_quiet = 1'b0;
    scrub_stop($sformatf("quiet passes at rate %0d", rate));
    if (m_passes < 3) error("model saw fewer passes than the collar");
    if (m_writebacks == 0) error("quiet passes wrote nothing back");
  endtask

  // Accesses to the word about to be scrubbed, at an offset from its scrub read's first wanted
  // cycle. Kind 0: write of random lanes, 1: write of every lane, 2: read, 3: write and read.
  task automatic scrub_window_case(int unsigned offset, int unsigned kind);
    int unsigned addr;
    sync_first_read();
    addr = int'(probe_addr);
    if (!in_cam(addr) && !in_spare_row(addr)) begin
      flip_stored(addr, rnd() % LaneW);
      if (Lanes > 1) flip_stored(addr, (Lanes - 1) * LaneW + rnd() % LaneW);
    end
    repeat (offset) step(0);
    case (kind)
      0: new_write(addr, rnd_data(), pick_be());
      1: new_write(addr, rnd_data(), '1);
      2: new_read(addr);
      default: begin
        new_write(addr, rnd_data(), pick_be());
        if (Dual) new_read(addr);
      end
    endcase
    drive();
    settle();
  endtask

  // A whole-word shape with several lanes: one corrected and one uncorrectable lane stay as stored
  task automatic scrub_mixed_lanes();
    int unsigned addr;
    int unsigned writebacks;
    logic [DataW-1:0] stored;
    online_set(1'b1, 4, 255);
    sync_first_read();
    addr = int'(probe_addr);
    while (in_cam(
        addr
    ) || in_spare_row(
        addr
    )) begin
      step(0);
      sync_first_read();
      addr = int'(probe_addr);
    end
    flip_stored(addr, 1);
    flip_stored(addr, LaneW + 2);
    flip_stored(addr, LaneW + 5);
    stored = ref_mem[addr];
    writebacks = m_writebacks;
    repeat (Lat + 8) step(0);
    if (m_writebacks != writebacks) error("mixed-lane word written back");
    if (backdoor(addr) != stored) error("mixed-lane word not left as stored");
    scrub_stop("mixed lanes");
  endtask

  // Corrected functional reads fill the demand queue: a duplicate, the word being scrubbed and
  // drops at a full queue, then alternation with the patrol
  task automatic scrub_demand_case();
    int unsigned base;
    int unsigned targets[6];
    int unsigned inserts_before;
    int unsigned duplicates_before;
    int unsigned alternations_before;
    inserts_before = m_inserts;
    duplicates_before = m_duplicates;
    alternations_before = m_alternations;
    online_set(1'b1, 30, 255);
    sync_first_read();
    base = (int'(probe_addr) + Words / 2) % Words;
    for (int k = 0; k < 6; k++) begin
      targets[k] = plain_word(base + 3 * k);
      for (int j = 0; j < k; j++)
      if (targets[k] == targets[j]) targets[k] = plain_word(targets[k] + 1);
      flip_stored(targets[k], rnd() % LaneW);
    end
    // The word being scrubbed, read while its scrub runs
    sync_first_read();
    if (!in_cam(int'(probe_addr)) && !in_spare_row(int'(probe_addr)))
      flip_stored(int'(probe_addr), rnd() % LaneW);
    new_read(int'(probe_addr));
    drive();
    settle();
    for (int k = 0; k < 6; k++) begin
      step(0);
      new_read(targets[k]);
      drive();
      settle();
      if (k == 0) begin
        step(0);
        new_read(targets[0]);
        drive();
        settle();
      end
    end
    repeat (12 * (Lat + 32)) step(0);
    scrub_stop("demand queue");
    if (m_inserts == inserts_before || m_duplicates == duplicates_before || m_drops == 0 ||
        m_demands == 0 || m_alternations == alternations_before)
      error($sformatf(
            "demand case: %0d inserts, %0d duplicates, %0d drops, %0d demands, %0d alternations",
            m_inserts - inserts_before,
            m_duplicates - duplicates_before,
            m_drops,
            m_demands,
            m_alternations - alternations_before
            ));
    for (int k = 0; k < 4; k++) begin
      if (decode(backdoor(targets[k])).corrected)
        error($sformatf("demand word %0d still holds its soft error", targets[k]));
    end
  endtask

  // A stuck cell read in a loop: the word is queued again after each scrub and the patrol still
  // completes its passes at no less than half its pace
  task automatic scrub_stuck_loop();
    int unsigned addr;
    int unsigned passes_before;
    logic [IoW-1:0] value;
    addr  = plain_word(Words / 3);
    value = u_main.peek(phys_row(addr) * Mux + addr % Mux);
    u_main.stick(phys_row(addr) * Mux + addr % Mux, io_of(2), !value[io_of(2)]);
    stuck_bit = 2;
    stuck_value = !value[io_of(2)];
    stuck_addr = int'(addr);
    passes_before = passes_seen;
    online_set(1'b1, 0, 0);
    repeat (Words * (Lat + 2) * 2 * 2 + 40) begin
      step(0);
      if (!rd_pend) begin
        new_read(addr);
        drive();
      end
    end
    scrub_stop("stuck cell read in a loop");
    if (passes_seen < passes_before + 2)
      error($sformatf("stuck cell loop: %0d passes in four pass times", passes_seen - passes_before
            ));
    if (m_demands < 4) error("stuck cell loop: demand scrubs missing");
    stuck_addr = -1;
    u_main.clear_faults();
    if (REPAIR && (SpareCols > 0))
      for (int a = 0; a < int'(Words); a++) u_main.stick(phys_row(a) * Mux + a % Mux, SkipIo, 1'b0);
    ref_mem[addr] = backdoor(addr);
  endtask

  // Stop while a write-back waits for the port: the word ends, then the port is released
  task automatic scrub_stop_case();
    int unsigned seen;
    seen = 0;
    for (int n = 0; n < 24; n++) begin
      int unsigned guard;
      online_set(1'b1, 0, (n % 2 == 0) ? 255 : 3);
      guard = 0;
      while (!probe_wb_pending && guard < 4000) begin
        if (probe_read1_pending && !in_cam(
                int'(probe_addr)
            ) && !in_spare_row(
                int'(probe_addr)
            ) && (rnd() % 4 == 0))
          flip_stored(int'(probe_addr), rnd() % LaneW);
        step(90);
        guard++;
      end
      if (probe_wb_pending) seen++;
      online_set(1'b0, 0, 0);
      guard = 0;
      while (online_busy && guard < 600) begin
        step(90);
        guard++;
      end
      if (online_busy) error("stopped scrub kept the port");
      if (sw.busy) error("port released before the word scrub ended");
      repeat (20) begin
        step(90);
        if (probe_first) error("scrub read after the stop");
      end
      settle();
      scrub_check("stop with a write-back pending");
    end
    if (seen == 0) error("no stop with a write-back pending");
  endtask

  // Random traffic at the given load with soft errors arriving
  task automatic scrub_traffic(int unsigned cycles, int unsigned load, int unsigned rate,
                               int unsigned threshold, string what);
    int unsigned passes_before;
    int unsigned writebacks;
    passes_before = passes_seen;
    online_set(1'b1, rate, threshold);
    repeat (cycles) begin
      if (rnd() % 40 == 0) soft_error(plain_word(rnd()));
      step(load);
    end
    writebacks = m_writebacks;
    scrub_stop(what);
    $display("%s: scrub %s: %0d passes, %0d write-backs, %0d demands, %0d drops", NAME, what,
             passes_seen - passes_before, writebacks, m_demands, m_drops);
    if (passes_seen - passes_before < 1) error($sformatf("%s: no scrub pass", what));
  endtask

  task automatic scrub_cases();
    step(0);
    inject_armed = 1'b0;
    fill_words();
    scrub_on = 1'b1;

    scrub_quiet_passes(0);
    scrub_quiet_passes(3);
    read_back("after quiet scrub passes");

    for (int threshold = 0; threshold < 2; threshold++) begin
      online_set(1'b1, 6, threshold == 0 ? 0 : 255);
      for (int offset = 0; offset < int'(Lat) + 5; offset++) begin
        for (int kind = 0; kind < 4; kind++) scrub_window_case(offset, kind);
      end
      scrub_stop("scrub window cases");
    end
    read_back("after scrub window cases");

    if (SHAPE.whole_word && (Lanes > 1)) scrub_mixed_lanes();
    scrub_demand_case();
    read_back("after demand scrubs");
    scrub_stuck_loop();
    scrub_stop_case();
    scrub_traffic(CYCLES / 2, 90, 0, 0, "rate 0 threshold 0");
    scrub_traffic(CYCLES / 4, 90, 3, 2, "rate 3 threshold 2");
    read_back("after scrub traffic");

    $display(
        "%s: scrub writes by cycle after the read %0d/%0d/%0d/%0d/%0d/%0d+, late %0d, drops %0d, partial %0d, whole skipped %0d, reads %0d",
        NAME, cover_scrub_wr[0], cover_scrub_wr[1], cover_scrub_wr[2], cover_scrub_wr[3],
        cover_scrub_wr[4], cover_scrub_wr[5], cover_scrub_late, cover_scrub_drop,
        cover_scrub_partial, cover_scrub_whole_skip, cover_scrub_rd);
    if (Dual && cover_scrub_wr[0] == 0) error("no write in the scrub read's cycle");
    for (int k = 1; k <= int'(Lat) + 1; k++)
      if (cover_scrub_wr[k] == 0) error($sformatf("no write %0d cycles after the scrub read", k));
    if (cover_scrub_late == 0 || cover_scrub_drop == 0 || cover_scrub_rd == 0)
      error("scrub window cases left a late write, a drop or a read unseen");
    if (!SHAPE.whole_word && Lanes > 1 && cover_scrub_partial == 0)
      error("no write-back with a lane taken out");
    if (SHAPE.whole_word && cover_scrub_whole_skip == 0) error("no whole-word write-back skipped");

    scrub_on = 1'b0;
    fill_words();
  endtask

  // SEQUENCE
  initial begin
    int unsigned addr;
    int unsigned bit_index;
    logic [IoW-1:0] value;
    logic [31:0] disturbed;
    int unsigned seed;

    seed = SEED;
    if ($value$plusargs("seed=%d", seed)) seed = seed * 131 + SEED;
    $display("%s: seed %0d", NAME, seed);
    rng = seed * 32'h2545_F491 + 7;
    done = 1'b0;
    errors = 0;
    worst_wait = 0;
    cycle = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    mode = MODE_FUNC;
    func_en = 1'b0;
    repair_hold = 1'b0;
    online = '0;
    spare_row_valid = '0;
    spare_row_addr = '0;
    io_rd_shift = '0;
    io_wr_shift = '0;
    cam_valid = '0;
    cam_addr = '0;
    rd_pend = 1'b0;
    wr_pend = 1'b0;
    rd_taken = 1'b0;
    wr_taken = 1'b0;
    track_misr = 1'b0;
    stuck_addr = -1;
    scrub_on = 1'b0;
    scrub_quiet = 1'b0;
    sw = '{default: '0};
    m_prev_state = 0;
    m_inserts = 0;
    m_duplicates = 0;
    m_alternations = 0;
    m_passes = 0;
    for (int k = 0; k < 6; k++) cover_scrub_wr[k] = 0;
    cover_scrub_late = 0;
    cover_scrub_drop = 0;
    cover_scrub_partial = 0;
    cover_scrub_whole_skip = 0;
    cover_scrub_rd = 0;
    misr_model = '0;
    misr_next_addr = 0;
    func_req = '0;
    inject = '0;
    inject_armed = 1'b0;
    func_events = 0;
    online_ce = 0;
    online_ue = 0;
    injections_taken = 0;
    window_injections = 0;
    for (int p = 0; p < PH_COUNT; p++) begin
      cover_wr[p] = 0;
      cover_rd[p] = 0;
    end
    cover_rd_partial = 0;
    for (int k = 0; k < 4; k++) wait_hist[k] = 0;
    u_main.fill(SEED);
    u_spare.fill(SEED + 1);

    // Repair state: spare row 0, one skipped IO, CAM entry 0
    repaired_row = phys_row(Words / 2 + 3);
    cam_word = 9;
    if (REPAIR) begin
      if (SpareRows > 0) begin
        spare_row_valid[0] = 1'b1;
        spare_row_addr[0]  = MAX_ROW_W'(repaired_row);
      end
      if (SpareCols > 0) begin
        for (int i = 0; i < int'(DataW); i++) io_rd_shift[i] = ShiftW'(i >= SkipIo ? 1 : 0);
        for (int p = 0; p < int'(IoW); p++) io_wr_shift[p] = ShiftW'(p > SkipIo ? 1 : 0);
      end
      if (SpareWords > 0) begin
        cam_valid[0] = 1'b1;
        cam_addr[0]  = MAX_WORD_ADDR_W'(cam_word);
      end
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    func_en = 1'b1;

    // Faults that the repair hides: the replaced row, the skipped IO and the CAM word
    if (REPAIR) begin
      for (int c = 0; c < int'(Mux); c++) begin
        if (SpareRows > 0) u_main.stick(repaired_row * Mux + c, 0, 1'b1);
      end
      for (int a = 0; a < int'(Words); a++) begin
        if (SpareCols > 0) u_main.stick(phys_row(a) * Mux + a % Mux, SkipIo, 1'b0);
      end
      if (SpareWords > 0) u_main.stick(phys_row(cam_word) * Mux + cam_word % Mux, 1, 1'b1);
    end

    fill_words();
    read_back("fill");

    // Random traffic at 90% with the online test at its highest rate, then a slower setting
    traffic(CYCLES, 90, 0, 0, "rate 0 threshold 0");
    read_back("after rate 0");
    traffic(CYCLES / 4, 90, 3, 2, "rate 3 threshold 2");
    traffic(CYCLES / 4, 60, 0, 6, "rate 0 threshold 6 at 60%");
    read_back("after mixed rates");

    // Every cycle of the window, with stealing and with idle slots only
    for (int threshold = 0; threshold < 2; threshold++) begin
      online_set(1'b1, 6, threshold == 0 ? 0 : 255);
      for (int offset = 0; offset < int'(Lat) + 7; offset++) begin
        for (int kind = 0; kind < 5; kind++) window_case(offset, kind);
      end
      online_stop();
      settle();
    end
    check_clean("window cases");
    read_back("after window cases");
    begin
      string line;
      line = "";
      for (int p = 0; p < PH_COUNT; p++)
      line = {line, $sformatf(" %s %0d/%0d", phase_e'(p), cover_wr[p], cover_rd[p])};
      $display("%s: held-word writes/reads by window phase:%s, partial reads %0d", NAME, line,
               cover_rd_partial);
    end
    if (cover_wr[PH_FETCH] == 0 || cover_rd[PH_FETCH] == 0) error("no access in the read flight");
    if (cover_wr[PH_INVERT_WAIT] + cover_wr[PH_SECOND_WAIT] + cover_wr[PH_RESTORE_WAIT] == 0)
      error("no write merged after the save register filled");
    if ((Dual || Lat > 1) && cover_rd_partial == 0) error("no read of a partly written held word");
    if (Dual) begin
      if (cover_wr[PH_FIRST] == 0) error("no write in the first-read cycle");
      if (cover_wr[PH_SECOND] == 0) error("no write in the second-read cycle");
      if (cover_rd[PH_INVERT] == 0) error("no read in the inverse-write cycle");
      if (cover_rd[PH_RESTORE] == 0) error("no read in the restore cycle");
    end

    // 1R1W order under steals: write then read, read then write, and together, one word
    if (Dual) begin
      online_set(1'b1, 0, 0);
      for (int n = 0; n < 300; n++) begin
        addr = int'(probe_addr);
        step(0);
        case (n % 3)
          0: begin
            if (!wr_pend) new_write(addr, rnd_data(), pick_be());
            drive();
            step(0);
            if (!rd_pend) new_read(addr);
          end
          1: begin
            if (!rd_pend) new_read(addr);
            drive();
            step(0);
            if (!wr_pend) new_write(addr, rnd_data(), pick_be());
          end
          default: begin
            if (!rd_pend && !wr_pend) begin
              new_read(addr);
              new_write(addr, rnd_data(), pick_be());
            end
          end
        endcase
        drive();
        repeat (rnd() % 3) step(0);
      end
      online_stop();
      settle();
      check_clean("1R1W order");
    end

    // 1R1W order after the last steal of a stopped engine: a write stolen by the restore, then a
    // read of the same word in the first cycle after the walk has ended
    if (Dual) begin
      int unsigned hits;
      hits = 0;
      for (int n = 0; n < 12; n++) begin
        int unsigned guard;
        online_set(1'b1, 0, 0);
        guard = 0;
        while (!(probe_held && (probe_state == 5)) && guard < 2000) begin
          step(0);
          guard++;
        end
        online_set(1'b0, 0, 0);
        guard = 0;
        while ((probe_state != 6) && guard < 20) begin
          step(0);
          guard++;
        end
        addr = int'(probe_addr);
        if ((probe_state == 6) && !probe_steal) begin
          new_write((addr + 1) % Words, rnd_data(), pick_be());
          drive();
          step(0);
        end
        if ((probe_state == 6) && probe_steal) begin
          hits++;
          new_write(addr, rnd_data(), pick_be());
          drive();
          step(0);
          new_read(addr);
          drive();
        end
        settle();
      end
      if (hits == 0) error("no write stolen by a final restore");
      check_clean("order after the last steal");
    end

    // Stop in the middle of a window: the held word finishes, then the port is released
    for (int n = 0; n < 40; n++) begin
      int unsigned guard;
      online_set(1'b1, 0, n % 2 == 0 ? 0 : 255);
      guard = 0;
      while (!(probe_held && (probe_state == 3 + (n % 4))) && guard < 4000) begin
        step(90);
        guard++;
      end
      if (!probe_held) error("no window to stop in");
      online_set(1'b0, 0, 0);
      guard = 0;
      while (online_busy && guard < 100) begin
        step(90);
        guard++;
      end
      if (online_busy || probe_held) error("stopped engine kept the word");
      repeat (20) begin
        step(90);
        if (probe_first) error("first read after the stop");
      end
      settle();
    end
    // Stop early in the last word's window, so its check leaves the pipeline after the walk has
    // ended: the pass that the stop completes keeps its signature
    for (int n = 0; n < 2; n++) begin
      int unsigned guard;
      int unsigned passes_before;
      passes_before = passes_seen;
      track_misr = 1'b1;
      misr_model = '0;
      misr_next_addr = 0;
      misr_done.delete();
      online_set(1'b1, 0, 0);
      guard = 0;
      while (!(probe_held && (int'(probe_addr) == Words - 1) && (probe_state == 3 + n)) &&
             guard < Words * 40) begin
        step(0);
        guard++;
      end
      online_stop();
      settle();
      track_misr = 1'b0;
      if (passes_seen != passes_before + 1) error("stop in the last word lost its pass");
      if (misr_done.size() != 0) error("pass signature never reported");
    end
    read_back("after stops");
    check_clean("stops");

    // ECC: first reads that find a soft error or a two-bit error
    if (Ecc) ecc_cases();

    // ECC: scrub mode
    if (Ecc) scrub_cases();

    // Full read-back and physical placement after everything above
    if (u_main.errors + u_spare.errors != 0) error("macro model errors");

    // Signature mismatch with no word error: the observed signature is disturbed mid-pass
    online_set(1'b1, 0, 0);
    repeat (Words * 3) step(0);
    step(0);
    disturbed = ~u_port.u_transparent.acc_obs_q;
    force u_port.u_transparent.acc_obs_q = disturbed;
    step(0);
    release u_port.u_transparent.acc_obs_q;
    begin
      int unsigned guard;
      guard = 0;
      while (!online_err_valid && guard < Words * 24) begin
        step(0);
        guard++;
      end
    end
    if (!online_err || !online_err_valid || (int'(online_err_addr) != Words))
      error($sformatf(
            "signature mismatch: error %0d valid %0d address %0d",
            online_err,
            online_err_valid,
            online_err_addr
            ));
    if (online_misr_exp == online_misr_obs) error("disturbed pass shows equal signatures");
    online_stop();
    settle();
    if (!online_err) error("error flag cleared by the stop");

    // Stuck cell: found at its word, flagged as the first error; the restart clears the flag
    online_set(1'b1, 0, 0);
    step(0);
    check_clean("restart");
    addr = Words - 5;
    while (in_spare_row(addr) || in_cam(addr)) addr--;
    bit_index = rnd() % DataW;
    value = u_main.peek(phys_row(addr) * Mux + addr % Mux);
    u_main.stick(phys_row(addr) * Mux + addr % Mux, io_of(bit_index), value[io_of(bit_index)]);
    repeat (Words * 24) step(0);
    if (!online_err_valid || (int'(online_err_addr) != addr))
      error($sformatf(
            "stuck cell at %0d bit %0d: error valid %0d address %0d",
            addr,
            bit_index,
            online_err_valid,
            online_err_addr
            ));
    if (online_misr_exp == online_misr_obs) error("faulty pass shows equal signatures");
    online_stop();
    settle();
    $display("%s: stuck cell at word %0d bit %0d reported at %0d", NAME, addr, bit_index,
             online_err_addr);

    // Reset in the middle of traffic and a window, then an access in the first cycle after it
    u_main.clear_faults();
    if (REPAIR) begin
      if (SpareCols > 0)
        for (int a = 0; a < int'(Words); a++)
        u_main.stick(phys_row(a) * Mux + a % Mux, SkipIo, 1'b0);
    end
    online_set(1'b1, 0, 0);
    repeat (Words) step(90);
    do_reset();
    online_set(1'b0, 0, 0);
    step(0);
    new_write(0, rnd_data(), '1);
    drive();
    settle();
    fill_words();
    traffic(CYCLES / 8, 90, 0, 0, "after reset");
    read_back("final");

    $display(
        "%s: worst wait %0d, waits 0/1/2/3+ %0d/%0d/%0d/%0d, %0d word tests, %0d reads, %0d writes",
        NAME, worst_wait, wait_hist[0], wait_hist[1], wait_hist[2], wait_hist[3], word_tests,
        reads_checked, writes_taken);
    if (Ecc) begin
      $display(
          "%s: %0d injections, %0d into the held word, %0d functional and %0d/%0d online ECC errors",
          NAME, injections_taken, window_injections, func_events, online_ce, online_ue);
      if (injections_taken == 0 || window_injections == 0 || func_events == 0 || online_ce == 0 ||
          online_ue == 0)
        error("random traffic left an ECC case unseen");
    end
    $display("%s: %0d window writes and %0d window reads of the held word, %0d errors", NAME,
             window_writes, window_reads, errors);
    done = 1'b1;
  end

endmodule
