// Storage behind the platform macro models, with the injectable faults of the SRAM model.
// With AMB_MACRO_FAULTS a macro that sits at a collar port of the layout build keeps its cells in
// the fault array that tests reach through the SRAM registry. Without it (the Icarus gate-level
// run) the cells are a plain array.
module amb_macro_cells #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 8,
    parameter bit TWO_PORT = 1'b0,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [ BITS-1:0] wr_data,
    input  logic [ BITS-1:0] wr_mask,
    output logic [ BITS-1:0] rd_data
);

  logic read_q;
  logic [BITS-1:0] read_data_q;
  logic [BITS-1:0] held_q;

`ifdef AMB_MACRO_FAULTS
  import amb_pkg::*;
  import amb_model_pkg::*;

  // IDENTITY
  // The collar and the array come from the instance path in the layout wrapper
  // (g_collar[c] ... u_main or u_spare), because the macro itself takes no parameters.
  amb_fault_array array;
  bit trace;
  int collar;
  bit spare;
  int unsigned used_words;
  int unsigned used_bits;
  longint cycle;

  function automatic int path_collar(string path);
    string key;
    int value;
    key = "g_collar[";
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        value = 0;
        for (int k = i + key.len(); k < path.len() && path[k] >= "0" && path[k] <= "9"; k++)
        value = value * 10 + int'(path[k] - "0");
        return value;
      end
    end
    return -1;
  endfunction

  function automatic bit path_has(string path, string key);
    for (int i = 0; i + key.len() <= path.len(); i++)
    if (path.substr(i, i + key.len() - 1) == key) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    amb_cfg_t cfg;
    string path;
    path = $sformatf("%m");
    cfg = amb_build(BUILD_LAYOUT);
    collar = path_has(path, "u_macros") ? path_collar(path) : -1;
    spare = path_has(path, "u_spare");
    if (collar >= 0 && collar < int'(cfg.num_collars)) begin
      used_bits = shape_io_w(cfg.shape[collar]);
      used_words = spare ? int'(cfg.shape[collar].spare_rows) * int'(cfg.shape[collar].mux)
                         : int'(cfg.shape[collar].words);
      array = new(used_words, used_bits, int'(cfg.shape[collar].mux), TWO_PORT, collar, spare);
      sram_register(array);
    end else begin
      collar = -1;
      used_words = WORDS;
      used_bits = BITS;
      array = new(WORDS, BITS, 1, TWO_PORT, 0, 0);
    end
    if (used_words > WORDS || used_bits > BITS)
      $fatal(1, "%s: %0d x %0d does not fit the macro", path, used_words, used_bits);
    array.fill_random();
    trace = $test$plusargs("MACRO_TRACE");
    cycle = 0;
  end

  // ACCESS
  // A 1R1W macro reads before it writes in the same cycle. The first edge only brings the
  // design's flops out of their random start state.
  always @(posedge clk) begin
    amb_word_t value;
    bit reading;
    bit writing;
    reading = rd_en === 1'b1 && cycle != 0;
    writing = wr_en === 1'b1 && cycle != 0;
    value   = '0;
    if (!TWO_PORT && reading && writing)
      $error("%m: read and write in one cycle on a single-port macro");
    if (reading) begin
      if (int'(rd_addr) >= int'(used_words)) $error("%m: read address %0d out of range", rd_addr);
      else value = array.read(cycle, int'(rd_addr));
    end
    if (writing) begin
      if (int'(wr_addr) >= int'(used_words)) $error("%m: write address %0d out of range", wr_addr);
      else begin
        if ($isunknown(wr_data & wr_mask) || $isunknown(wr_mask))
          $error("%m: unknown write data or mask at address %0d", wr_addr);
        array.write(cycle, int'(wr_addr), amb_word_t'(wr_data), amb_word_t'(wr_mask));
      end
    end
    if (trace && (reading || writing))
      $display(
          "MACRO-TRACE %0d %m rd %0d %0d %h wr %0d %0d %h %h",
          cycle,
          reading,
          rd_addr,
          BITS'(value),
          writing,
          wr_addr,
          wr_data,
          wr_mask
      );
    read_q <= reading;
    read_data_q <= BITS'(value);
    cycle <= cycle + 1;
  end
`else
  // PLAIN ARRAY
  // The gate-level run from X passes +X_CHECK_FROM=<n>, after which every clock edge from the
  // n-th on must see known enables. The count goes out at the end of the run.
  logic [BITS-1:0] cells[WORDS];
  int x_from;
  int edges;
  int samples;
  int unknown;

  initial begin
    if (!$value$plusargs("X_CHECK_FROM=%d", x_from)) x_from = -1;
    edges   = 0;
    samples = 0;
    unknown = 0;
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (x_from >= 0 && edges >= x_from) begin
      samples <= samples + 1;
      if ($isunknown(rd_en) || $isunknown(wr_en)) begin
        unknown <= unknown + 1;
        if (unknown < 4) $display("X-ENABLE %m at edge %0d: read %b write %b", edges, rd_en, wr_en);
      end
    end
    if (!TWO_PORT && rd_en === 1'b1 && wr_en === 1'b1)
      $error("%m: read and write in one cycle on a single-port macro");
    if (rd_en === 1'b1) read_data_q <= cells[rd_addr];
    if (wr_en === 1'b1) begin
      for (int i = 0; i < BITS; i++) if (wr_mask[i]) cells[wr_addr][i] <= wr_data[i];
    end
    read_q <= rd_en === 1'b1;
  end

  final begin
    if (x_from >= 0) $display("MACRO-ENABLES %m %0d samples %0d unknown", samples, unknown);
  end
`endif

  // READ DATA
  // Outside the cycle after a read the output shows the inverse of the last data, so a sample
  // taken in the wrong cycle reads garbage.
  always @(posedge clk) begin
    if (read_q) held_q <= read_data_q;
  end

  assign rd_data = read_q ? read_data_q : ~held_q;

endmodule
