// Repair chain and fuse controller bench: controller, one repair register per collar, links, fuse model.
`timescale 1ns / 1ps
module tb_amb_repair
  import amb_pkg::*;
#(
    parameter int unsigned BUILD = 0
);

  localparam amb_cfg_t CFG = amb_build(BUILD);
  localparam int N = int'(CFG.num_collars);
  localparam int LS = int'(CFG.link_stages);
  localparam int LOAD_BUDGET = 4096;
  localparam int BLANK_BUDGET = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("ERROR build %0d cycle %0d: %s", BUILD, cycle, what);
  endtask

  // CONTROLLER
  logic cmd_apply = 1'b0, cmd_program = 1'b0, cmd_load = 1'b0;
  logic busy, load_done, fuse_programmed, evt_fuse_err;
  logic fuse_verify_valid;
  logic [FUSE_ADDR_W-1:0] fuse_verify_addr;
  amb_fuse_state_e fuse_state;
  amb_fuse_err_e fuse_err;
  logic [FUSE_ENTRY_W-1:0] fuse_records;
  logic [31:0] load_cycles;
  logic chain_shift, chain_in, chain_out_valid, chain_out, chain_capture, chain_apply;
  logic fuse_req_valid, fuse_req_ready, fuse_req_write, fuse_rsp_valid;
  logic [FUSE_ADDR_W-1:0] fuse_req_addr;
  logic [31:0] fuse_req_wdata, fuse_rsp_rdata, model_wdata;

  amb_repair_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_apply      (cmd_apply),
      .cmd_program    (cmd_program),
      .cmd_load       (cmd_load),
      .busy           (busy),
      .load_done      (load_done),
      .fuse_state     (fuse_state),
      .fuse_err       (fuse_err),
      .fuse_records   (fuse_records),
      .fuse_programmed(fuse_programmed),
      .load_cycles    (load_cycles),
      .evt_fuse_err   (evt_fuse_err),
      .fuse_verify_valid(fuse_verify_valid),
      .fuse_verify_addr(fuse_verify_addr),
      .chain_shift    (chain_shift),
      .chain_in       (chain_in),
      .chain_out_valid(chain_out_valid),
      .chain_out      (chain_out),
      .chain_capture  (chain_capture),
      .chain_apply    (chain_apply),
      .fuse_req_valid (fuse_req_valid),
      .fuse_req_ready (fuse_req_ready),
      .fuse_req_write (fuse_req_write),
      .fuse_req_addr  (fuse_req_addr),
      .fuse_req_wdata (fuse_req_wdata),
      .fuse_rsp_valid (fuse_rsp_valid),
      .fuse_rsp_rdata (fuse_rsp_rdata)
  );

  // FUSE FAULTS
  // A programmed word keeps the bits of fault_clear at 0 (fuses that fail to program) and comes up
  // with the bits of fault_set, whatever the controller writes.
  logic [31:0] fault_clear[FUSE_WORDS];
  logic [31:0] fault_set[FUSE_WORDS];

  assign model_wdata = fuse_req_write ?
      ((fuse_req_wdata & ~fault_clear[fuse_req_addr]) | fault_set[fuse_req_addr]) : fuse_req_wdata;

  task automatic clear_faults();
    for (int w = 0; w < FUSE_WORDS; w++) begin
      fault_clear[w] = '0;
      fault_set[w] = '0;
    end
  endtask

  amb_fuse_model u_fuse (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(fuse_req_valid),
      .req_ready(fuse_req_ready),
      .req_write(fuse_req_write),
      .req_addr (fuse_req_addr),
      .req_wdata(model_wdata),
      .rsp_valid(fuse_rsp_valid),
      .rsp_rdata(fuse_rsp_rdata)
  );

  // LINKS AND CHAIN ROUTING
  // Hub side: collar 0 takes the controller's bits, collar k those of collar k-1.
  logic [N-1:0] hub_shift, hub_in, hub_out_valid, hub_out;
  logic [N-1:0] col_shift, col_in, col_out_valid, col_out;
  logic [N-1:0] col_capture, col_apply;
  logic bench_apply = 1'b0;  // extra apply to read back the chain after programming
  logic [N-1:0][LS-1:0] cmd_shift_q, cmd_in_q, cmd_cap_q, cmd_app_q, rsp_valid_q, rsp_bit_q;

  for (genvar k = 0; k < N; k++) begin : g_link
    if (k == 0) begin : g_first
      assign hub_shift[k] = chain_shift;
      assign hub_in[k] = chain_in;
    end else begin : g_next
      assign hub_shift[k] = hub_out_valid[k-1];
      assign hub_in[k] = hub_out[k-1];
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_shift_q[k] <= '0;
        cmd_in_q[k] <= '0;
        cmd_cap_q[k] <= '0;
        cmd_app_q[k] <= '0;
        rsp_valid_q[k] <= '0;
        rsp_bit_q[k] <= '0;
      end else begin
        cmd_shift_q[k] <= {cmd_shift_q[k], hub_shift[k]};
        cmd_in_q[k] <= {cmd_in_q[k], hub_in[k]};
        cmd_cap_q[k] <= {cmd_cap_q[k], chain_capture};
        cmd_app_q[k] <= {cmd_app_q[k], chain_apply || bench_apply};
        rsp_valid_q[k] <= {rsp_valid_q[k], col_out_valid[k]};
        rsp_bit_q[k] <= {rsp_bit_q[k], col_out[k]};
      end
    end
    assign col_shift[k] = cmd_shift_q[k][LS-1];
    assign col_in[k] = cmd_in_q[k][LS-1];
    assign col_capture[k] = cmd_cap_q[k][LS-1];
    assign col_apply[k] = cmd_app_q[k][LS-1];
    assign hub_out_valid[k] = rsp_valid_q[k][LS-1];
    assign hub_out[k] = rsp_bit_q[k][LS-1];
  end

  assign chain_out_valid = hub_out_valid[N-1];
  assign chain_out = hub_out[N-1];

  // COLLARS
  amb_repair_t active[N];
  logic [N-1:0] applying;
  logic [N-1:0] res_sel;
  amb_repair_t result[N];
  logic check_go = 1'b0;
  logic [N-1:0] check_done;
  int check_errors[N];
  amb_repair_t expected[N];

  for (genvar k = 0; k < N; k++) begin : g_collar
    localparam amb_shape_t SHAPE = CFG.shape[k];
    localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1;
    localparam int unsigned CamEntries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1;
    localparam int unsigned DataW = int'(SHAPE.data_bits);
    localparam int unsigned IoW = shape_io_w(SHAPE);
    localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1;

    logic [RowSlots-1:0] spare_row_valid;
    logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr;
    logic [DataW-1:0][ShiftW-1:0] io_rd_shift;
    logic [IoW-1:0][ShiftW-1:0] io_wr_shift;
    logic [CamEntries-1:0] cam_valid;
    logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr;

    amb_repair_reg #(
        .SHAPE(SHAPE)
    ) u_reg (
        .clk            (clk),
        .rst_n          (rst_n),
        .chain_shift    (col_shift[k]),
        .chain_in       (col_in[k]),
        .chain_out_valid(col_out_valid[k]),
        .chain_out      (col_out[k]),
        .chain_capture  (col_capture[k]),
        .capture_result (res_sel[k]),
        .result         (result[k]),
        .chain_apply    (col_apply[k]),
        .active         (active[k]),
        .applying       (applying[k]),
        .spare_row_valid(spare_row_valid),
        .spare_row_addr (spare_row_addr),
        .io_rd_shift    (io_rd_shift),
        .io_wr_shift    (io_wr_shift),
        .cam_valid      (cam_valid),
        .cam_addr       (cam_addr)
    );

    tb_repair_steer_check #(
        .SHAPE (SHAPE),
        .COLLAR(k)
    ) u_check (
        .clk            (clk),
        .rst_n          (rst_n),
        .go             (check_go),
        .done           (check_done[k]),
        .errors         (check_errors[k]),
        .expected       (expected[k]),
        .spare_row_valid(spare_row_valid),
        .spare_row_addr (spare_row_addr),
        .io_rd_shift    (io_rd_shift),
        .io_wr_shift    (io_wr_shift),
        .cam_valid      (cam_valid),
        .cam_addr       (cam_addr)
    );

    // Functional ready is held low in the apply cycle and the two after it.
    logic [2:0] apply_hist;
    always_ff @(posedge clk) apply_hist <= {apply_hist[1:0], col_apply[k] && rst_n};
    always @(negedge clk) begin
      if (rst_n && applying[k] !== (col_apply[k] || apply_hist[0] || apply_hist[1]))
        fail($sformatf("collar %0d applying %b", k, applying[k]));
    end
  end

  // INDEPENDENT IMAGE ENCODER
  // Entries in stream order: collar N-1 first, then its rows, columns and words.
  int ent_collar[$];
  int ent_kind[$];  // 0 row, 1 column, 2 word
  int ent_slot[$];
  int ent_width[$];
  int num_entries;

  function automatic int ceil_log2(input int value);
    int w;
    w = 0;
    while ((1 << w) < value) w++;
    return w;
  endfunction

  function automatic void build_entries();
    for (int c = N - 1; c >= 0; c--) begin
      amb_shape_t s;
      s = CFG.shape[c];
      for (int k = 0; k < int'(s.spare_rows); k++) begin
        ent_collar.push_back(c);
        ent_kind.push_back(0);
        ent_slot.push_back(k);
        ent_width.push_back(ceil_log2(int'(s.words) / int'(s.mux)));
      end
      for (int k = 0; k < int'(s.spare_cols); k++) begin
        ent_collar.push_back(c);
        ent_kind.push_back(1);
        ent_slot.push_back(k);
        ent_width.push_back(ceil_log2(int'(s.data_bits) + int'(s.spare_cols)));
      end
      for (int k = 0; k < int'(s.spare_words); k++) begin
        ent_collar.push_back(c);
        ent_kind.push_back(2);
        ent_slot.push_back(k);
        ent_width.push_back(ceil_log2(int'(s.words)));
      end
    end
    num_entries = ent_collar.size();
  endfunction

  function automatic bit entry_valid(input amb_repair_t st[N], input int e, output int value);
    amb_repair_t s;
    s = st[ent_collar[e]];
    case (ent_kind[e])
      0: begin
        value = int'(s.row[ent_slot[e]]);
        return s.row_valid[ent_slot[e]];
      end
      1: begin
        value = int'(s.col[ent_slot[e]]);
        return s.col_valid[ent_slot[e]];
      end
      default: begin
        value = int'(s.word[ent_slot[e]]);
        return s.word_valid[ent_slot[e]];
      end
    endcase
  endfunction

  // Plain byte-wise CRC-32, reflected, bytes least significant first
  function automatic logic [31:0] crc32_words(input logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= 32'(words[w][8*b+:8]);
        for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void encode(input amb_repair_t st[N], output logic [31:0] image[$]);
    image = {};
    image.push_back('0);
    for (int e = 0; e < num_entries; e++) begin
      int value;
      if (entry_valid(st, e, value)) image.push_back((32'(e) << 16) | 32'(value));
    end
    image[0] = {16'h4D42, 16'(image.size() - 1)};
    image.push_back(crc32_words(image));
  endfunction

  function automatic void reseal(inout logic [31:0] image[$]);
    logic [31:0] body[$];
    body = image[0:image.size()-2];
    image[image.size()-1] = crc32_words(body);
  endfunction

  task automatic burn_image(input logic [31:0] image[$]);
    u_fuse.blank();
    foreach (image[w]) u_fuse.burn(w, image[w]);
  endtask

  // RANDOM REPAIR STATES
  // Rows and words distinct and in range; columns ascending from entry 0, valid entries first.
  function automatic amb_repair_t random_state(input int c, input int percent);
    amb_repair_t s;
    amb_shape_t sh;
    int rows, io_w, used;
    int picks[$];
    s = '0;
    sh = CFG.shape[c];
    rows = int'(sh.words) / int'(sh.mux);
    io_w = int'(sh.data_bits) + int'(sh.spare_cols);
    for (int k = 0; k < int'(sh.spare_rows); k++) begin
      if ($urandom_range(99) < percent) begin
        int r;
        do r = $urandom_range(rows - 1); while (r inside {picks});
        picks.push_back(r);
        s.row_valid[k] = 1'b1;
        s.row[k] = 16'(r);
      end
    end
    picks = {};
    used = 0;
    for (int k = 0; k < int'(sh.spare_cols); k++) if ($urandom_range(99) < percent) used++;
    for (int k = 0; k < used; k++) begin
      int io;
      do io = $urandom_range(io_w - 1); while (io inside {picks});
      picks.push_back(io);
    end
    picks.sort();
    for (int k = 0; k < used; k++) begin
      s.col_valid[k] = 1'b1;
      s.col[k] = 8'(picks[k]);
    end
    picks = {};
    for (int k = 0; k < int'(sh.spare_words); k++) begin
      if ($urandom_range(99) < percent) begin
        int a;
        do a = $urandom_range(int'(sh.words) - 1); while (a inside {picks});
        picks.push_back(a);
        s.word_valid[k] = 1'b1;
        s.word[k] = 16'(a);
      end
    end
    return s;
  endfunction

  // FUSE PORT MONITOR
  // Only programming writes. It reads every word before writing it, reads each written word back
  // as its next request, and writes the header last.
  bit mon_program = 0;
  bit mon_read[FUSE_WORDS];
  bit mon_written[FUSE_WORDS];
  bit mon_verified[FUSE_WORDS];
  bit mon_header = 0;
  int mon_pending = -1;  // word written and not yet read back
  int mon_last_write = -1;

  task automatic mon_start();
    for (int w = 0; w < FUSE_WORDS; w++) begin
      mon_read[w] = 0;
      mon_written[w] = 0;
      mon_verified[w] = 0;
    end
    mon_header = 0;
    mon_pending = -1;
    mon_last_write = -1;
    mon_program = 1;
  endtask

  always @(posedge clk) begin
    if (rst_n && fuse_req_valid && fuse_req_ready) begin
      int a;
      a = int'(fuse_req_addr);
      if (mon_pending >= 0 && (fuse_req_write || a != mon_pending))
        fail($sformatf("fuse word %0d not read back right after its write", mon_pending));
      mon_pending = fuse_req_write ? a : -1;
      if (fuse_req_write) mon_last_write = a;
      if (fuse_req_write) begin
        if (!mon_program) fail($sformatf("fuse write to word %0d outside programming", a));
        else if (!mon_read[a]) fail($sformatf("fuse word %0d written without a blank check", a));
        else if (mon_header) fail($sformatf("fuse word %0d written after the header", a));
        else if (a == 0) begin
          for (int w = 1; w < FUSE_WORDS; w++)
            if (mon_written[w] && !mon_verified[w]) fail($sformatf("header before word %0d read back", w));
          mon_header = 1;
        end
        mon_written[a] = 1;
      end else begin
        if (!mon_written[a]) mon_read[a] = 1;
        else mon_verified[a] = 1;
      end
    end
  end

  // SEQUENCING HELPERS
  int pulses_err = 0;
  always @(posedge clk) if (rst_n && evt_fuse_err) pulses_err++;

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Cycles from the reset release (or the command) until load_done is seen high
  task automatic wait_load(output int cycles);
    cycles = 0;
    while (1) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles == 1 && (load_done || !busy || fuse_state != FUSE_LOADING))
        fail("load not shown as running");
      if (load_done && !busy) break;
      if (cycles > 200000) begin
        fail("load never ended");
        break;
      end
    end
    settle();
  endtask

  // The apply reaches the collars over the link stages, and the events are registered.
  task automatic settle();
    repeat (LS + 2) @(posedge clk);
    #1;
  endtask

  task automatic wait_idle(output int cycles);
    cycles = 0;
    while (1) begin
      @(posedge clk);
      #1;
      cycles++;
      if (!busy) break;
      if (cycles > 400000) begin
        fail("operation never ended");
        break;
      end
    end
    settle();
  endtask

  task automatic command(input int which);
    @(negedge clk);
    if (busy) fail("command while busy");
    case (which)
      0: cmd_apply = 1'b1;
      1: cmd_program = 1'b1;
      default: cmd_load = 1'b1;
    endcase
    @(negedge clk);
    {cmd_apply, cmd_program, cmd_load} = '0;
  endtask

  task automatic check_states(input string where);
    for (int c = 0; c < N; c++) begin
      if (active[c] !== expected[c])
        fail($sformatf("%s: collar %0d active %h, expected %h", where, c, active[c], expected[c]));
    end
  endtask

  task automatic check_steering(input string where);
    int prior;
    prior = 0;
    for (int c = 0; c < N; c++) prior += check_errors[c];
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_go = 1'b1;
    @(negedge clk);
    check_go = 1'b0;
    wait (&check_done);
    for (int c = 0; c < N; c++) prior -= check_errors[c];
    if (prior != 0) fail($sformatf("%s: %0d steering errors", where, -prior));
  endtask

  task automatic clear_expected();
    for (int c = 0; c < N; c++) expected[c] = '0;
  endtask

  // TESTS
  int tests_run = 0;
  int max_load_all = 0;
  int program_cycles_all = 0;
  int last_program_cycles = 100;

  task automatic t_blank();
    int cycles;
    u_fuse.blank();
    do_reset(3);
    wait_load(cycles);
    clear_expected();
    if (cycles > BLANK_BUDGET) fail($sformatf("blank load took %0d cycles", cycles));
    if (fuse_state != FUSE_BLANK || fuse_err != FUSE_ERR_NONE) fail("blank load state");
    check_states("blank load");
    $display("INFO build %0d blank load %0d cycles (load_cycles %0d)", BUILD, cycles, load_cycles);
    tests_run++;
  endtask

  task automatic t_load(input int percent, input string name);
    logic [31:0] image[$];
    int cycles;
    amb_repair_t st[N];
    for (int c = 0; c < N; c++) st[c] = random_state(c, percent);
    encode(st, image);
    burn_image(image);
    do_reset(2 + $urandom_range(3));
    wait_load(cycles);
    expected = st;
    if (fuse_state != FUSE_APPLIED || fuse_err != FUSE_ERR_NONE)
      fail($sformatf("%s: state %s err %s", name, fuse_state.name(), fuse_err.name()));
    if (int'(fuse_records) != image.size() - 2) fail($sformatf("%s: records %0d", name, fuse_records));
    if (cycles > LOAD_BUDGET) fail($sformatf("%s: load took %0d cycles", name, cycles));
    if (int'(load_cycles) > cycles) fail($sformatf("%s: load_cycles %0d above %0d", name, load_cycles, cycles));
    check_states(name);
    if (percent == 100 && cycles > max_load_all) max_load_all = cycles;
    if (percent == 100)
      $display("INFO build %0d load with every spare used: %0d records, %0d cycles", BUILD,
               image.size() - 2, cycles);
    tests_run++;
  endtask

  // A corrupt image applies nothing: the active state stays as the previous load left it.
  task automatic t_corrupt(input int kind, input bit by_command);
    logic [31:0] image[$];
    int cycles;
    int errs_before;
    amb_fuse_err_e want;
    amb_repair_t st[N];
    string name;
    int pick;
    logic [31:0] word;
    for (int c = 0; c < N; c++) st[c] = random_state(c, 100);
    encode(st, image);
    want = FUSE_ERR_NONE;
    case (kind)
      0: begin
        name = "crc bit flip";
        pick = $urandom_range(31);
        word = image[image.size()-1];
        word[pick] = ~word[pick];
        image[image.size()-1] = word;
        want = FUSE_ERR_CRC;
      end
      1: begin
        name = "record bit flip";
        if (image.size() > 2) begin
          word = image[1];
          pick = int'(word[25:16]);
          pick = ent_width[pick];
          pick = $urandom_range(pick - 1);
          word[pick] = ~word[pick];
          image[1] = word;
        end else begin
          image[0] = image[0] ^ 32'h1;
        end
        want = image.size() > 2 ? FUSE_ERR_CRC : FUSE_ERR_COUNT;
      end
      2: begin
        name = "count above the entries";
        image[0] = {16'h4D42, 16'(num_entries + 1)};
        reseal(image);
        want = FUSE_ERR_COUNT;
      end
      3: begin
        name = "count above the array";
        image[0] = {16'h4D42, 16'd1023};
        reseal(image);
        want = FUSE_ERR_COUNT;
      end
      4: begin
        name = "out-of-order record";
        if (image.size() > 3) begin
          logic [31:0] w;
          w = image[1];
          image[1] = image[2];
          image[2] = w;
          reseal(image);
          want = FUSE_ERR_ORDER;
        end
      end
      5: begin
        name = "reserved bit in record";
        if (image.size() > 2) begin
          pick = 26 + $urandom_range(5);
          word = image[image.size()-2];
          word[pick] = 1'b1;
          image[image.size()-2] = word;
          reseal(image);
          want = FUSE_ERR_RECORD;
        end
      end
      6: begin
        name = "entry past the chain";
        if (image.size() > 2) begin
          word = image[image.size()-2];
          word[25:16] = 10'(num_entries);
          image[image.size()-2] = word;
          reseal(image);
          want = FUSE_ERR_RECORD;
        end
      end
      7: begin
        name = "value too wide";
        for (int w = 1; w < image.size() - 1; w++) begin
          int e;
          word = image[w];
          e = int'(word[25:16]);
          if (ent_width[e] < 16) begin
            pick = ent_width[e];
            word[pick] = 1'b1;
            image[w] = word;
            reseal(image);
            want = FUSE_ERR_RECORD;
            break;
          end
        end
      end
      8: begin
        name = "bad magic";
        pick = 16 + $urandom_range(15);
        word = image[0];
        word[pick] = ~word[pick];
        image[0] = word;
        reseal(image);
        want = FUSE_ERR_HEADER;
      end
      default: begin
        name = "duplicate entry";
        if (image.size() > 3) begin
          image[2] = image[1];
          reseal(image);
          want = FUSE_ERR_ORDER;
        end
      end
    endcase
    if (want == FUSE_ERR_NONE) begin
      $display("INFO build %0d corrupt case '%s' does not apply", BUILD, name);
      return;
    end
    burn_image(image);
    errs_before = pulses_err;
    if (by_command) begin
      command(2);
      wait_load(cycles);
    end else begin
      do_reset(2);
      clear_expected();
      wait_load(cycles);
    end
    if (fuse_state != FUSE_CORRUPT || fuse_err != want)
      fail($sformatf("corrupt '%s': state %s err %s, expected %s", name, fuse_state.name(),
                     fuse_err.name(), want.name()));
    if (pulses_err != errs_before + 1) fail($sformatf("corrupt '%s': %0d error events", name,
                                                      pulses_err - errs_before));
    if (cycles > LOAD_BUDGET) fail($sformatf("corrupt '%s': load took %0d cycles", name, cycles));
    check_states($sformatf("corrupt '%s'%s", name, by_command ? " by FUSE_LOAD" : ""));
    tests_run++;
  endtask

  task automatic t_reset_mid_load();
    logic [31:0] image[$];
    int cycles;
    int cut;
    amb_repair_t st[N];
    for (int c = 0; c < N; c++) st[c] = random_state(c, 80);
    encode(st, image);
    burn_image(image);
    do_reset(2);
    wait_load(cycles);
    expected = st;
    check_states("before mid-load reset");
    for (int t = 0; t < 3; t++) begin
      cut = $urandom_range(1, cycles - 1);
      command(2);
      repeat (cut) @(posedge clk);
      do_reset(1 + $urandom_range(2));
      #1;
      clear_expected();
      check_states("right after mid-load reset");
      wait_load(cycles);
      expected = st;
      if (fuse_state != FUSE_APPLIED) fail("reload after mid-load reset not applied");
      check_states("reload after mid-load reset");
      // Also cut the power-up load itself
      do_reset(2);
      repeat ($urandom_range(1, cycles - 1)) @(posedge clk);
      do_reset(2);
      wait_load(cycles);
      check_states("power-up load after a cut one");
    end
    tests_run++;
  endtask

  task automatic t_apply();
    int cycles;
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'($urandom_range(1));
      result[c] = random_state(c, 70);
      if (res_sel[c]) expected[c] = result[c];
    end
    command(0);
    wait_idle(cycles);
    if (fuse_state != FUSE_APPLIED && fuse_state != FUSE_BLANK && fuse_state != FUSE_CORRUPT)
      fail("apply changed the fuse state");
    check_states("REPAIR_APPLY");
    res_sel = '0;
    check_steering("after REPAIR_APPLY");
    tests_run++;
  endtask

  // Programming, chain read back through an extra apply, then reset and load.
  task automatic t_round_trip(input int percent);
    logic [31:0] image[$];
    int cycles;
    amb_repair_t want[N];
    u_fuse.blank();
    do_reset(2);
    wait_load(cycles);
    clear_expected();
    // Collars keep an active state from an apply, and some take a fresh result at the capture.
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'b1;
      result[c] = random_state(c, percent);
    end
    command(0);
    wait_idle(cycles);
    expected = result;
    check_states("round trip: first apply");
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'($urandom_range(1));
      result[c] = random_state(c, percent);
      want[c] = res_sel[c] ? result[c] : expected[c];
    end
    mon_start();
    command(1);
    wait_idle(cycles);
    mon_program = 0;
    res_sel = '0;
    if (!mon_header) fail("programming wrote no header");
    if (fuse_err != FUSE_ERR_NONE || !fuse_programmed)
      fail($sformatf("programming ended with %s", fuse_err.name()));
    if (fuse_verify_valid) fail("programming without a read-back error set FUSE_VERIFY");
    if (fuse_state != FUSE_BLANK) fail("programming changed the fuse state");
    check_states("round trip: programming applies nothing");
    encode(want, image);
    if (int'(fuse_records) != image.size() - 2) fail($sformatf("programming records %0d", fuse_records));
    for (int w = 0; w < FUSE_WORDS; w++) begin
      logic [31:0] exp_word;
      exp_word = (w < image.size()) ? image[w] : '0;
      if (u_fuse.peek(w) !== exp_word)
        fail($sformatf("fuse word %0d = %h, expected %h", w, u_fuse.peek(w), exp_word));
    end
    if (percent == 100) program_cycles_all = cycles;
    last_program_cycles = cycles;
    $display("INFO build %0d programming %0d records in %0d cycles", BUILD, image.size() - 2, cycles);
    // The chain holds the captured state again: an extra apply shows it.
    @(negedge clk);
    bench_apply = 1'b1;
    @(negedge clk);
    bench_apply = 1'b0;
    repeat (LS + 2) @(negedge clk);
    expected = want;
    check_states("round trip: chain after programming");
    do_reset(2);
    clear_expected();
    wait_load(cycles);
    expected = want;
    if (fuse_state != FUSE_APPLIED) fail("round trip: load not applied");
    check_states("round trip: load");
    check_steering("round trip");
    tests_run++;
  endtask

  task automatic t_not_blank(input int where);
    logic [31:0] image[$];
    int cycles;
    int errs_before;
    int addr;
    amb_repair_t st[N];
    u_fuse.blank();
    do_reset(2);
    wait_load(cycles);
    clear_expected();
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'b1;
      result[c] = random_state(c, 100);
      st[c] = result[c];
    end
    encode(st, image);
    // 0 header, 1 a record slot, 2 the CRC slot
    addr = (where == 0) ? 0 : (where == 1) ? $urandom_range(1, image.size() - 2) : image.size() - 1;
    if (where == 1 && image.size() < 3) addr = image.size() - 1;
    u_fuse.burn(addr, 32'h1 << $urandom_range(31));
    errs_before = pulses_err;
    mon_start();
    command(1);
    wait_idle(cycles);
    mon_program = 0;
    res_sel = '0;
    if (mon_header) fail("non-blank programming wrote the header");
    if (fuse_err != FUSE_ERR_NOT_BLANK)
      fail($sformatf("non-blank word %0d: err %s", addr, fuse_err.name()));
    if (pulses_err != errs_before + 1) fail("non-blank: no error event");
    if (fuse_verify_valid) fail("non-blank: FUSE_VERIFY set");
    if (addr != 0 && u_fuse.peek(0) != '0) fail("non-blank: header written");
    check_states("non-blank programming applies nothing");
    tests_run++;
  endtask

  // READ-BACK FAILURES
  // Difference that a pattern at word pos makes to the image CRC (the CRC is affine in the words)
  function automatic logic [31:0] crc_delta(input logic [31:0] image[$], input int pos,
                                            input logic [31:0] pattern);
    logic [31:0] body[$];
    logic [31:0] changed[$];
    body = image[0:image.size()-2];
    changed = body;
    changed[pos] = changed[pos] ^ pattern;
    return crc32_words(body) ^ crc32_words(changed);
  endfunction

  // Pattern at word second that cancels the CRC difference of pattern at word first, by Gaussian
  // elimination over the 32 single-bit differences at word second. The caller checks the result
  // on the CRC of the whole read-back image.
  function automatic logic [31:0] crc_cancel(input logic [31:0] image[$], input int first,
                                             input logic [31:0] pattern, input int second);
    logic [31:0] basis[32];
    logic [31:0] combo[32];
    bit used[32];
    logic [31:0] value;
    logic [31:0] mix;
    for (int p = 0; p < 32; p++) used[p] = 0;
    for (int b = 0; b < 32; b++) begin
      value = crc_delta(image, second, 32'h1 << b);
      mix = 32'h1 << b;
      for (int p = 31; p >= 0; p--) begin
        if (value[p] && used[p]) begin
          value ^= basis[p];
          mix ^= combo[p];
        end
      end
      for (int p = 31; p >= 0; p--) begin
        if (value[p]) begin
          used[p] = 1;
          basis[p] = value;
          combo[p] = mix;
          break;
        end
      end
    end
    value = crc_delta(image, first, pattern);
    mix = '0;
    for (int p = 31; p >= 0; p--) begin
      if (value[p] && used[p]) begin
        value ^= basis[p];
        mix ^= combo[p];
      end
    end
    return mix;
  endfunction

  function automatic int pick_set_bit(input logic [31:0] word);
    int bits[$];
    for (int b = 0; b < 32; b++) if (word[b]) bits.push_back(b);
    if (bits.size() == 0) return -1;
    return bits[$urandom_range(bits.size() - 1)];
  endfunction

  // Programming of an image whose fuses do not all take: it stops with FUSE_ERR_VERIFY at the
  // first word that reads back wrong, writes nothing after it, and the next power-up load
  // releases with the array blank (no header) or the header bad.
  // kind 0: one record bit stuck at 0; 1: two records with the CRC of the words unchanged;
  // 2: one CRC word bit; 3: one header bit stuck at 0.
  task automatic t_verify(input int kind);
    int cycles;
    int errs_before;
    int first;
    int second;
    int pick;
    int records;
    string name;
    logic [31:0] image[$];
    logic [31:0] readback[$];
    logic [31:0] pattern;
    amb_fuse_state_e want_state;
    amb_fuse_err_e want_err;
    amb_repair_t st[N];
    u_fuse.blank();
    clear_faults();
    do_reset(2);
    wait_load(cycles);
    clear_expected();
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'b1;
      result[c] = random_state(c, 100);
      st[c] = result[c];
    end
    encode(st, image);
    records = image.size() - 2;
    want_state = FUSE_BLANK;
    want_err = FUSE_ERR_NONE;
    case (kind)
      0: begin
        name = "record bit stuck at 0";
        first = -1;
        for (int w = 1; w <= records; w++) if (image[w] != '0 && first < 0) first = w;
        if (first < 0) begin
          $display("INFO build %0d read-back case '%s' does not apply", BUILD, name);
          res_sel = '0;
          return;
        end
        first = $urandom_range(first, records);
        while (image[first] == '0) first--;
        pick = pick_set_bit(image[first]);
        fault_clear[first] = 32'h1 << pick;
      end
      1: begin
        name = "two records, CRC unchanged";
        if (records < 2) begin
          $display("INFO build %0d read-back case '%s' does not apply", BUILD, name);
          res_sel = '0;
          return;
        end
        first = $urandom_range(1, records - 1);
        second = $urandom_range(first + 1, records);
        pattern = '0;
        while (pattern == '0 || pattern == image[first]) begin
          pattern = '0;
          repeat (3) pattern[$urandom_range(31)] = 1'b1;
        end
        fault_clear[first] = pattern & image[first];
        fault_set[first] = pattern & ~image[first];
        pattern = crc_cancel(image, first, pattern, second);
        fault_clear[second] = pattern & image[second];
        fault_set[second] = pattern & ~image[second];
        // What a verify through the CRC of the read-back words would see
        readback = image[0:image.size()-2];
        readback[first] = (readback[first] & ~fault_clear[first]) | fault_set[first];
        readback[second] = (readback[second] & ~fault_clear[second]) | fault_set[second];
        if (crc32_words(readback) != image[image.size()-1])
          fail("two-record pattern changes the CRC of the read-back words");
        if (readback[first] == image[first] || readback[second] == image[second])
          fail("two-record pattern leaves a record unchanged");
      end
      2: begin
        name = "CRC word bit";
        first = records + 1;
        pick = pick_set_bit(image[first]);
        if (pick >= 0) fault_clear[first] = 32'h1 << pick;
        else fault_set[first] = 32'h1 << $urandom_range(31);
      end
      default: begin
        name = "header bit stuck at 0";
        first = 0;
        pick = pick_set_bit(image[0]);
        fault_clear[0] = 32'h1 << pick;
        // The next load finds the magic bad, or a count short of the records and a record where
        // it expects the CRC.
        want_state = FUSE_CORRUPT;
        want_err = FUSE_ERR_HEADER;
        if (pick < 16) begin
          int count;
          logic [31:0] part[$];
          count = int'(image[0][15:0] & ~(16'h1 << pick));
          part = image[0:count];
          part[0] = image[0] & ~(32'h1 << pick);
          want_err = FUSE_ERR_CRC;
          if (crc32_words(part) == image[count+1]) begin
            want_state = FUSE_APPLIED;
            want_err = FUSE_ERR_NONE;
          end
        end
      end
    endcase
    errs_before = pulses_err;
    mon_start();
    command(1);
    repeat (2) @(posedge clk);
    #1;
    if (fuse_verify_valid) fail($sformatf("read-back '%s': FUSE_VERIFY not cleared at the start", name));
    wait_idle(cycles);
    mon_program = 0;
    res_sel = '0;
    if (fuse_err != FUSE_ERR_VERIFY)
      fail($sformatf("read-back '%s': err %s, expected verify", name, fuse_err.name()));
    if (!fuse_verify_valid || int'(fuse_verify_addr) != first)
      fail($sformatf("read-back '%s': FUSE_VERIFY valid %b word %0d, expected word %0d", name,
                     fuse_verify_valid, fuse_verify_addr, first));
    if (pulses_err != errs_before + 1) fail($sformatf("read-back '%s': no error event", name));
    if (fuse_programmed) fail($sformatf("read-back '%s': programmed set", name));
    if (fuse_state != FUSE_BLANK) fail($sformatf("read-back '%s': state changed", name));
    if (mon_last_write != first)
      fail($sformatf("read-back '%s': word %0d written last, not word %0d", name, mon_last_write,
                     first));
    if (kind != 3 && (mon_header || u_fuse.peek(0) != '0))
      fail($sformatf("read-back '%s': header written", name));
    check_states($sformatf("read-back '%s' applies nothing", name));
    // Programming again clears FUSE_VERIFY at its start and meets the words already written.
    mon_start();
    command(1);
    repeat (2) @(posedge clk);
    #1;
    if (fuse_verify_valid) fail($sformatf("read-back '%s': FUSE_VERIFY kept by the next programming", name));
    wait_idle(cycles);
    mon_program = 0;
    if (fuse_err != FUSE_ERR_NOT_BLANK && fuse_err != FUSE_ERR_VERIFY)
      fail($sformatf("read-back '%s': programming again ended with %s", name, fuse_err.name()));
    if (fuse_verify_valid != (fuse_err == FUSE_ERR_VERIFY))
      fail($sformatf("read-back '%s': FUSE_VERIFY valid %b with %s", name, fuse_verify_valid,
                     fuse_err.name()));
    // The next power-up load releases.
    do_reset(2);
    clear_expected();
    wait_load(cycles);
    if (fuse_state != want_state || fuse_err != want_err)
      fail($sformatf("read-back '%s': load state %s err %s, expected %s %s", name,
                     fuse_state.name(), fuse_err.name(), want_state.name(), want_err.name()));
    if (fuse_verify_valid) fail($sformatf("read-back '%s': FUSE_VERIFY kept over a reset", name));
    if (cycles > LOAD_BUDGET) fail($sformatf("read-back '%s': load took %0d cycles", name, cycles));
    if (want_state != FUSE_APPLIED) check_states($sformatf("load after read-back '%s'", name));
    $display("INFO build %0d read-back '%s' stopped at word %0d, load %s", BUILD, name, first,
             fuse_state.name());
    clear_faults();
    tests_run++;
  endtask

  // Programming cut short by a reset leaves no header: the next load finds the array blank.
  task automatic t_program_cut();
    int cycles;
    int cut;
    u_fuse.blank();
    do_reset(2);
    wait_load(cycles);
    clear_expected();
    for (int c = 0; c < N; c++) begin
      res_sel[c] = 1'b1;
      result[c] = random_state(c, 100);
    end
    mon_start();
    command(1);
    cut = $urandom_range(2, last_program_cycles - 10);
    repeat (cut) @(posedge clk);
    res_sel = '0;
    do_reset(2);
    mon_program = 0;
    wait_load(cycles);
    if (fuse_state != FUSE_BLANK) fail($sformatf("cut programming: state %s", fuse_state.name()));
    if (cycles > BLANK_BUDGET) fail($sformatf("cut programming: load took %0d cycles", cycles));
    check_states("cut programming");
    // The records already written stay, and a later programming reports the area set.
    if (u_fuse.peek(1) != '0) begin
      for (int c = 0; c < N; c++) begin
        res_sel[c] = 1'b1;
        result[c] = random_state(c, 100);
      end
      mon_start();
      command(1);
      wait_idle(cycles);
      mon_program = 0;
      res_sel = '0;
      if (fuse_err != FUSE_ERR_NOT_BLANK) fail("programming over a cut image did not stop");
    end
    tests_run++;
  endtask

  initial begin
    int seed;
    res_sel = '0;
    for (int c = 0; c < N; c++) begin
      result[c] = '0;
      expected[c] = '0;
    end
    clear_faults();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_entries();
    $display("INFO build %0d: %0d collars, %0d entries, chain %0d bits, link stages %0d", BUILD, N,
             num_entries, cfg_chain_w(CFG), LS);
    repeat (3) @(negedge clk);

    t_blank();
    check_steering("blank");
    // Later loads run with fuse backpressure and longer read latency.
    for (int i = 0; i < 6; i++) begin
      u_fuse.stall_percent = (i >= 3) ? 30 : 0;
      u_fuse.read_latency = (i >= 4) ? 7 : 4;
      t_load(i == 0 ? 100 : $urandom_range(10, 90), $sformatf("load %0d", i));
    end
    u_fuse.stall_percent = 0;
    u_fuse.read_latency = 4;
    check_steering("load");
    t_load(100, "load every spare");
    t_load(0, "load with no records");
    for (int kind = 0; kind < 10; kind++) t_corrupt(kind, 0);
    // Corrupt FUSE_LOAD after a good load keeps the loaded state.
    t_load(60, "load before a corrupt FUSE_LOAD");
    t_corrupt(0, 1);
    t_corrupt(4, 1);
    t_reset_mid_load();
    t_apply();
    t_apply();
    t_round_trip(100);
    u_fuse.stall_percent = 25;
    u_fuse.program_latency = 5;
    t_round_trip(50);
    u_fuse.stall_percent = 0;
    u_fuse.program_latency = 16;
    t_round_trip(0);
    t_not_blank(0);
    t_not_blank(1);
    t_not_blank(2);
    for (int kind = 0; kind < 4; kind++) t_verify(kind);
    // Twice more with longer fuse latencies and backpressure
    u_fuse.stall_percent = 25;
    u_fuse.program_latency = 5;
    t_verify(1);
    t_verify(3);
    u_fuse.stall_percent = 0;
    u_fuse.program_latency = 16;
    repeat (4) t_program_cut();

    if (BUILD == 0 && max_load_all > LOAD_BUDGET) fail("default build load over budget");
    $display("INFO build %0d: %0d cases, worst full load %0d cycles, full programming %0d cycles",
             BUILD, tests_run, max_load_all, program_cycles_all);
    if (errors == 0) $display("PASS tb_amb_repair build %0d", BUILD);
    else $display("FAIL tb_amb_repair build %0d: %0d errors", BUILD, errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL tb_amb_repair build %0d: watchdog", BUILD);
    $finish;
  end

endmodule
