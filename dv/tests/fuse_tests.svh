// FUSE STATUS BASE
// FUSE_STATUS and FUSE_VERIFY as the specification gives them after each end of a load or a
// programming, kept from what the test has done. A record count of -1 is not checked.
class amb_fuse_status_base extends amb_online_test_base;
  amb_repair_t states[];
  bit [31:0] image[$];
  int unsigned n;  // records
  amb_fuse_state_e want_state;
  amb_fuse_err_e want_err;
  int want_records;
  bit want_programmed;
  logic [31:0] want_verify;

  function void model_load(amb_fuse_state_e state, amb_fuse_err_e err, int records);
    want_state = state;
    want_err = err;
    want_records = records;
  endfunction

  // A core reset clears both registers, then the power-up load ends
  function void model_reset_load(amb_fuse_state_e state, amb_fuse_err_e err, int records);
    want_programmed = 1'b0;
    want_verify = '0;
    model_load(state, err, records);
  endfunction

  // The state stays, the programmed bit is set by a success only
  function void model_program(amb_fuse_err_e err, int unsigned records, int verify_at);
    want_err = err;
    want_records = int'(records);
    if (err == FUSE_ERR_NONE) want_programmed = 1'b1;
    want_verify = verify_at >= 0 ? 32'h8000_0000 | 32'(verify_at) : '0;
  endfunction

  // Records written by a programming that failed the read-back of fuse word first: a record
  // counts itself, the CRC word and the header follow all n
  function int unsigned verify_records(int unsigned first);
    return (first >= 1 && first <= n) ? first : n;
  endfunction

  // Records written by a programming that found fuse word set not blank: those before it
  function int unsigned set_word_records(int unsigned word);
    if (word == 0) return 0;
    return (word <= n) ? word - 1 : n;
  endfunction

  // Every field and the unlisted bits, STATUS's copy of the state and busy, and FUSE_VERIFY
  task automatic expect_status(string what);
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] mask;
    want = 32'(want_state) | (32'(want_programmed) << 3) | (32'(want_err) << 4);
    mask = '1;
    if (want_records >= 0) want |= 32'(want_records) << 16;
    else mask[25:16] = '0;
    reg_read(REG_FUSE_STATUS, value);
    check((value & mask) == want, {
          $sformatf("%s: FUSE_STATUS 0x%08h, expected 0x%08h", what, value, want),
          $sformatf(" (state %s, busy 0, programmed %0b, error %0d, %0d records, other bits 0)",
                    want_state.name(), want_programmed, want_err, want_records)});
    reg_read(REG_STATUS, value);
    check(value[9:8] == want_state && !value[10], $sformatf(
          "%s: STATUS 0x%08h, expected FUSE_STATE %0d and FUSE_BUSY 0", what, value, want_state));
    reg_expect(REG_FUSE_VERIFY, want_verify, '1, VIA_APB, $sformatf("FUSE_VERIFY %s", what));
  endtask

  // Random states and their image, from the model
  function void make_image(bit full);
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], full);
    amb_fuse_image::encode(map, states, image);
    n = image.size() - 2;
    info($sformatf("image of %0d records", n));
  endfunction

  // Load the image at a core reset (at power-up when first) so that the chain holds it
  task automatic load_image(bit first);
    env.fuse_blank();
    env.fuse_burn(image);
    if (first) power_up_measure(4096 + 64);
    else core_reset_measure(4096 + 64);
    model_reset_load(FUSE_APPLIED, FUSE_ERR_NONE, n);
    expect_status("image loaded");
  endtask

  // FUSE_LOAD of a blank array: the state becomes blank, the chain keeps the active state
  task automatic load_blank(string what);
    env.fuse_blank();
    command(CMD_FUSE_LOAD);
    check(!last_err, $sformatf("%s: FUSE_LOAD rejected", what));
    wait_fuse_idle(5000, what);
    model_load(FUSE_BLANK, FUSE_ERR_NONE, 0);
    expect_status(what);
  endtask

  task automatic program_once(string what);
    reg_write_ok(REG_INT_STATUS, '1);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_FUSE_ERR);
    amb_fuse_backdoor::log.delete();
    command(CMD_FUSE_PROGRAM);
    check(!last_err, $sformatf("%s: FUSE_PROGRAM rejected", what));
    wait_fuse_idle(50000, what);
  endtask

  task automatic set_faults(bit [31:0] fail[int unsigned]);
    amb_fuse_faults::clear();
    foreach (fail[w]) amb_fuse_faults::set(w, fail[w]);
    fuse_faults_sync(env.vif);
  endtask

  // A random bit that word sets
  function int unsigned set_bit(bit [31:0] word, int unsigned lo = 0, int unsigned hi = 31);
    int unsigned bits[$];
    for (int unsigned b = lo; b <= hi; b++) if (word[b]) bits.push_back(b);
    if (bits.size() == 0) begin
      error($sformatf("word 0x%08h sets no bit in %0d to %0d", word, lo, hi));
      return lo;
    end
    return bits[$urandom_range(bits.size() - 1)];
  endfunction
endclass

// FUSE PROGRAMMING VERIFY
// An image with every spare in use is loaded, the array is blanked behind the controller's back,
// and bits of some words are made to fail to program (they stay 0). FUSE_PROGRAM must stop at the
// first word in programming order (records 1 to n, the CRC word n + 1, the header 0) that reads
// back wrong, with FUSE_ERR_VERIFY, FUSE_VERIFY naming the word, INT_FUSE_ERR and the interrupt,
// and no header unless the header itself failed. A programming of the blank array without faults
// then succeeds and clears FUSE_VERIFY. After each end, every field of FUSE_STATUS and FUSE_VERIFY
// must be as the specification gives them. Before the failure the test sets them apart from what
// the failure leaves (a blank array loaded, or the image programmed). Finally the failed contents
// are put back and a core reset loads them: the load ends as the model decodes the array, releases
// functional ready within its limit and applies nothing. The CRC-preserving failure is also
// loaded under a valid header, as a programming without read-back would leave it: the load must
// apply the repair that the model decodes, which is not the one captured.
typedef enum {
  VERIFY_RECORD_BIT,  // one bit of one record word
  VERIFY_CRC_ESCAPE,  // bits over record words whose loss leaves the CRC-32 unchanged
  VERIFY_CRC_WORD,  // one bit of the CRC word
  VERIFY_HEADER  // one bit of the magic, then one bit of the record count
} amb_verify_case_e;

// What FUSE_STATUS holds before the failing programming
typedef enum {
  VERIFY_AFTER_BLANK_LOAD,  // state blank, no records, not programmed
  VERIFY_AFTER_PROGRAM  // the image programmed: n records, programmed
} amb_verify_prep_e;

class amb_test_fuse_verify extends amb_fuse_status_base;
  amb_verify_case_e kind;

  function new(amb_verify_case_e kind);
    manual_power = 1'b1;
    this.kind = kind;
  endfunction

  // Value bits set in the records whose loss leaves the CRC-32 over the header and the records as
  // it was. Entry indices stay whole, so the records still pass the load's checks. The CRC is
  // affine, so a set of bit flips keeps it when the XOR of their single-flip syndromes is 0.
  // Candidates are reduced in random order against a basis of syndromes until one reduces to 0;
  // its combination is the failure.
  function void crc_escape(output bit [31:0] fail[int unsigned]);
    bit [31:0] words[$];
    bit [31:0] base;
    int unsigned cand_word[$];
    int unsigned cand_bit[$];
    bit [31:0] basis_vec[32];
    bit basis_used[32];
    bit basis_combo[32][];
    fail.delete();
    for (int unsigned w = 0; w <= n; w++) words.push_back(image[w]);
    base = amb_fuse_image::crc32(words);
    for (int unsigned w = 1; w <= n; w++)
      for (int unsigned b = 0; b < FUSE_REC_ENTRY; b++)
        if (image[w][b]) begin
          cand_word.push_back(w);
          cand_bit.push_back(b);
        end
    // Random order
    for (int i = cand_word.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      int unsigned tw = cand_word[i];
      int unsigned tb = cand_bit[i];
      cand_word[i] = cand_word[j];
      cand_bit[i] = cand_bit[j];
      cand_word[j] = tw;
      cand_bit[j] = tb;
    end
    foreach (basis_used[k]) basis_used[k] = 1'b0;
    foreach (cand_word[i]) begin
      bit [31:0] vec;
      bit combo[];
      bit [31:0] flipped[$];
      flipped = words;
      flipped[cand_word[i]][cand_bit[i]] = 1'b0;
      vec = amb_fuse_image::crc32(flipped) ^ base;
      combo = new[cand_word.size()];
      combo[i] = 1'b1;
      for (int k = 31; k >= 0; k--) begin
        if (!vec[k]) continue;
        if (!basis_used[k]) break;
        vec ^= basis_vec[k];
        foreach (combo[m]) combo[m] ^= basis_combo[k][m];
      end
      if (vec == 0) begin
        foreach (combo[m])
          if (combo[m])
            fail[cand_word[m]] = (fail.exists(cand_word[m]) ? fail[cand_word[m]] : '0) |
                (32'h1 << cand_bit[m]);
        return;
      end
      for (int k = 31; k >= 0; k--)
        if (vec[k]) begin
          basis_used[k] = 1'b1;
          basis_vec[k] = vec;
          basis_combo[k] = combo;
          break;
        end
    end
    error($sformatf("no CRC-preserving failure among %0d set bits", cand_word.size()));
  endfunction

  // The header is written once, after every other word of the image was written and read back
  function void check_header_last(string what);
    int header_at = -1;
    int headers = 0;
    foreach (amb_fuse_backdoor::log[i])
      if (amb_fuse_backdoor::log[i].write && amb_fuse_backdoor::log[i].addr == 0) begin
        header_at = i;
        headers++;
      end
    check(headers == 1, $sformatf("%s: the header was written %0d times", what, headers));
    for (int unsigned w = 1; w <= n + 1; w++) begin
      int written_at = -1;
      bit read_back = 1'b0;
      foreach (amb_fuse_backdoor::log[i]) begin
        amb_fuse_txn_t t = amb_fuse_backdoor::log[i];
        if (t.addr != w) continue;
        if (t.write) written_at = i;
        else if (written_at >= 0 && i < header_at) read_back = 1'b1;
      end
      check(written_at >= 0 && written_at < header_at && read_back, $sformatf(
            "%s: fuse word %0d not written and read back before the header", what, w));
    end
  endfunction

  // FUSE_STATUS set up by prep, one programming with the failure, its checks, the clean
  // programming, and the load of the failed contents
  task automatic verify_case(bit [31:0] fail[int unsigned], amb_verify_prep_e prep, string what);
    int unsigned first;
    bit [31:0] fuse[];
    bit [31:0] failed[];
    amb_repair_t decoded[];
    amb_fuse_err_e err;
    int unsigned records;
    amb_fuse_state_e load_state;
    bit header_failed = fail.exists(0);

    // First failing word in programming order
    first = 0;
    begin
      bit found = 1'b0;
      for (int unsigned w = 1; w <= n + 1 && !found; w++)
        if (fail.exists(w) && (image[w] & fail[w]) != 0) begin
          first = w;
          found = 1'b1;
        end
      if (!found) check(header_failed && (image[0] & fail[0]) != 0,
                        $sformatf("%s: the failure clears no bit of the image", what));
    end
    foreach (fail[w]) info($sformatf("%s: word %0d (0x%08h) loses bits 0x%08h", what, w, image[w],
                                     fail[w]));
    info($sformatf("%s: first failing word %0d of %0d", what, first, n + 2));

    // The state, record count and programmed bit before
    if (prep == VERIFY_AFTER_PROGRAM) begin
      env.fuse_blank();
      amb_fuse_faults::clear();
      fuse_faults_sync(env.vif);
      program_once({what, ", programmed first"});
      model_program(FUSE_ERR_NONE, n, -1);
      expect_status({what, ", programmed first"});
    end else begin
      load_blank({what, ", blank array loaded first"});
    end

    env.fuse_blank();
    set_faults(fail);
    program_once(what);

    // Registers and interrupt
    model_program(FUSE_ERR_VERIFY, verify_records(first), int'(first));
    expect_status(what);
    expect_int(INT_FUSE_ERR, 1'b1, what);
    wait_clk(2);
    check(env.vif.irq === 1'b1, $sformatf("%s: irq low with INT_FUSE_ERR set and enabled", what));
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_FUSE_ERR);
    wait_clk(2);
    check(env.vif.irq === 1'b0, $sformatf("%s: irq high after INT_FUSE_ERR was cleared", what));

    // Array: words before the failing one as in the image, the failing word without its lost
    // bits, later words blank (the record count says none was written), no header unless the
    // header failed
    env.fuse_read(fuse);
    failed = fuse;
    for (int unsigned w = 0; w < FUSE_WORDS; w++) begin
      bit [31:0] want = w < image.size() ? image[w] & ~(fail.exists(w) ? fail[w] : '0) : '0;
      bit ok;
      if (header_failed) ok = fuse[w] == want;
      else if (w == 0) ok = fuse[w] == 0;
      else if (w < first) ok = fuse[w] == image[w];
      else if (w == first) ok = fuse[w] == want;
      else ok = fuse[w] == 0;
      check(ok, $sformatf("%s: fuse word %0d holds 0x%08h, image 0x%08h, lost bits 0x%08h", what,
                          w, fuse[w], w < image.size() ? image[w] : 0,
                          fail.exists(w) ? fail[w] : 0));
    end
    begin
      bit header_written = 1'b0;
      bit first_read_back = 1'b0;
      int last_write = -1;
      foreach (amb_fuse_backdoor::log[i]) begin
        amb_fuse_txn_t t = amb_fuse_backdoor::log[i];
        if (t.write && t.addr == 0) header_written = 1'b1;
        if (t.write && t.addr == first) last_write = i;
        if (!t.write && t.addr == first && last_write >= 0) first_read_back = 1'b1;
      end
      if (header_failed) check(header_written, $sformatf("%s: the header was not written", what));
      else check(!header_written, $sformatf("%s: the header was written", what));
      check(first_read_back, $sformatf("%s: fuse word %0d not read back after its write", what,
                                       first));
    end

    // A clean programming of the blank array clears FUSE_VERIFY and writes the image
    env.fuse_blank();
    amb_fuse_faults::clear();
    fuse_faults_sync(env.vif);
    program_once({what, ", faults cleared"});
    model_program(FUSE_ERR_NONE, n, -1);
    expect_status({what, ", faults cleared"});
    check_header_last({what, ", faults cleared"});
    expect_int(INT_FUSE_ERR, 1'b0, {what, ", faults cleared"});
    env.fuse_read(fuse);
    for (int unsigned w = 0; w < FUSE_WORDS; w++)
      check(fuse[w] == (w < image.size() ? image[w] : 0), $sformatf(
            "%s, faults cleared: fuse word %0d holds 0x%08h, image 0x%08h", what, w, fuse[w],
            w < image.size() ? image[w] : 0));
    reg_write_ok(REG_INT_ENABLE, 0);

    // The failed contents at the next power-up load
    env.fuse_blank();
    begin
      bit [31:0] words[$];
      foreach (failed[w]) words.push_back(failed[w]);
      env.fuse_burn(words);
    end
    load_state = amb_fuse_image::decode(map, failed, decoded, err, records);
    info($sformatf("%s: the model loads the failed array as %s, error %0d", what,
                   load_state.name(), err));
    if (header_failed)
      check(load_state == FUSE_CORRUPT || load_state == FUSE_BLANK, $sformatf(
            "%s: the model loads a failed header as %s", what, load_state.name()));
    else
      check(load_state == FUSE_BLANK, $sformatf(
            "%s: the model loads the array without a header as %s", what, load_state.name()));
    core_reset_measure(load_state == FUSE_BLANK ? 19 : 4096 + 3);
    model_reset_load(load_state, err, load_state == FUSE_BLANK ? 0 : -1);
    expect_status({what, ", next load"});
    expect_int(INT_FUSE_ERR, load_state == FUSE_CORRUPT, {what, ", next load"});
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t empty = '0;
      expect_active(c, empty, 1'b1, {what, ", next load"});
    end
  endtask

  // The array that a programming without read-back would leave: the lost value bits under a valid
  // header. Its CRC matches and its records pass their checks, so the load applies a repair other
  // than the one captured, and releases functional ready within its limit.
  task automatic load_unverified(bit [31:0] fail[int unsigned]);
    string what = "CRC-preserving record bits under a header";
    bit [31:0] fuse[];
    bit [31:0] words[$];
    amb_repair_t decoded[];
    amb_fuse_err_e err;
    int unsigned records;
    amb_fuse_state_e state;
    fuse = new[FUSE_WORDS];
    foreach (image[w]) begin
      fuse[w] = image[w] & ~(fail.exists(w) ? fail[w] : '0);
      words.push_back(fuse[w]);
    end
    state = amb_fuse_image::decode(map, fuse, decoded, err, records);
    info($sformatf("%s: the model loads it as %s, error %0d", what, state.name(), err));
    check(state == FUSE_APPLIED, $sformatf("%s: the model loads it as %s, error %0d", what,
                                           state.name(), err));
    begin
      int unsigned changed = 0;
      foreach (decoded[c]) if (decoded[c] != states[c]) changed++;
      check(changed != 0, $sformatf("%s: the model decodes the captured repair", what));
      info($sformatf("%s: %0d collars load another repair", what, changed));
    end
    env.fuse_blank();
    env.fuse_burn(words);
    core_reset_measure(4096 + 3);
    model_reset_load(state, err, state == FUSE_APPLIED ? int'(n) : -1);
    expect_status(what);
    expect_int(INT_FUSE_ERR, state == FUSE_CORRUPT, what);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t want = '0;
      if (state == FUSE_APPLIED) want = decoded[c];
      expect_active(c, want, 1'b1, what);
    end
  endtask

  virtual task run();
    bit [31:0] fail[int unsigned];
    make_image(1'b1);
    load_image(1'b1);
    case (kind)
      VERIFY_RECORD_BIT: begin
        int unsigned w = $urandom_range(n, 1);
        fail[w] = 32'h1 << set_bit(image[w]);
        verify_case(fail, VERIFY_AFTER_BLANK_LOAD, "one record bit");
      end
      VERIFY_CRC_ESCAPE: begin
        bit [31:0] words[$];
        bit [31:0] readback[$];
        int unsigned lost = 0;
        crc_escape(fail);
        for (int unsigned w = 0; w <= n; w++) begin
          words.push_back(image[w]);
          readback.push_back(image[w] & ~(fail.exists(w) ? fail[w] : '0));
          if (fail.exists(w)) lost += $countones(image[w] & fail[w]);
        end
        check(lost >= 2 && fail.size() >= 2 &&
              amb_fuse_image::crc32(readback) == amb_fuse_image::crc32(words), $sformatf(
              "the CRC-preserving failure loses %0d bits in %0d words and changes the CRC", lost,
              fail.size()));
        info($sformatf("%0d bits over %0d record words leave the CRC 0x%08h", lost, fail.size(),
                       amb_fuse_image::crc32(readback)));
        verify_case(fail, VERIFY_AFTER_PROGRAM, "CRC-preserving record bits");
        load_unverified(fail);
      end
      VERIFY_CRC_WORD: begin
        fail[n+1] = 32'h1 << set_bit(image[n+1]);
        verify_case(fail, VERIFY_AFTER_BLANK_LOAD, "one CRC bit");
      end
      default: begin
        fail[0] = 32'h1 << set_bit(image[0], 16, 31);
        verify_case(fail, VERIFY_AFTER_PROGRAM, "one header magic bit");
        load_image(1'b0);
        fail.delete();
        fail[0] = 32'h1 << set_bit(image[0], 0, 15);
        verify_case(fail, VERIFY_AFTER_BLANK_LOAD, "one header count bit");
      end
    endcase
  endtask
endclass

// FUSE_STATUS AFTER THE OTHER ENDS OF A PROGRAMMING
// From an image loaded at power-up: a FUSE_LOAD of the blank array, a programming that succeeds,
// programmings stopped by a set header, record and CRC word, one stopped by a record that reads
// back wrong, a FUSE_PROGRAM rejected while online test runs, and a core reset in the middle of a
// programming, also read while that programming runs. After each, every field of FUSE_STATUS and
// FUSE_VERIFY must be as the specification gives them.
class amb_test_fuse_verify_status extends amb_fuse_status_base;
  function new();
    manual_power = 1'b1;
  endfunction

  // A word of the image area set before the programming: no write from it on, no header
  task automatic set_word_case(int unsigned word, string what);
    bit [31:0] one[$];
    bit [31:0] fuse[];
    one.push_back(32'h1 << $urandom_range(31));
    env.fuse_blank();
    env.fuse_burn(one, word);
    program_once(what);
    model_program(FUSE_ERR_NOT_BLANK, set_word_records(word), -1);
    expect_status(what);
    expect_int(INT_FUSE_ERR, 1'b1, what);
    foreach (amb_fuse_backdoor::log[i]) begin
      amb_fuse_txn_t t = amb_fuse_backdoor::log[i];
      if (t.write)
        check(t.addr != 0 && t.addr < word, $sformatf("%s: fuse word %0d written, word %0d is set",
                                                      what, t.addr, word));
    end
    env.fuse_read(fuse);
    check(fuse[word] == one[0], $sformatf("%s: the set word %0d holds 0x%08h, was 0x%08h", what,
                                          word, fuse[word], one[0]));
  endtask

  virtual task run();
    bit [31:0] fuse[];
    make_image(1'b0);
    check(n >= 2, $sformatf("the random image has %0d records, the cases need 2", n));
    load_image(1'b1);

    // Success after a blank load: the state stays blank
    load_blank("blank array loaded");
    program_once("programming");
    model_program(FUSE_ERR_NONE, n, -1);
    expect_status("programming");
    expect_int(INT_FUSE_ERR, 1'b0, "programming");
    env.fuse_read(fuse);
    foreach (image[w])
      check(fuse[w] == image[w], $sformatf("programmed word %0d is 0x%08h, the image has 0x%08h",
                                           w, fuse[w], image[w]));

    // A set word stops it
    set_word_case(0, "header word set");
    set_word_case($urandom_range(n, 1), "record word set");
    set_word_case(n + 1, "CRC word set");

    // A record that reads back wrong, then a FUSE_PROGRAM rejected while online test runs
    begin
      bit [31:0] fail[int unsigned];
      int unsigned k = $urandom_range(n, 1);
      fail[k] = 32'h1 << set_bit(image[k]);
      env.fuse_blank();
      set_faults(fail);
      program_once("record read back wrong");
      model_program(FUSE_ERR_VERIFY, verify_records(k), int'(k));
      expect_status("record read back wrong");
      amb_fuse_faults::clear();
      fuse_faults_sync(env.vif);
    end
    online_config(16, 4, 64'h1);
    online_start();
    amb_fuse_backdoor::log.delete();
    command(CMD_FUSE_PROGRAM);
    check(last_err, "FUSE_PROGRAM taken while online test is enabled");
    wait_clk(64);
    expect_status("FUSE_PROGRAM rejected");
    check(amb_fuse_backdoor::log.size() == 0, $sformatf(
          "the rejected FUSE_PROGRAM made %0d fuse requests", amb_fuse_backdoor::log.size()));
    online_stop();

    // A core reset after a random number of record writes
    begin
      int unsigned cut = $urandom_range(n, 1);
      int unsigned writes = 0;
      int unsigned waited = 0;
      amb_repair_t decoded[];
      amb_fuse_err_e err;
      int unsigned records;
      amb_fuse_state_e state;
      env.fuse_blank();
      amb_fuse_backdoor::log.delete();
      command(CMD_FUSE_PROGRAM);
      check(!last_err, "FUSE_PROGRAM rejected before the reset");
      while (writes < cut && waited < 50000) begin
        @(negedge env.vif.clk);
        waited++;
        writes = 0;
        foreach (amb_fuse_backdoor::log[i]) if (amb_fuse_backdoor::log[i].write) writes++;
      end
      check(writes >= cut, $sformatf("%0d fuse writes in %0d cycles, the reset waits for %0d",
                                     writes, waited, cut));
      // Busy, FUSE_VERIFY cleared at the start, the other fields as before
      begin
        logic [31:0] value;
        logic [31:0] want;
        want = 32'(want_state) | 32'h4 | (32'(want_programmed) << 3) | (32'(want_err) << 4) |
            (32'(want_records) << 16);
        reg_read(REG_FUSE_STATUS, value);
        check(value == want, $sformatf("FUSE_STATUS 0x%08h during a programming, expected 0x%08h",
                                       value, want));
        reg_expect(REG_FUSE_VERIFY, 0, '1, VIA_APB, "FUSE_VERIFY during a programming");
      end
      info($sformatf("core reset after %0d fuse writes", writes));
      core_reset_measure(4096 + 64);
      env.fuse_read(fuse);
      state = amb_fuse_image::decode(map, fuse, decoded, err, records);
      check(fuse[0] == 0 && state == FUSE_BLANK, $sformatf(
            "programming cut short left header 0x%08h, the model loads it as %s", fuse[0],
            state.name()));
      model_reset_load(state, err, int'(records));
      expect_status("core reset during a programming");
    end
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_fuse_test_create(string name);
  case (name)
    "fuse_verify_record": begin
      amb_test_fuse_verify test = new(VERIFY_RECORD_BIT);
      return test;
    end
    "fuse_verify_crc_escape": begin
      amb_test_fuse_verify test = new(VERIFY_CRC_ESCAPE);
      return test;
    end
    "fuse_verify_crc_word": begin
      amb_test_fuse_verify test = new(VERIFY_CRC_WORD);
      return test;
    end
    "fuse_verify_header": begin
      amb_test_fuse_verify test = new(VERIFY_HEADER);
      return test;
    end
    "fuse_verify_status": begin
      amb_test_fuse_verify_status test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
