// MARCH PROGRAM
// A program is a list of element descriptors in the register encoding. Operations are written
// as text: r0, r1 (read), w0, w1 (write), i0 (inverse write), h0/h1 (hammer read), H0/H1
// (hammer write) and p (pause); the digit is the polarity against the background.
class amb_march_prog;
  string name;
  amb_elem_t elems[$];

  function new(string name = "user");
    this.name = name;
  endfunction

  static function amb_op_t parse_op(string text);
    amb_op_t op;
    op.pol = (text.len() > 1 && text[1] == "1");
    case (text[0])
      "r": op.kind = OP_READ;
      "w": op.kind = OP_WRITE;
      "i": op.kind = OP_INV_WRITE;
      "h": op.kind = OP_HAMMER_READ;
      "H": op.kind = OP_HAMMER_WRITE;
      "p": op.kind = OP_PAUSE;
      default: $fatal(1, "unknown March operation %s", text);
    endcase
    return op;
  endfunction

  // Operations separated by commas, for example "r0,w1,r1"
  function void add(amb_order_e order, string ops, amb_bg_e bg = BG_SOLID,
                    amb_amode_e amode = AMODE_BINARY, bit col_fast = 1'b0);
    amb_elem_t elem;
    int count;
    int start;
    elem = '0;
    elem.order = order;
    elem.amode = amode;
    elem.col_fast = col_fast;
    elem.bg = bg;
    count = 0;
    start = 0;
    for (int k = 0; k <= ops.len(); k++) begin
      if (k == ops.len() || ops[k] == ",") begin
        if (count >= int'(ELEM_OPS)) $fatal(1, "element with more than %0d operations", ELEM_OPS);
        elem.ops[count] = parse_op(ops.substr(start, k - 1));
        count++;
        start = k + 1;
      end
    end
    elem.last_op = OP_IDX_W'(count - 1);
    elems.push_back(elem);
  endfunction

  function void add_elem(amb_elem_t elem);
    elems.push_back(elem);
  endfunction

  // Built-in programs, as the specification lists them
  static function amb_march_prog march_cm();
    amb_march_prog p = new("March C-");
    p.add(ORDER_EITHER, "w0");
    p.add(ORDER_UP, "r0,w1");
    p.add(ORDER_UP, "r1,w0");
    p.add(ORDER_DOWN, "r0,w1");
    p.add(ORDER_DOWN, "r1,w0");
    p.add(ORDER_EITHER, "r0");
    return p;
  endfunction

  static function amb_march_prog march_cp();
    amb_march_prog p = new("March C+");
    p.add(ORDER_EITHER, "w0");
    p.add(ORDER_UP, "r0,w1,r1");
    p.add(ORDER_UP, "r1,w0,r0");
    p.add(ORDER_DOWN, "r0,w1,r1");
    p.add(ORDER_DOWN, "r1,w0,r0");
    p.add(ORDER_EITHER, "r0");
    return p;
  endfunction

  static function amb_march_prog checkerboard();
    amb_march_prog p = new("checkerboard");
    p.add(ORDER_EITHER, "w0", BG_CHECKER);
    p.add(ORDER_EITHER, "r0", BG_CHECKER);
    p.add(ORDER_EITHER, "w1", BG_CHECKER);
    p.add(ORDER_EITHER, "r1", BG_CHECKER);
    return p;
  endfunction

  static function amb_march_prog builtin(int unsigned id);
    case (id)
      0: return march_cm();
      1: return march_cp();
      2: return checkerboard();
      default: $fatal(1, "no built-in program %0d", id);
    endcase
    return null;
  endfunction

  function int unsigned num_elems();
    return elems.size();
  endfunction

  function int unsigned num_ops(int unsigned e);
    return int'(elems[e].last_op) + 1;
  endfunction

  function bit is_pause(int unsigned e);
    return elems[e].ops[0].kind == OP_PAUSE;
  endfunction

  // Register image of element e
  function logic [31:0] desc_lo(int unsigned e);
    return 32'(elems[e].ops);
  endfunction

  function logic [31:0] desc_hi(int unsigned e);
    return elem_hi_word(elems[e]);
  endfunction

  function string op_text(amb_op_t op);
    string letter;
    case (op.kind)
      OP_READ: letter = "r";
      OP_WRITE: letter = "w";
      OP_INV_WRITE: letter = "i";
      OP_HAMMER_READ: letter = "h";
      OP_HAMMER_WRITE: letter = "H";
      OP_PAUSE: return "p";
      default: letter = "?";
    endcase
    return $sformatf("%s%0d", letter, op.pol);
  endfunction

  function string describe();
    string text = {name, ":"};
    foreach (elems[e]) begin
      string order;
      case (elems[e].order)
        ORDER_UP: order = " up(";
        ORDER_DOWN: order = " down(";
        default: order = " any(";
      endcase
      text = {text, order};
      for (int k = 0; k < num_ops(e); k++)
        text = {text, (k != 0) ? "," : "", op_text(elems[e].ops[k])};
      text = {text, ")"};
    end
    return text;
  endfunction
endclass
