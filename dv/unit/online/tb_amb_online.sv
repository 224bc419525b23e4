// Online test unit bench: eight port shapes, four with ECC, random traffic and directed cases.
module tb_amb_online
  import amb_pkg::*;
#(
    // Keys of the harnesses to build, separated by spaces; empty builds all of them
    parameter string HARNESSES = ""
);

  localparam int unsigned Harnesses = 8;

  // Shapes under test
  localparam amb_shape_t ShapeSp1 = make_shape(96, 32, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0);
  localparam amb_shape_t ShapeSp2 = with_scramble(
      make_shape(128, 72, PORT_SP, 2, 2, 1, 1, 0, BIRA_ESP, 0), 3, 64'h201, 16'h0001
  );
  localparam amb_shape_t ShapeDual1 = make_shape(64, 24, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0);
  localparam amb_shape_t ShapeDual2 = make_shape(128, 39, PORT_1R1W, 2, 2, 1, 1, 0, BIRA_ESP, 0);
  // ECC shapes: several lanes with spares, several lanes with the CAM, one whole-word lane
  localparam amb_shape_t ShapeEccSp = with_ecc(
      make_shape(128, 78, PORT_SP, 2, 2, 1, 1, 0, BIRA_ESP, 0), ECC_D32
  );
  localparam amb_shape_t ShapeEccDual = with_ecc(
      make_shape(64, 66, PORT_1R1W, 1, 1, 0, 0, 8, BIRA_WORD, 0), ECC_D16
  );
  localparam amb_shape_t ShapeEccWhole = with_ecc(
      with_whole_word(make_shape(64, 72, PORT_SP, 1, 1, 0, 0, 0, BIRA_NONE, 0)), ECC_D64
  );
  // Whole word of two lanes, for the scrub's mixed-lane rule
  localparam amb_shape_t ShapeEccWhole2 = with_ecc(
      with_whole_word(make_shape(64, 44, PORT_SP, 1, 2, 0, 0, 0, BIRA_NONE, 0)), ECC_D16
  );

  // HARNESS TABLE
  // Keys and names are packed strings, because Verilator takes no string member of a parameter
  // struct as a constant.
  typedef struct packed {
    logic [15:0][7:0] key;  // HARNESSES selects by this
    logic [31:0][7:0] name;  // prefix of the harness's messages
    amb_shape_t shape;
    int unsigned seed;
    logic repair;
    int unsigned cycles;
  } harness_t;

  localparam harness_t Table[Harnesses] = '{
      '{"sp1", "sp_lat1_96x32", ShapeSp1, 21, 1'b0, 24000},
      '{"sp2", "sp_lat2_128x72_repaired", ShapeSp2, 22, 1'b1, 24000},
      '{"dual1", "1r1w_lat1_64x24_cam", ShapeDual1, 23, 1'b1, 24000},
      '{"dual2", "1r1w_lat2_128x39_repaired", ShapeDual2, 24, 1'b1, 24000},
      '{"ecc_sp", "ecc_sp_lat2_128x78_d32_repaired", ShapeEccSp, 25, 1'b1, 24000},
      '{"ecc_dual", "ecc_1r1w_lat1_64x66_d16_cam", ShapeEccDual, 26, 1'b1, 16000},
      '{"ecc_whole", "ecc_sp_lat1_64x72_d64_whole", ShapeEccWhole, 27, 1'b0, 16000},
      '{"ecc_whole2", "ecc_sp_lat2_64x44_d16_whole", ShapeEccWhole2, 28, 1'b0, 12000}
  };

  // HARNESS SELECTION
  // Word n of a list separated by spaces, or an empty string past its end
  function automatic string word(string list, int n);
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list.getc(i) == " ") begin
        if (i > start) begin
          if (n == 0) return list.substr(start, i - 1);
          n--;
        end
        start = i + 1;
      end
    end
    return "";
  endfunction

  // Row of a key in the table, or -1
  function automatic int row(string key);
    for (int h = 0; h < Harnesses; h++) if (key == string'(Table[h].key)) return h;
    return -1;
  endfunction

  function automatic string all_keys();
    string keys = "";
    for (int h = 0; h < Harnesses; h++) keys = {keys, (h > 0) ? " " : "", string'(Table[h].key)};
    return keys;
  endfunction

  function automatic string unknown_key(string list);
    for (int n = 0; word(list, n) != ""; n++) if (row(word(list, n)) < 0) return word(list, n);
    return "";
  endfunction

  function automatic logic [Harnesses-1:0] selection(string list);
    logic [Harnesses-1:0] built = (list == "") ? '1 : '0;
    for (int n = 0; word(list, n) != ""; n++) begin
      if (row(word(list, n)) >= 0) built[row(word(list, n))] = 1'b1;
    end
    return built;
  endfunction

  localparam logic [Harnesses-1:0] Built = selection(HARNESSES);
  localparam string Unknown = unknown_key(HARNESSES);

  // Elaboration stops, so a wrong key fails the build rather than running other shapes
  if (Unknown != "") begin : g_unknown
    $fatal(1, "HARNESSES: no harness '%s' (one of %s)", Unknown, all_keys());
  end
  if (Built == '0) begin : g_none
    $fatal(1, "HARNESSES: '%s' selects no harness", HARNESSES);
  end

  // Again at time 0, for a build that takes the elaboration stop as a warning only
  initial begin
    if (Unknown != "") $fatal(1, "HARNESSES: no harness '%s' (one of %s)", Unknown, all_keys());
  end

  logic clk;
  logic [Harnesses-1:0] done;
  int unsigned errors[Harnesses];
  int unsigned worst[Harnesses];

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar h = 0; h < Harnesses; h++) begin : g_harness
    if (Built[h]) begin : g_on
      tb_amb_online_harness #(
          .SHAPE (Table[h].shape),
          .SEED  (Table[h].seed),
          .REPAIR(Table[h].repair),
          .CYCLES(Table[h].cycles),
          .NAME  (string'(Table[h].name))
      ) u_harness (
          .clk       (clk),
          .done      (done[h]),
          .errors    (errors[h]),
          .worst_wait(worst[h])
      );
    end else begin : g_off
      assign done[h] = 1'b1;
      assign errors[h] = 0;
      assign worst[h] = 0;
    end
  end

  initial begin
    int unsigned total;
    int unsigned worst_all;
    fork
      wait (&done);
      begin
        #20_000_000;
        $display("ERROR timeout");
      end
    join_any
    total = (&done) ? 0 : 1;
    if (Built == '0) begin
      $display("ERROR no harness built");
      total++;
    end
    worst_all = 0;
    for (int h = 0; h < Harnesses; h++) begin
      total += errors[h];
      if (worst[h] > worst_all) worst_all = worst[h];
    end
    $display("worst functional wait over all shapes: %0d cycles", worst_all);
    if (total == 0) $display("PASS tb_amb_online");
    else $display("FAIL tb_amb_online: %0d errors", total);
    $finish;
  end

endmodule
