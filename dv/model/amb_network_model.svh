// ACCESS NETWORK MODEL
// Holds the update value of every SIB and builds each NETWORK scan from it: the active path, the
// bits to shift in for a wanted configuration and REG_ACCESS payload, every bit expected at TDO,
// and what the SIBs and REG_ACCESS hold after the scan's Update-DR. The path is a shift register
// of the active path's length, so a scan of any length is predicted. Every value carries a mask of
// the bits the model knows, because the testbench turns X constants into random values. A SIB
// that a wrong-length scan loaded from a captured bit the model did not know is unknown, and only
// a TAP reset makes the path known again.
localparam int unsigned NET_SIBS = NET_ROOT_SIBS + NET_MAX_BANKS + MAX_COLLARS;
localparam int unsigned NET_SIB_COLLAR = 0;
localparam int unsigned NET_SIB_STATUS = 1;
localparam int unsigned NET_SIB_ACCESS = 2;

typedef bit [NET_SIBS-1:0] amb_net_cfg_t;  // bit numbering of the network's sib_open
typedef bit [NET_ACCESS_W-1:0] amb_net_access_t;
typedef bit amb_net_bits_t[];

typedef enum {
  NET_NO,
  NET_YES,
  NET_UNKNOWN
} amb_net_tri_e;

typedef enum {
  NET_ELEM_SIB,
  NET_ELEM_RESULT,
  NET_ELEM_STATUS,
  NET_ELEM_ACCESS
} amb_net_kind_e;

// One flop of the active path: a SIB by its number, or bit index of a TDR (of collar unit)
typedef struct {
  amb_net_kind_e kind;
  int unsigned   unit;
  int unsigned   index;
} amb_net_elem_t;

// Capture values of the network as they stand at one capture edge
typedef struct {
  amb_net_access_t access_capture;
  amb_net_access_t access_known;
  bit [NET_STATUS_W-1:0] status_capture;
  bit [NET_STATUS_W-1:0] status_known;
  bit [(1<<NET_RESULT_W)-1:0] result_accept[MAX_COLLARS];
} amb_net_capture_t;

class amb_network_model;
  int unsigned collars;
  int unsigned banks;
  amb_net_cfg_t sib;  // update flops
  amb_net_cfg_t sib_known;

  // Capture values and the bits of them the model knows. Bits 25:4 of REG_ACCESS are always 0 and
  // rdata is 0 whenever ready is 0, which check() applies on top of them.
  amb_net_access_t access_capture;
  amb_net_access_t access_known;
  bit [NET_STATUS_W-1:0] status_capture;
  bit [NET_STATUS_W-1:0] status_known;
  bit [(1<<NET_RESULT_W)-1:0] result_accept[MAX_COLLARS];  // accepted values per collar

  // Last scan
  int unsigned scans = 0;
  bit last_access_on = 1'b0;
  amb_net_access_t last_payload;  // REG_ACCESS shift flops at Update-DR
  amb_net_access_t last_payload_known;

  function new(int unsigned collars);
    this.collars = collars;
    banks = net_banks(collars);
    reset();
    access_unknown();
    status_unknown();
    for (int unsigned c = 0; c < MAX_COLLARS; c++) result_accept[c] = '1;
  endfunction

  // SIB NUMBERS
  static function int unsigned bank_sib(int unsigned b);
    return NET_ROOT_SIBS + b;
  endfunction

  static function int unsigned collar_sib(int unsigned c);
    return NET_ROOT_SIBS + NET_MAX_BANKS + c;
  endfunction

  function bit sib_exists(int unsigned s);
    if (s < NET_ROOT_SIBS) return 1'b1;
    if (s < collar_sib(0)) return s - NET_ROOT_SIBS < banks;
    return s - collar_sib(0) < collars;
  endfunction

  // TAP reset: trst_n low or Test-Logic-Reset
  function void reset();
    sib = '0;
    sib_known = '1;
  endfunction

  // CAPTURE VALUES
  function void access_unknown();
    access_capture = '0;
    access_known = '0;
    access_known[NET_OUT_RDATA_LSB-1:NET_OUT_LOST+1] = '1;
  endfunction

  // The next captures of REG_ACCESS; rdata is checked when rdata_known (always 0 with ready 0)
  function void access_expect(input bit ready, input bit error, input bit rejected, input bit lost,
                              input bit [31:0] rdata = '0, input bit rdata_known = 1'b0);
    access_capture = '0;
    access_capture[NET_OUT_READY] = ready;
    access_capture[NET_OUT_ERROR] = error;
    access_capture[NET_OUT_REJECTED] = rejected;
    access_capture[NET_OUT_LOST] = lost;
    access_capture[NET_OUT_RDATA_LSB+:32] = ready ? rdata : 32'h0;
    access_known = '1;
    if (ready && !rdata_known) access_known[NET_OUT_RDATA_LSB+:32] = '0;
  endfunction

  function void status_unknown();
    status_capture = '0;
    status_known = '0;
    status_known[30:24] = '1;
  endfunction

  function void status_expect(input bit [NET_STATUS_W-1:0] value,
                              input bit [NET_STATUS_W-1:0] known = '1);
    status_capture = value;
    status_known   = known;
  endfunction

  function void set_result(int unsigned c, bit [NET_RESULT_W-1:0] value);
    result_accept[c] = '0;
    result_accept[c][value] = 1'b1;
  endfunction

  // Either of two values, e.g. a capture inside the synchronizer window of a change
  function void set_result_either(int unsigned c, bit [NET_RESULT_W-1:0] a,
                                  bit [NET_RESULT_W-1:0] b);
    set_result(c, a);
    result_accept[c][b] = 1'b1;
  endfunction

  function void set_result_any(int unsigned c);
    result_accept[c] = '1;
  endfunction

  // Core reset asserted: until the fifth TCK rising edge each collar shows what it showed or 0
  function void results_reset_window();
    for (int unsigned c = 0; c < collars; c++) result_accept[c][0] = 1'b1;
  endfunction

  // From the fifth TCK rising edge after a core reset: every result 0
  function void results_zero();
    for (int unsigned c = 0; c < collars; c++) set_result(c, '0);
  endfunction

  // Expected bits of collar c's result, and the bits on which every accepted value agrees
  function void result_bits(input int unsigned c, output bit [NET_RESULT_W-1:0] value,
                            output bit [NET_RESULT_W-1:0] known);
    bit first = 1'b1;
    value = '0;
    known = '0;
    for (int unsigned v = 0; v < (1 << NET_RESULT_W); v++) begin
      if (!result_accept[c][v]) continue;
      if (first) begin
        value = NET_RESULT_W'(v);
        known = '1;
      end else begin
        known &= ~(value ^ NET_RESULT_W'(v));
      end
      first = 1'b0;
    end
  endfunction

  // Capture values, to hold them from a capture edge to the end of its scan
  function amb_net_capture_t capture_values();
    amb_net_capture_t values;
    values.access_capture = access_capture;
    values.access_known   = access_known;
    values.status_capture = status_capture;
    values.status_known   = status_known;
    values.result_accept  = result_accept;
    return values;
  endfunction

  function void use_capture(input amb_net_capture_t values);
    access_capture = values.access_capture;
    access_known   = values.access_known;
    status_capture = values.status_capture;
    status_known   = values.status_known;
    result_accept  = values.result_accept;
  endfunction

  // ACTIVE PATH
  // Scan bit order (TDO side first): collar SIB and its segment, status SIB and STATUS, access
  // SIB and REG_ACCESS. Empty when a SIB value on the path is unknown.
  function bit known();
    amb_net_elem_t p[$];
    return build_path(p);
  endfunction

  function bit build_path(output amb_net_elem_t p[$]);
    p.delete();
    p.push_back('{NET_ELEM_SIB, NET_SIB_COLLAR, 0});
    if (!sib_known[NET_SIB_COLLAR]) return 1'b0;
    if (sib[NET_SIB_COLLAR])
      for (int unsigned b = 0; b < banks; b++) begin
        p.push_back('{NET_ELEM_SIB, bank_sib(b), 0});
        if (!sib_known[bank_sib(b)]) return 1'b0;
        if (!sib[bank_sib(b)]) continue;
        for (
            int unsigned c = b * NET_BANK_SIZE; c < collars && c < (b + 1) * NET_BANK_SIZE; c++
        ) begin
          p.push_back('{NET_ELEM_SIB, collar_sib(c), 0});
          if (!sib_known[collar_sib(c)]) return 1'b0;
          if (sib[collar_sib(c)])
            for (int unsigned i = 0; i < NET_RESULT_W; i++) p.push_back('{NET_ELEM_RESULT, c, i});
        end
      end
    p.push_back('{NET_ELEM_SIB, NET_SIB_STATUS, 0});
    if (!sib_known[NET_SIB_STATUS]) return 1'b0;
    if (sib[NET_SIB_STATUS])
      for (int unsigned i = 0; i < NET_STATUS_W; i++) p.push_back('{NET_ELEM_STATUS, 0, i});
    p.push_back('{NET_ELEM_SIB, NET_SIB_ACCESS, 0});
    if (!sib_known[NET_SIB_ACCESS]) return 1'b0;
    if (sib[NET_SIB_ACCESS])
      for (int unsigned i = 0; i < NET_ACCESS_W; i++) p.push_back('{NET_ELEM_ACCESS, 0, i});
    return 1'b1;
  endfunction

  function int unsigned length();
    amb_net_elem_t p[$];
    if (!build_path(p)) $fatal(1, "network path unknown after a wrong-length scan");
    return p.size();
  endfunction

  // Scan bit of a path element, or -1 when it is off the path
  function int position(amb_net_kind_e kind, int unsigned unit, int unsigned index = 0);
    amb_net_elem_t p[$];
    void'(build_path(p));
    foreach (p[i]) if (p[i].kind == kind && p[i].unit == unit && p[i].index == index) return i;
    return -1;
  endfunction

  function bit access_on();
    return sib_known[NET_SIB_ACCESS] && sib[NET_SIB_ACCESS];
  endfunction

  function bit status_on();
    return sib_known[NET_SIB_STATUS] && sib[NET_SIB_STATUS];
  endfunction

  // Collar c's result is on the path
  function bit result_on(int unsigned c);
    return open_known(NET_SIB_COLLAR) && open_known(bank_sib(c / NET_BANK_SIZE)) &&
        open_known(collar_sib(c));
  endfunction

  function bit open_known(int unsigned s);
    return sib_known[s] && sib[s];
  endfunction

  // Captured value of one path element; returns whether the model knows it
  function bit captured(input amb_net_elem_t e, output bit value);
    bit [NET_RESULT_W-1:0] r;
    bit [NET_RESULT_W-1:0] r_known;
    case (e.kind)
      NET_ELEM_SIB: begin
        value = sib[e.unit];
        return sib_known[e.unit];
      end
      NET_ELEM_RESULT: begin
        result_bits(e.unit, r, r_known);
        value = r[e.index];
        return r_known[e.index];
      end
      NET_ELEM_STATUS: begin
        value = status_capture[e.index];
        return status_known[e.index];
      end
      default: begin
        value = access_capture[e.index];
        return access_known[e.index];
      end
    endcase
  endfunction

  // CONFIGURATION
  // Every existing SIB at its present value, unused bits 0
  function amb_net_cfg_t current();
    amb_net_cfg_t cfg = '0;
    for (int unsigned s = 0; s < NET_SIBS; s++) if (sib_exists(s)) cfg[s] = sib[s];
    return cfg;
  endfunction

  function bit reached(amb_net_cfg_t target);
    for (int unsigned s = 0; s < NET_SIBS; s++)
    if (sib_exists(s) && (!sib_known[s] || sib[s] != target[s])) return 1'b0;
    return 1'b1;
  endfunction

  // Configuration to shift in next on the way to target: SIBs on the path take their target
  // value, except a parent that must stay or become open because an inner SIB still differs.
  // Reaches any target in at most three scans.
  function amb_net_cfg_t step_toward(amb_net_cfg_t target);
    amb_net_cfg_t next = sib;
    bit bank_on = open_known(NET_SIB_COLLAR);
    bit bank_pending;
    bit any_pending = 1'b0;
    for (int unsigned b = 0; b < banks; b++) begin
      bank_pending = 1'b0;
      for (int unsigned c = b * NET_BANK_SIZE; c < collars && c < (b + 1) * NET_BANK_SIZE; c++)
      if (bank_on && open_known(bank_sib(b))) next[collar_sib(c)] = target[collar_sib(c)];
      else if (sib[collar_sib(c)] != target[collar_sib(c)]) bank_pending = 1'b1;
      if (bank_on) next[bank_sib(b)] = bank_pending ? 1'b1 : target[bank_sib(b)];
      if (bank_pending || next[bank_sib(b)] != target[bank_sib(b)]) any_pending = 1'b1;
    end
    next[NET_SIB_COLLAR] = any_pending ? 1'b1 : target[NET_SIB_COLLAR];
    next[NET_SIB_STATUS] = target[NET_SIB_STATUS];
    next[NET_SIB_ACCESS] = target[NET_SIB_ACCESS];
    return next;
  endfunction

  // Target with the given root SIBs and every inner SIB as it stands
  function amb_net_cfg_t with_roots(bit collar_open, bit status_open, bit access_open);
    amb_net_cfg_t cfg = current();
    cfg[NET_SIB_COLLAR] = collar_open;
    cfg[NET_SIB_STATUS] = status_open;
    cfg[NET_SIB_ACCESS] = access_open;
    return cfg;
  endfunction

  // Target with every collar result on the path and the other root SIBs as given
  function amb_net_cfg_t all_results(bit status_open, bit access_open);
    amb_net_cfg_t cfg = '0;
    cfg[NET_SIB_COLLAR] = 1'b1;
    cfg[NET_SIB_STATUS] = status_open;
    cfg[NET_SIB_ACCESS] = access_open;
    for (int unsigned b = 0; b < banks; b++) cfg[bank_sib(b)] = 1'b1;
    for (int unsigned c = 0; c < collars; c++) cfg[collar_sib(c)] = 1'b1;
    return cfg;
  endfunction

  // REG_ACCESS PAYLOAD
  static function amb_net_access_t payload(bit start, bit write, bit [15:0] addr, bit [31:0] wdata,
                                           bit [NET_KEY_W-1:0] key = NET_ACCESS_KEY);
    amb_net_access_t value = '0;
    value[NET_IN_START] = start;
    value[NET_IN_KEY_LSB+:NET_KEY_W] = key;
    value[NET_IN_WRITE] = write;
    value[NET_IN_ADDR_LSB+:16] = addr;
    value[NET_IN_WDATA_LSB+:32] = wdata;
    return value;
  endfunction

  // Whether an update with this payload (REG_ACCESS on the path) starts an access, given the
  // bits known of it
  static function amb_net_tri_e starts(amb_net_access_t value, amb_net_access_t known = '1);
    bit [NET_KEY_W-1:0] key = value[NET_IN_KEY_LSB+:NET_KEY_W];
    bit [NET_KEY_W-1:0] key_known = known[NET_IN_KEY_LSB+:NET_KEY_W];
    if (known[NET_IN_START] && !value[NET_IN_START]) return NET_NO;
    if (((key ^ NET_ACCESS_KEY) & key_known) != 0) return NET_NO;
    if (known[NET_IN_START] && key_known == '1) return NET_YES;
    return NET_UNKNOWN;
  endfunction

  // Whether an update with this payload is a start with a wrong key
  static function amb_net_tri_e key_error(amb_net_access_t value, amb_net_access_t known = '1);
    bit [NET_KEY_W-1:0] key = value[NET_IN_KEY_LSB+:NET_KEY_W];
    bit [NET_KEY_W-1:0] key_known = known[NET_IN_KEY_LSB+:NET_KEY_W];
    bit wrong = ((key ^ NET_ACCESS_KEY) & key_known) != 0;
    if (known[NET_IN_START] && !value[NET_IN_START]) return NET_NO;
    if (known[NET_IN_START] && wrong) return NET_YES;
    if (key_known == '1 && !wrong) return NET_NO;
    return NET_UNKNOWN;
  endfunction

  // SCANS
  // Bits to shift in for a scan of the present path length that loads next into the SIBs on the
  // path and value into REG_ACCESS when it is on the path
  function amb_net_bits_t scan_bits(amb_net_cfg_t next, amb_net_access_t value = '0);
    amb_net_elem_t p[$];
    amb_net_bits_t bits;
    if (!build_path(p)) $fatal(1, "network path unknown after a wrong-length scan");
    bits = new[p.size()];
    foreach (p[i])
    case (p[i].kind)
      NET_ELEM_SIB: bits[i] = next[p[i].unit];
      NET_ELEM_ACCESS: bits[i] = value[p[i].index];
      default: bits[i] = 1'b0;
    endcase
    return bits;
  endfunction

  // Expected TDO bit i of a scan that shifts in din; returns whether the model knows it. The path
  // shows its captured bits, then the bits shifted in from the first one.
  function bit tdo_bit(input amb_net_bits_t din, input int unsigned i, output bit value);
    amb_net_elem_t p[$];
    void'(build_path(p));
    if (i < p.size()) return captured(p[i], value);
    value = din[i-p.size()];
    return 1'b1;
  endfunction

  // Checks every TDO bit of a scan against the model; returns 1 on a match, else the first
  // difference in msg
  function bit check(input amb_net_bits_t din, input amb_net_bits_t dout, output string msg);
    amb_net_elem_t p[$];
    bit expected;
    bit known;
    bit ready_seen = 1'b0;
    bit ready_value = 1'b0;
    msg = "";
    if (!build_path(p)) begin
      msg = "network path unknown";
      return 1'b0;
    end
    foreach (dout[i]) begin
      if (i < p.size()) begin
        known = captured(p[i], expected);
      end else begin
        known = 1'b1;
        expected = din[i-p.size()];
      end
      if (i < p.size() && p[i].kind == NET_ELEM_ACCESS) begin
        if (p[i].index == NET_OUT_READY) begin
          ready_seen  = 1'b1;
          ready_value = dout[i];
        end
        if (p[i].index >= NET_OUT_RDATA_LSB && ready_seen && !ready_value) begin
          known = 1'b1;
          expected = 1'b0;
        end
      end
      if (known && expected != dout[i]) begin
        msg = $sformatf(
            "TDO bit %0d of %0d (%s) is %0d, expected %0d",
            i,
            dout.size(),
            elem_text(
                i < p.size() ? p[i] : '{NET_ELEM_SIB, 0, 0}, i < p.size()
            ),
            dout[i],
            expected
        );
        return 1'b0;
      end
    end

    // A collar's four bits are one of its accepted values
    for (int unsigned c = 0; c < collars; c++) begin
      int first = -1;
      bit [NET_RESULT_W-1:0] value;
      foreach (p[i])
      if (p[i].kind == NET_ELEM_RESULT && p[i].unit == c && p[i].index == 0) first = i;
      if (first < 0 || first + NET_RESULT_W > dout.size()) continue;
      for (int unsigned k = 0; k < NET_RESULT_W; k++) value[k] = dout[first+k];
      if (!result_accept[c][value]) begin
        msg = $sformatf(
            "collar %0d result 0x%0h at TDO bits %0d+, accepted set 0x%04h",
            c,
            value,
            first,
            result_accept[c]
        );
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string elem_text(amb_net_elem_t e, bit on_path);
    if (!on_path) return "shifted in";
    case (e.kind)
      NET_ELEM_SIB: return $sformatf("SIB %0d", e.unit);
      NET_ELEM_RESULT: return $sformatf("collar %0d result bit %0d", e.unit, e.index);
      NET_ELEM_STATUS: return $sformatf("STATUS bit %0d", e.index);
      default: return $sformatf("REG_ACCESS bit %0d", e.index);
    endcase
  endfunction

  // Captured fields out of the TDO bits of a scan on the present path (call before update())
  // (0 where the bit was not shifted out)
  function amb_net_access_t access_seen(input amb_net_bits_t dout);
    return access_at(dout, position(NET_ELEM_ACCESS, 0, 0));
  endfunction

  // For a scan whose update has already changed the path, with the position taken before it
  function amb_net_access_t access_at(input amb_net_bits_t dout, input int first);
    amb_net_access_t value = '0;
    if (first < 0) return value;
    for (int unsigned i = 0; i < NET_ACCESS_W; i++)
    if (first + i < dout.size()) value[i] = dout[first+i];
    return value;
  endfunction

  function bit [NET_STATUS_W-1:0] status_seen(input amb_net_bits_t dout);
    bit [NET_STATUS_W-1:0] value = '0;
    int first = position(NET_ELEM_STATUS, 0, 0);
    if (first < 0) return value;
    for (int unsigned i = 0; i < NET_STATUS_W; i++)
    if (first + i < dout.size()) value[i] = dout[first+i];
    return value;
  endfunction

  function bit [NET_RESULT_W-1:0] result_seen(input amb_net_bits_t dout, int unsigned c);
    bit [NET_RESULT_W-1:0] value = '0;
    int first = position(NET_ELEM_RESULT, c, 0);
    if (first < 0) return value;
    for (int unsigned i = 0; i < NET_RESULT_W; i++)
    if (first + i < dout.size()) value[i] = dout[first+i];
    return value;
  endfunction

  // Update-DR of a scan that shifted in din (any length) and read dout. After n shifts the flop
  // at scan bit k holds captured bit k + n when that is on the path, else din[k + n - length].
  // Sets last_access_on and last_payload with last_payload_known.
  function void update(input amb_net_bits_t din, input amb_net_bits_t dout);
    amb_net_elem_t p[$];
    int unsigned n = din.size();
    int unsigned len;
    int ready_at;
    amb_net_cfg_t next = sib;
    amb_net_cfg_t next_known = sib_known;
    amb_net_access_t value = '0;
    amb_net_access_t known = '0;
    bit bit_value;
    bit bit_known;
    if (!build_path(p)) $fatal(1, "network path unknown after a wrong-length scan");
    len = p.size();
    ready_at = position(NET_ELEM_ACCESS, 0, NET_OUT_READY);
    foreach (p[k]) begin
      if (k + n < len) begin
        bit_known = captured(p[k+n], bit_value);
        if (p[k+n].kind == NET_ELEM_ACCESS && p[k+n].index >= NET_OUT_RDATA_LSB &&
            ready_at >= 0 && ready_at < int'(n) && !dout[ready_at]) begin
          bit_known = 1'b1;
          bit_value = 1'b0;
        end
      end else begin
        bit_known = 1'b1;
        bit_value = din[k+n-len];
      end
      case (p[k].kind)
        NET_ELEM_SIB: begin
          next[p[k].unit] = bit_value;
          next_known[p[k].unit] = bit_known;
        end
        NET_ELEM_ACCESS: begin
          value[p[k].index] = bit_value;
          known[p[k].index] = bit_known;
        end
        default: ;
      endcase
    end
    last_access_on = access_on();
    last_payload = value;
    last_payload_known = known;
    sib = next;
    sib_known = next_known;
    scans++;
  endfunction

  function string sib_text(int unsigned s);
    return sib_known[s] ? $sformatf("%0d", sib[s]) : "?";
  endfunction

  function string config_text();
    string text = {
      "collar ",
      sib_text(NET_SIB_COLLAR),
      " status ",
      sib_text(NET_SIB_STATUS),
      " access ",
      sib_text(NET_SIB_ACCESS),
      " banks "
    };
    for (int b = int'(banks) - 1; b >= 0; b--) text = {text, sib_text(bank_sib(b))};
    text = {text, " collars "};
    for (int c = int'(collars) - 1; c >= 0; c--) text = {text, sib_text(collar_sib(c))};
    return text;
  endfunction
endclass

// TAP CONTROLLER
typedef enum {
  TAP_CTRL_RESET,
  TAP_CTRL_IDLE,
  TAP_CTRL_SELECT_DR,
  TAP_CTRL_CAPTURE_DR,
  TAP_CTRL_SHIFT_DR,
  TAP_CTRL_EXIT1_DR,
  TAP_CTRL_PAUSE_DR,
  TAP_CTRL_EXIT2_DR,
  TAP_CTRL_UPDATE_DR,
  TAP_CTRL_SELECT_IR,
  TAP_CTRL_CAPTURE_IR,
  TAP_CTRL_SHIFT_IR,
  TAP_CTRL_EXIT1_IR,
  TAP_CTRL_PAUSE_IR,
  TAP_CTRL_EXIT2_IR,
  TAP_CTRL_UPDATE_IR
} amb_tap_ctrl_e;

// Follows the TAP pins edge by edge: the controller, the instruction and every NETWORK scan on the
// network model. The capture values that stand at a scan's capture edge are held for that scan.
// Its TDO bits are checked when the controller enters Update-DR or a TAP reset cuts the scan, and
// its update is applied at the falling edge in Update-DR, where the network updates.
class amb_tap_model;
  amb_network_model net;
  amb_tap_ctrl_e state = TAP_CTRL_RESET;
  bit [IR_W-1:0] ir = IR_IDCODE;
  bit [IR_W-1:0] ir_shift = '0;

  // NETWORK scan in progress, or the last one
  bit scan_open = 1'b0;  // captured and not yet checked
  bit update_due = 1'b0;  // checked, its Update-DR falling edge still to come
  amb_net_bits_t scan_in;
  amb_net_bits_t scan_out;
  amb_net_capture_t scan_capture;
  int scan_length = 0;  // path length at the capture
  int access_first = -1;  // scan bit of REG_ACCESS bit 0 at the capture, -1 off the path
  int status_first = -1;
  int result_first[];  // scan bit of each collar's result bit 0 at the capture
  bit scan_ok = 1'b1;
  string scan_message = "";

  int unsigned scans = 0;  // NETWORK scans checked
  int unsigned scan_bits = 0;  // TDO bits of them
  int unsigned mismatches = 0;  // scans whose TDO bits differ from the model
  int unsigned updates = 0;  // Update-DR of NETWORK scans applied
  int unsigned resets = 0;

  function new(int unsigned collars);
    net = new(collars);
    result_first = new[collars];
    scan_in = new[0];
    scan_out = new[0];
  endfunction

  static function amb_tap_ctrl_e next(input amb_tap_ctrl_e s, input bit tms);
    case (s)
      TAP_CTRL_RESET: return tms ? TAP_CTRL_RESET : TAP_CTRL_IDLE;
      TAP_CTRL_IDLE: return tms ? TAP_CTRL_SELECT_DR : TAP_CTRL_IDLE;
      TAP_CTRL_SELECT_DR: return tms ? TAP_CTRL_SELECT_IR : TAP_CTRL_CAPTURE_DR;
      TAP_CTRL_CAPTURE_DR: return tms ? TAP_CTRL_EXIT1_DR : TAP_CTRL_SHIFT_DR;
      TAP_CTRL_SHIFT_DR: return tms ? TAP_CTRL_EXIT1_DR : TAP_CTRL_SHIFT_DR;
      TAP_CTRL_EXIT1_DR: return tms ? TAP_CTRL_UPDATE_DR : TAP_CTRL_PAUSE_DR;
      TAP_CTRL_PAUSE_DR: return tms ? TAP_CTRL_EXIT2_DR : TAP_CTRL_PAUSE_DR;
      TAP_CTRL_EXIT2_DR: return tms ? TAP_CTRL_UPDATE_DR : TAP_CTRL_SHIFT_DR;
      TAP_CTRL_UPDATE_DR: return tms ? TAP_CTRL_SELECT_DR : TAP_CTRL_IDLE;
      TAP_CTRL_SELECT_IR: return tms ? TAP_CTRL_RESET : TAP_CTRL_CAPTURE_IR;
      TAP_CTRL_CAPTURE_IR: return tms ? TAP_CTRL_EXIT1_IR : TAP_CTRL_SHIFT_IR;
      TAP_CTRL_SHIFT_IR: return tms ? TAP_CTRL_EXIT1_IR : TAP_CTRL_SHIFT_IR;
      TAP_CTRL_EXIT1_IR: return tms ? TAP_CTRL_UPDATE_IR : TAP_CTRL_PAUSE_IR;
      TAP_CTRL_PAUSE_IR: return tms ? TAP_CTRL_EXIT2_IR : TAP_CTRL_PAUSE_IR;
      TAP_CTRL_EXIT2_IR: return tms ? TAP_CTRL_UPDATE_IR : TAP_CTRL_SHIFT_IR;
      default: return tms ? TAP_CTRL_SELECT_DR : TAP_CTRL_IDLE;
    endcase
  endfunction

  // trst_n low, or Test-Logic-Reset entered through TMS. Returns 1 when it cut a NETWORK scan,
  // which is then checked as far as it went.
  function bit reset();
    bit cut = scan_open;
    if (scan_open) finish();
    update_due = 1'b0;
    state = TAP_CTRL_RESET;
    ir = IR_IDCODE;
    net.reset();
    resets++;
    return cut;
  endfunction

  // Rising edge of TCK with trst_n high, with TMS, TDI and TDO as they stood before it. Returns 1
  // when a NETWORK scan was checked at this edge, with the outcome in scan_ok and scan_message.
  function bit rising(input bit tms, input bit tdi, input bit tdo);
    amb_tap_ctrl_e next_state = next(state, tms);
    bit checked = 1'b0;
    case (state)
      TAP_CTRL_CAPTURE_IR: ir_shift = IR_W'(1);
      TAP_CTRL_SHIFT_IR: ir_shift = {tdi, ir_shift[IR_W-1:1]};
      TAP_CTRL_CAPTURE_DR: if (ir == IR_NETWORK) capture();
      TAP_CTRL_SHIFT_DR:
      if (scan_open) begin
        scan_in = new[scan_in.size() + 1] (scan_in);
        scan_out = new[scan_out.size() + 1] (scan_out);
        scan_in[scan_in.size()-1] = tdi;
        scan_out[scan_out.size()-1] = tdo;
      end
      default: ;
    endcase
    if (next_state == TAP_CTRL_UPDATE_DR && scan_open) begin
      finish();
      update_due = 1'b1;
      checked = 1'b1;
    end
    if (next_state == TAP_CTRL_UPDATE_IR) ir = ir_shift;
    if (next_state == TAP_CTRL_RESET && state != TAP_CTRL_RESET) checked = reset();
    state = next_state;
    return checked;
  endfunction

  // Falling edge of TCK with trst_n high. Returns 1 when it applied the Update-DR of a NETWORK
  // scan; the model's last_access_on and last_payload then describe that update.
  function bit falling();
    amb_net_capture_t now;
    if (state != TAP_CTRL_UPDATE_DR || !update_due) return 1'b0;
    update_due = 1'b0;
    if (!net.known()) return 1'b0;
    now = net.capture_values();
    net.use_capture(scan_capture);
    net.update(scan_in, scan_out);
    net.use_capture(now);
    updates++;
    return 1'b1;
  endfunction

  // The path and the capture values at the capture edge
  function void capture();
    scan_open = 1'b1;
    scan_in = new[0];
    scan_out = new[0];
    scan_capture = net.capture_values();
    scan_length = net.known() ? int'(net.length()) : 0;
    access_first = net.position(NET_ELEM_ACCESS, 0, 0);
    status_first = net.position(NET_ELEM_STATUS, 0, 0);
    foreach (result_first[c]) result_first[c] = net.position(NET_ELEM_RESULT, c, 0);
  endfunction

  function void finish();
    amb_net_capture_t now = net.capture_values();
    scan_open = 1'b0;
    net.use_capture(scan_capture);
    scan_ok = net.check(scan_in, scan_out, scan_message);
    net.use_capture(now);
    if (!scan_ok) begin
      mismatches++;
      scan_message = $sformatf(
          "network scan %0d of %0d bits, path %0d: %s",
          scans,
          scan_out.size(),
          scan_length,
          scan_message
      );
    end
    scans++;
    scan_bits += scan_out.size();
  endfunction

  // Fields of the last scan as they left at TDO (0 where a bit was not shifted out)
  function amb_net_access_t access_seen();
    return net.access_at(scan_out, access_first);
  endfunction

  function bit [NET_STATUS_W-1:0] status_seen();
    bit [NET_STATUS_W-1:0] value = '0;
    if (status_first < 0) return value;
    for (int unsigned i = 0; i < NET_STATUS_W; i++)
    if (status_first + i < scan_out.size()) value[i] = scan_out[status_first+i];
    return value;
  endfunction

  // Whether collar c's whole result left at TDO in the last scan, and its value
  function bit result_seen(input int unsigned c, output bit [NET_RESULT_W-1:0] value);
    value = '0;
    if (result_first[c] < 0 || result_first[c] + NET_RESULT_W > scan_out.size()) return 1'b0;
    for (int unsigned i = 0; i < NET_RESULT_W; i++) value[i] = scan_out[result_first[c]+i];
    return 1'b1;
  endfunction
endclass
