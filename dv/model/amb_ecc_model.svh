// ECC CODE
// Hsiao SECDED per lane, built from the column table of the interface specification (ECC
// matrix): data bit i has the table's column, check bit j the unit column 1 << j, and a lane is
// stored as {check, data}. The syndrome of a stored lane is the XOR of the columns of its 1 bits.
typedef enum int {
  ECC_OK,
  ECC_CE,
  ECC_UE
} amb_ecc_class_e;

// One decoded read of a whole word
typedef struct {
  logic [MAX_DATA_W-1:0] data;  // functional data, F bits
  bit corrected;  // some lane corrected
  bit uncorrectable;  // some lane uncorrectable
  int unsigned lane;  // lowest lane of the read's class
  int unsigned syndrome;  // that lane's syndrome
} amb_ecc_read_t;

class amb_ecc_code;
  static function int unsigned lane_w(amb_ecc_e ecc);
    return ecc_data_w(ecc) + ecc_check_w(ecc);
  endfunction

  static function int unsigned column(amb_ecc_e ecc, int unsigned pos);
    int unsigned d = ecc_data_w(ecc);
    if (pos >= d) return 1 << (pos - d);
    case (ecc)
      ECC_D16: return int'(amb_ecc_pkg::ECC_H16[pos]);
      ECC_D32: return int'(amb_ecc_pkg::ECC_H32[pos]);
      ECC_D64: return int'(amb_ecc_pkg::ECC_H64[pos]);
      default: return int'(amb_ecc_pkg::ECC_H128[pos]);
    endcase
  endfunction

  static function int unsigned syndrome(amb_ecc_e ecc, amb_word_t lane);
    int unsigned result = 0;
    for (int unsigned i = 0; i < lane_w(ecc); i++) if (lane[i]) result ^= column(ecc, i);
    return result;
  endfunction

  static function amb_word_t encode_lane(amb_ecc_e ecc, amb_word_t data);
    int unsigned d = ecc_data_w(ecc);
    int unsigned check = 0;
    amb_word_t lane = '0;
    for (int unsigned i = 0; i < d; i++) begin
      lane[i] = data[i];
      if (data[i]) check ^= column(ecc, i);
    end
    for (int unsigned j = 0; j < ecc_check_w(ecc); j++) lane[d+j] = check[j];
    return lane;
  endfunction

  // Data bits of a stored lane after correction, and the lane's class and syndrome
  static function amb_ecc_class_e decode_lane(amb_ecc_e ecc, amb_word_t lane, output amb_word_t data,
                                              output int unsigned syn);
    int unsigned d = ecc_data_w(ecc);
    amb_word_t fixed = lane;
    syn = syndrome(ecc, lane);
    data = '0;
    if (syn != 0) begin
      int match = -1;
      for (int unsigned i = 0; i < lane_w(ecc); i++) if (column(ecc, i) == syn) match = i;
      if (match < 0) begin
        for (int unsigned i = 0; i < d; i++) data[i] = lane[i];
        return ECC_UE;
      end
      fixed[match] = !fixed[match];
    end
    for (int unsigned i = 0; i < d; i++) data[i] = fixed[i];
    return syn == 0 ? ECC_OK : ECC_CE;
  endfunction

  // Stored word of functional data, every lane encoded, or the data itself without ECC
  static function amb_word_t encode(amb_shape_t shape, logic [MAX_DATA_W-1:0] data);
    int unsigned d = ecc_data_w(shape.ecc);
    int unsigned w = lane_w(shape.ecc);
    amb_word_t stored = '0;
    if (!shape_has_ecc(shape)) return amb_word_t'(data);
    for (int unsigned l = 0; l < shape_lanes(shape); l++) begin
      amb_word_t lane_data = '0;
      amb_word_t lane;
      for (int unsigned i = 0; i < d; i++) lane_data[i] = data[l*d+i];
      lane = encode_lane(shape.ecc, lane_data);
      for (int unsigned i = 0; i < w; i++) stored[l*w+i] = lane[i];
    end
    return stored;
  endfunction

  static function amb_word_t lane_of(amb_shape_t shape, amb_word_t stored, int unsigned l);
    int unsigned w = lane_w(shape.ecc);
    amb_word_t lane = '0;
    for (int unsigned i = 0; i < w; i++) lane[i] = stored[l*w+i];
    return lane;
  endfunction

  // A read as the functional port returns it: corrected lanes fixed, uncorrectable lanes as
  // stored, and the lowest lane of the read's class with its syndrome
  static function amb_ecc_read_t decode(amb_shape_t shape, amb_word_t stored);
    amb_ecc_read_t r;
    int unsigned d = ecc_data_w(shape.ecc);
    int ce_lane = -1;
    int ue_lane = -1;
    int unsigned ce_syn = 0;
    int unsigned ue_syn = 0;
    r.data = '0;
    for (int unsigned l = 0; l < shape_lanes(shape); l++) begin
      amb_word_t data;
      int unsigned syn;
      amb_ecc_class_e kind = decode_lane(shape.ecc, lane_of(shape, stored, l), data, syn);
      for (int unsigned i = 0; i < d; i++) r.data[l*d+i] = data[i];
      if (kind == ECC_CE && ce_lane < 0) begin
        ce_lane = l;
        ce_syn = syn;
      end
      if (kind == ECC_UE && ue_lane < 0) begin
        ue_lane = l;
        ue_syn = syn;
      end
    end
    r.corrected = ce_lane >= 0;
    r.uncorrectable = ue_lane >= 0;
    r.lane = ue_lane >= 0 ? ue_lane : (ce_lane >= 0 ? ce_lane : 0);
    r.syndrome = ue_lane >= 0 ? ue_syn : (ce_lane >= 0 ? ce_syn : 0);
    return r;
  endfunction

  // Stored bits of lane l
  static function amb_word_t lane_bits(amb_shape_t shape, int unsigned l);
    int unsigned w = lane_w(shape.ecc);
    amb_word_t bits = '0;
    for (int unsigned i = 0; i < w; i++) bits[l*w+i] = 1'b1;
    return bits;
  endfunction

  // Lanes a functional write stores: every lane on a whole-word collar, else the lanes whose
  // byte enables are set (all set or all clear within a lane)
  static function int unsigned write_lanes(amb_shape_t shape, logic [MAX_BE_W-1:0] be);
    int unsigned lanes = 0;
    int unsigned bytes = ecc_data_w(shape.ecc) / 8;
    for (int unsigned l = 0; l < shape_lanes(shape); l++)
      if (shape.whole_word || be[l*bytes]) lanes |= 1 << l;
    return lanes;
  endfunction

  // Byte enables of a lane mask
  static function logic [MAX_BE_W-1:0] lane_be(amb_shape_t shape, int unsigned lanes);
    logic [MAX_BE_W-1:0] be = '0;
    int unsigned bytes = ecc_data_w(shape.ecc) / 8;
    for (int unsigned l = 0; l < shape_lanes(shape); l++)
      if (lanes[l]) for (int unsigned b = 0; b < bytes; b++) be[l*bytes+b] = 1'b1;
    return be;
  endfunction

  // Every single error corrected with its column, every double error and the whole lane
  // inverted flagged uncorrectable, on random data; returns the failures
  static function int unsigned self_check(amb_ecc_e ecc, output string report);
    int unsigned w = lane_w(ecc);
    int unsigned d = ecc_data_w(ecc);
    int unsigned failures = 0;
    amb_word_t data = '0;
    amb_word_t lane;
    amb_word_t out;
    int unsigned syn;
    report = "";
    for (int k = 0; k < (d + 31) / 32; k++) data[32*k+:32] = $urandom;
    for (int unsigned i = d; i < MAX_IO_W; i++) data[i] = 1'b0;
    lane = encode_lane(ecc, data);
    if (decode_lane(ecc, lane, out, syn) != ECC_OK || out != data || syn != 0) begin
      failures++;
      report = {report, " clean codeword"};
    end
    for (int unsigned i = 0; i < w; i++) begin
      amb_word_t bad = lane;
      bad[i] = !bad[i];
      if (decode_lane(ecc, bad, out, syn) != ECC_CE || out != data || syn != column(ecc, i)) begin
        failures++;
        report = {report, $sformatf(" single %0d", i)};
      end
      for (int unsigned j = i + 1; j < w; j++) begin
        amb_word_t two = bad;
        two[j] = !two[j];
        if (decode_lane(ecc, two, out, syn) != ECC_UE) begin
          failures++;
          report = {report, $sformatf(" double %0d %0d", i, j)};
        end
      end
    end
    begin
      amb_word_t inverted = lane;
      for (int unsigned i = 0; i < w; i++) inverted[i] = !inverted[i];
      if (decode_lane(ecc, inverted, out, syn) != ECC_UE) begin
        failures++;
        report = {report, " inverted lane"};
      end
    end
    return failures;
  endfunction
endclass

// ERROR REPORTING OF ONE COLLAR
// Live records and counts of the functional (0) and online (1) sources, their snapshots, the
// CE threshold and the one-shot injection, as the specification states them. The caller feeds
// every decoded read with an error in collar order, and captures, ONLINE_START and core resets
// where the collar takes them; a capture followed by a read feeds that read to the new live
// record, which is the rule for an error in the capture cycle.
typedef struct {
  bit valid;
  bit ue;
  bit overflow;
  int unsigned lane;
  int unsigned syndrome;
  int unsigned addr;
} amb_ecc_rec_t;

class amb_ecc_report;
  localparam int unsigned COUNT_MAX = 16'hFFFF;
  localparam int unsigned FUNC = 0;
  localparam int unsigned ONLINE = 1;

  amb_shape_t shape;
  int unsigned collar;
  amb_ecc_rec_t live[2];
  int unsigned live_ce[2];
  int unsigned live_ue[2];
  amb_ecc_rec_t snap[2];
  int unsigned snap_ce[2];
  int unsigned snap_ue[2];
  int unsigned threshold;

  // Injection
  bit armed;
  int unsigned inj_lane;
  bit [1:0] inj_valid;
  int unsigned inj_pos[2];
  bit taken;

  // Pulses seen so far, for the interrupt bits
  int unsigned ue_pulses;
  int unsigned ce_pulses;

  function new(amb_shape_t shape, int unsigned collar);
    this.shape = shape;
    this.collar = collar;
    reset();
  endfunction

  function void clear_live(int unsigned src);
    live[src] = '{default: 0};
    live_ce[src] = 0;
    live_ue[src] = 0;
  endfunction

  function void reset();
    for (int unsigned s = 0; s < 2; s++) begin
      clear_live(s);
      snap[s] = '{default: 0};
      snap_ce[s] = 0;
      snap_ue[s] = 0;
    end
    threshold = 0;
    armed = 1'b0;
    inj_lane = 0;
    inj_valid = '0;
    inj_pos[0] = 0;
    inj_pos[1] = 0;
    taken = 1'b0;
  endfunction

  // A read with an error; returns 1 when the functional read raises ECC_CE
  function bit error_read(bit online, bit ue, int unsigned addr, int unsigned lane,
                          int unsigned syn);
    int unsigned s = online ? ONLINE : FUNC;
    bit ce_pulse = 1'b0;
    if (!live[s].valid) begin
      live[s].valid = 1'b1;
      live[s].overflow = 1'b0;
      live[s].ue = ue;
      live[s].addr = addr;
      live[s].lane = lane;
      live[s].syndrome = syn;
    end else if (ue && !live[s].ue) begin
      live[s].ue = 1'b1;
      live[s].addr = addr;
      live[s].lane = lane;
      live[s].syndrome = syn;
    end else begin
      live[s].overflow = 1'b1;
    end
    if (ue) begin
      if (live_ue[s] < COUNT_MAX) live_ue[s]++;
      if (!online) ue_pulses++;
    end else if (live_ce[s] < COUNT_MAX) begin
      live_ce[s]++;
      if (!online && threshold != 0 && live_ce[s] == threshold) ce_pulse = 1'b1;
    end
    if (ce_pulse) ce_pulses++;
    return ce_pulse;
  endfunction

  function bit read_result(bit online, int unsigned addr, amb_ecc_read_t r);
    if (!r.corrected && !r.uncorrectable) return 1'b0;
    return error_read(online, r.uncorrectable, addr, r.lane, r.syndrome);
  endfunction

  function void capture();
    for (int unsigned s = 0; s < 2; s++) begin
      snap[s] = live[s];
      snap_ce[s] = live_ce[s];
      snap_ue[s] = live_ue[s];
      clear_live(s);
    end
  endfunction

  function void online_start();
    clear_live(ONLINE);
  endfunction

  // INJECTION
  // An accepted ECC_INJECT write with a valid position arms, one without disarms, and both clear
  // taken
  function void inject_write(int unsigned lane, bit [1:0] valid, int unsigned pos0,
                             int unsigned pos1);
    taken = 1'b0;
    armed = valid != 0;
    inj_lane = lane;
    inj_valid = valid;
    inj_pos[0] = pos0;
    inj_pos[1] = pos1;
  endfunction

  // Stored bits a functional write inverts: the armed positions when it writes the armed lane
  function amb_word_t take(int unsigned lanes);
    amb_word_t flip = '0;
    int unsigned w = amb_ecc_code::lane_w(shape.ecc);
    if (!armed || !lanes[inj_lane]) return flip;
    for (int k = 0; k < 2; k++) if (inj_valid[k]) flip[inj_lane*w+inj_pos[k]] = 1'b1;
    armed = 1'b0;
    taken = 1'b1;
    return flip;
  endfunction

  // WINDOW WORDS
  function logic [31:0] state_word();
    return {25'd0, 3'(shape.ecc), taken, armed, live[ONLINE].valid, live[FUNC].valid};
  endfunction

  function logic [31:0] state_mask();
    return 32'h7F;
  endfunction

  function logic [31:0] rec_word(int unsigned s);
    if (!snap[s].valid) return 32'h0;
    return {1'b1, snap[s].ue, snap[s].overflow, 10'd0, 3'(snap[s].lane), 7'd0,
            9'(snap[s].syndrome)};
  endfunction

  function logic [31:0] addr_word(int unsigned s);
    return snap[s].valid ? 32'(snap[s].addr & 16'hFFFF) : 32'h0;
  endfunction

  function logic [31:0] count_word(int unsigned s);
    return {16'(snap_ue[s]), 16'(snap_ce[s])};
  endfunction

  function string rec_text(amb_ecc_rec_t r, int unsigned ce, int unsigned ue);
    if (!r.valid) return $sformatf("empty, counts CE %0d UE %0d", ce, ue);
    return $sformatf("%s at word %0d lane %0d syndrome 0x%0h%s, counts CE %0d UE %0d",
                     r.ue ? "UE" : "CE", r.addr, r.lane, r.syndrome,
                     r.overflow ? " overflow" : "", ce, ue);
  endfunction
endclass
