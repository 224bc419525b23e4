// Behavioural SRAM macro with injectable faults, one per main array and one per spare-row macro.
module amb_sram_model
  import amb_pkg::*;
  import amb_model_pkg::*;
#(
    parameter amb_shape_t SHAPE = make_shape(64, 8, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0),
    parameter bit SPARE = 0,
    parameter int unsigned COLLAR = 0
) (
    input logic clk,
    input amb_mem_req_t req,
    output amb_mem_rsp_t rsp
);

  localparam int unsigned IO_W = shape_io_w(SHAPE);
  localparam int unsigned WORDS = SPARE ? int'(SHAPE.spare_rows) * int'(SHAPE.mux)
                                        : int'(SHAPE.words);
  localparam int unsigned LATENCY = int'(SHAPE.read_lat);
  localparam bit TWO_PORT = SHAPE.port == PORT_1R1W;

  amb_fault_array array;
  longint cycle;

  // Read pipeline: slot 0 is the newest read
  amb_word_t read_data[LATENCY];
  bit read_valid[LATENCY];
  amb_word_t held;

  // MODEL OBJECT
  initial begin
    array = new(WORDS == 0 ? 1 : WORDS, IO_W, int'(SHAPE.mux), TWO_PORT, COLLAR, SPARE);
    array.fill_random();
    sram_register(array);
    cycle = 0;
    held = '0;
    for (int k = 0; k < LATENCY; k++) begin
      read_valid[k] = 1'b0;
      read_data[k] = '0;
    end
  end

  // ACCESS
  always @(posedge clk) begin
    amb_word_t value;
    bit reading;
    bit writing;
    // The first edge only brings the design's flops out of their random start state
    reading = req.rd_en === 1'b1 && cycle != 0;
    writing = req.wr_en === 1'b1 && cycle != 0;
    if (!TWO_PORT && reading && writing)
      $error("sram collar %0d%s: read and write in one cycle on a single-port macro", COLLAR,
             SPARE ? " spare" : "");
    value = '0;
    if (reading) begin
      if (int'(req.rd_addr) >= WORDS)
        $error("sram collar %0d%s: read address %0d out of range", COLLAR, SPARE ? " spare" : "",
               req.rd_addr);
      else value = array.read(cycle, int'(req.rd_addr));
    end
    if (writing) begin
      if (int'(req.wr_addr) >= WORDS)
        $error("sram collar %0d%s: write address %0d out of range", COLLAR, SPARE ? " spare" : "",
               req.wr_addr);
      else if (!$isunknown(req.wr_data & req.wr_mask) && !$isunknown(req.wr_mask))
        array.write(cycle, int'(req.wr_addr), amb_word_t'(req.wr_data), amb_word_t'(req.wr_mask));
      else begin
        $error("sram collar %0d%s: unknown write data or mask at address %0d", COLLAR,
               SPARE ? " spare" : "", req.wr_addr);
        array.write(cycle, int'(req.wr_addr), amb_word_t'(req.wr_data), amb_word_t'(req.wr_mask));
      end
    end
    for (int k = LATENCY - 1; k > 0; k--) begin
      read_data[k] <= read_data[k-1];
      read_valid[k] <= read_valid[k-1];
    end
    read_data[0] <= value;
    read_valid[0] <= reading;
    cycle <= cycle + 1;
  end

  // Outside the valid cycle the output shows the inverse of the last data, so a sample taken in
  // the wrong cycle reads garbage.
  always @(posedge clk) begin
    if (read_valid[LATENCY-1]) held <= read_data[LATENCY-1];
  end

  always_comb begin
    rsp = '0;
    rsp.rd_data = read_valid[LATENCY-1] ? MAX_IO_W'(read_data[LATENCY-1])
                                         : MAX_IO_W'(~held & array_mask());
  end

  function automatic amb_word_t array_mask();
    return (amb_word_t'(1) << IO_W) - 1;
  endfunction

endmodule
