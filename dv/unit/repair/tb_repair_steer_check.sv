// Steering check of one collar: spare rows, IO shift and word CAM against an expected repair state.
module tb_repair_steer_check
  import amb_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter int unsigned COLLAR = 0,
    localparam int unsigned RowSlots = (SHAPE.spare_rows > 0) ? int'(SHAPE.spare_rows) : 1,
    localparam int unsigned CamEntries = (SHAPE.spare_words > 0) ? int'(SHAPE.spare_words) : 1,
    localparam int unsigned DataW = int'(SHAPE.data_bits),
    localparam int unsigned IoW = shape_io_w(SHAPE),
    localparam int unsigned ShiftW = (SHAPE.spare_cols > 0) ? clog2u(int'(SHAPE.spare_cols) + 1) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic go,
    output logic done,
    output int errors,
    input amb_repair_t expected,
    input logic [RowSlots-1:0] spare_row_valid,
    input logic [RowSlots-1:0][MAX_ROW_W-1:0] spare_row_addr,
    input logic [DataW-1:0][ShiftW-1:0] io_rd_shift,
    input logic [IoW-1:0][ShiftW-1:0] io_wr_shift,
    input logic [CamEntries-1:0] cam_valid,
    input logic [CamEntries-1:0][MAX_WORD_ADDR_W-1:0] cam_addr
);

  localparam int R = int'(SHAPE.spare_rows);
  localparam int C = int'(SHAPE.spare_cols);
  localparam int S = int'(SHAPE.spare_words);
  localparam int Mux = int'(SHAPE.mux);
  localparam int Rows = int'(SHAPE.words) / Mux;
  localparam int Depth = int'(SHAPE.words);

  // Steering inputs driven here
  logic rd_bypass, wr_bypass;
  logic [MAX_ROW_W-1:0] rd_row, wr_row;
  logic [2:0] rd_col, wr_col;
  logic rd_row_hit, wr_row_hit;
  logic [SPARE_ADDR_W-1:0] rd_spare_addr, wr_spare_addr;
  logic [IoW-1:0] wr_data_in, wr_mask_in, wr_data_out, wr_mask_out, rd_data_in;
  logic [DataW-1:0] rd_data_out;
  logic rd_lookup, wr_lookup, wr_en, rd_hit, wr_hit;
  logic [MAX_WORD_ADDR_W-1:0] cam_rd_addr, cam_wr_addr;
  logic [DataW-1:0] cam_rd_data, cam_wr_data, cam_wr_mask;

  amb_repair_steer #(
      .SHAPE(SHAPE)
  ) u_steer (
      .spare_row_valid(spare_row_valid),
      .spare_row_addr (spare_row_addr),
      .io_rd_shift    (io_rd_shift),
      .io_wr_shift    (io_wr_shift),
      .rd_bypass      (rd_bypass),
      .rd_row         (rd_row),
      .rd_col         (rd_col),
      .rd_row_hit     (rd_row_hit),
      .rd_spare_addr  (rd_spare_addr),
      .wr_bypass      (wr_bypass),
      .wr_row         (wr_row),
      .wr_col         (wr_col),
      .wr_row_hit     (wr_row_hit),
      .wr_spare_addr  (wr_spare_addr),
      .wr_data_in     (wr_data_in),
      .wr_mask_in     (wr_mask_in),
      .wr_data_out    (wr_data_out),
      .wr_mask_out    (wr_mask_out),
      .rd_data_in     (rd_data_in),
      .rd_data_out    (rd_data_out)
  );

  // Word CAM with one lookup for the read address and one for the write address
  logic [1:0][MAX_WORD_ADDR_W-1:0] cam_look_addr;
  logic [1:0] cam_look_hit;
  logic [1:0][CamEntries-1:0] cam_look_entry;
  logic [CamEntries-1:0] cam_rd_entry, cam_wr_entry;

  assign cam_look_addr = {cam_wr_addr, cam_rd_addr};
  assign rd_hit = rd_lookup && cam_look_hit[0];
  assign wr_hit = wr_lookup && wr_en && cam_look_hit[1];
  assign cam_rd_entry = rd_lookup ? cam_look_entry[0] : '0;
  assign cam_wr_entry = wr_lookup ? cam_look_entry[1] : '0;

  amb_word_cam #(
      .SHAPE  (SHAPE),
      .LOOKUPS(2)
  ) u_cam (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(cam_valid),
      .entry_addr (cam_addr),
      .look_addr  (cam_look_addr),
      .look_hit   (cam_look_hit),
      .look_entry (cam_look_entry),
      .rd_entry   (cam_rd_entry),
      .rd_data    (cam_rd_data),
      .wr_en      (wr_en),
      .wr_entry   (cam_wr_entry),
      .wr_data    (cam_wr_data),
      .wr_mask    (cam_wr_mask)
  );

  function automatic logic [IoW-1:0] rand_io();
    logic [IoW-1:0] v;
    for (int i = 0; i < IoW; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  function automatic logic [DataW-1:0] rand_data();
    logic [DataW-1:0] v;
    for (int i = 0; i < DataW; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 5) $display("ERROR steer collar %0d: %s", COLLAR, what);
`ifdef AMB_FAIL_FAST
    $fatal(1, "AMB_FAIL_FAST: stopped at the first error");
`endif
  endtask

  // Expected IO of every data bit: the i-th IO not listed by a valid column entry. Loop bounds
  // are variables so that the simulator keeps the loops instead of unrolling them.
  int io_map[MAX_IO_W];

  task automatic build_map();
    int count;
    int limit_io;
    int limit_col;
    bit listed;
    limit_io = IoW;
    limit_col = C;
    count = 0;
    for (int p = 0; p < limit_io; p++) begin
      listed = 0;
      for (int k = 0; k < limit_col; k++) begin
        if (expected.col_valid[k] && int'(expected.col[k]) == p) listed = 1;
      end
      if (!listed) begin
        if (count < MAX_IO_W) io_map[count] = p;
        count++;
      end
    end
    for (int i = count; i < MAX_IO_W; i++) io_map[i] = -1;
  endtask

  function automatic int row_slot(input int row);
    for (int k = 0; k < R; k++) if (expected.row_valid[k] && int'(expected.row[k]) == row) return k;
    return -1;
  endfunction

  function automatic int word_slot(input int addr);
    for (int k = 0; k < S; k++) if (expected.word_valid[k] && int'(expected.word[k]) == addr) return k;
    return -1;
  endfunction

  logic [DataW-1:0] model[MAX_SPARE_WORDS];

  initial begin
    done = 1'b0;
    errors = 0;
    {rd_bypass, wr_bypass, rd_lookup, wr_lookup, wr_en} = '0;
    {rd_row, wr_row, rd_col, wr_col, wr_data_in, wr_mask_in, rd_data_in} = '0;
    {cam_rd_addr, cam_wr_addr, cam_wr_data, cam_wr_mask} = '0;
    forever begin
      @(posedge clk iff go);
      done = 1'b0;

      // Rows: every spare row entry and random other rows, both ports
      for (int t = 0; t < 24; t++) begin
        int row;
        int col;
        int slot;
        row = (t < R && expected.row_valid[t]) ? int'(expected.row[t]) : $urandom_range(Rows - 1);
        col = $urandom_range(Mux - 1);
        rd_bypass = 1'b0;
        wr_bypass = 1'b0;
        rd_row = MAX_ROW_W'(row);
        wr_row = MAX_ROW_W'(row);
        rd_col = 3'(col);
        wr_col = 3'(col);
        #1;
        slot = row_slot(row);
        if (rd_row_hit !== (slot >= 0) || wr_row_hit !== (slot >= 0))
          fail($sformatf("row %0d hit %b/%b, expected slot %0d", row, rd_row_hit, wr_row_hit, slot));
        else if (slot >= 0 && (int'(rd_spare_addr) != slot * Mux + col ||
                               int'(wr_spare_addr) != slot * Mux + col))
          fail($sformatf("row %0d spare word %0d, expected %0d", row, rd_spare_addr, slot * Mux + col));
        rd_bypass = 1'b1;
        wr_bypass = 1'b1;
        #1;
        if (rd_row_hit || wr_row_hit) fail("raw access took a spare row");
      end

      // IO shift: every data bit reads and writes its own free IO, never a listed one
      for (int t = 0; t < 4; t++) begin
        int limit;
        rd_bypass = 1'b0;
        wr_bypass = 1'b0;
        rd_data_in = rand_io();
        wr_data_in = IoW'(rand_data());
        wr_mask_in = IoW'(rand_data());
        #1;
        build_map();
        limit = DataW;
        for (int i = 0; i < limit; i++) begin
          int p;
          p = io_map[i];
          if (p < 0) begin
            fail($sformatf("no IO for data bit %0d", i));
          end else begin
            if (rd_data_out[i] !== rd_data_in[p]) fail($sformatf("read bit %0d not from IO %0d", i, p));
            if (wr_data_out[p] !== wr_data_in[i] || wr_mask_out[p] !== wr_mask_in[i])
              fail($sformatf("write bit %0d not on IO %0d", i, p));
          end
        end
      end

      // Word CAM: a full write defines each entry, then masked writes and reads
      @(negedge clk);
      rd_lookup = 1'b1;
      wr_lookup = 1'b1;
      for (int k = 0; k < S; k++) begin
        if (!expected.word_valid[k] || word_slot(int'(expected.word[k])) != k) continue;
        wr_en = 1'b1;
        cam_wr_addr = expected.word[k];
        cam_wr_data = rand_data();
        cam_wr_mask = '1;
        model[k] = cam_wr_data;
        #1;
        if (!wr_hit) fail($sformatf("write to word %0d missed entry %0d", expected.word[k], k));
        @(negedge clk);
      end
      for (int t = 0; t < 40; t++) begin
        int addr;
        int slot;
        addr = (S > 0 && t % 2 == 0) ? int'(expected.word[$urandom_range(S - 1)]) :
            $urandom_range(Depth - 1);
        slot = word_slot(addr);
        wr_en = 1'($urandom);
        cam_wr_addr = MAX_WORD_ADDR_W'(addr);
        cam_rd_addr = MAX_WORD_ADDR_W'(addr);
        cam_wr_data = rand_data();
        cam_wr_mask = rand_data();
        #1;
        if (rd_hit !== (slot >= 0)) fail($sformatf("read of word %0d hit %b", addr, rd_hit));
        if (wr_hit !== (wr_en && slot >= 0)) fail($sformatf("write of word %0d hit %b", addr, wr_hit));
        // A read in the write's own cycle still sees the old word.
        if (slot >= 0 && cam_rd_data !== model[slot]) fail($sformatf("word %0d data", addr));
        @(negedge clk);
        if (slot >= 0 && wr_en) model[slot] = (model[slot] & ~cam_wr_mask) | (cam_wr_data & cam_wr_mask);
        #1;
        if (slot >= 0 && cam_rd_data !== model[slot]) fail($sformatf("word %0d data after write", addr));
      end
      wr_en = 1'b0;
      rd_lookup = 1'b0;
      wr_lookup = 1'b0;
      #1;
      if (rd_hit || wr_hit) fail("CAM hit without lookup");
      done = 1'b1;
    end
  end

endmodule
