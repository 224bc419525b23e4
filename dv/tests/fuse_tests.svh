// FUSE PROGRAMMING VERIFY
// An image with every spare in use is loaded, the array is blanked behind the controller's back,
// and bits of some words are made to fail to program (they stay 0). FUSE_PROGRAM must stop at the
// first word in programming order (records 1 to n, the CRC word n + 1, the header 0) that reads
// back wrong, with FUSE_ERR_VERIFY, FUSE_VERIFY naming the word, INT_FUSE_ERR and the interrupt,
// and no header unless the header itself failed. A programming of the blank array without faults
// then succeeds and clears FUSE_VERIFY. Finally the failed contents are put back and a core reset
// loads them: the load ends as the model decodes the array, releases functional ready within
// its limit and applies nothing.
typedef enum {
  VERIFY_RECORD_BIT,  // one bit of one record word
  VERIFY_CRC_ESCAPE,  // bits over record words whose loss leaves the CRC-32 unchanged
  VERIFY_CRC_WORD,  // one bit of the CRC word
  VERIFY_HEADER  // one bit of the magic, then one bit of the record count
} amb_verify_case_e;

class amb_test_fuse_verify extends amb_repair_test_base;
  amb_verify_case_e kind;
  amb_repair_t states[];
  bit [31:0] image[$];
  int unsigned n;  // records

  function new(amb_verify_case_e kind);
    manual_power = 1'b1;
    this.kind = kind;
  endfunction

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

  // Bits set in the records whose loss leaves the CRC-32 over the header and the records as it
  // was. The CRC is affine, so a set of bit flips keeps it when the XOR of their single-flip
  // syndromes is 0. Candidates are reduced in random order against a basis of syndromes until
  // one reduces to 0; its combination is the failure.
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
      for (int unsigned b = 0; b < 32; b++)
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

  // Load the image at a core reset (at power-up when first) so that the chain holds it
  task automatic load_image(bit first);
    env.fuse_blank();
    env.fuse_burn(image);
    if (first) power_up_measure(4096 + 64);
    else core_reset_measure(4096 + 64);
    expect_fuse(FUSE_APPLIED, FUSE_ERR_NONE, n, "image loaded");
    reg_expect(REG_FUSE_VERIFY, 0, '1, VIA_APB, "FUSE_VERIFY after a load");
  endtask

  task automatic program_once(string what);
    reg_write_ok(REG_INT_STATUS, '1);
    reg_write_ok(REG_INT_ENABLE, 32'h1 << INT_FUSE_ERR);
    amb_fuse_backdoor::log.delete();
    command(CMD_FUSE_PROGRAM);
    check(!last_err, $sformatf("%s: FUSE_PROGRAM rejected", what));
    wait_fuse_idle(50000, what);
  endtask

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

  // One programming with the failure, its checks, the clean programming, and the load of the
  // failed contents
  task automatic verify_case(bit [31:0] fail[int unsigned], string what);
    int unsigned first;
    bit [31:0] fuse[];
    bit [31:0] failed[];
    logic [31:0] value;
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

    env.fuse_blank();
    amb_fuse_faults::clear();
    foreach (fail[w]) amb_fuse_faults::set(w, fail[w]);
    fuse_faults_sync(env.vif);
    program_once(what);

    // Registers and interrupt
    reg_read(REG_FUSE_STATUS, value);
    check(value[7:4] == FUSE_ERR_VERIFY && value[1:0] == FUSE_APPLIED && !value[2], $sformatf(
          "%s: FUSE_STATUS 0x%08h, expected error %0d with the state applied and not busy",
          what, value, FUSE_ERR_VERIFY));
    reg_expect(REG_FUSE_VERIFY, 32'h8000_0000 | first, '1, VIA_APB,
               $sformatf("FUSE_VERIFY %s", what));
    expect_int(INT_FUSE_ERR, 1'b1, what);
    wait_clk(2);
    check(env.vif.irq === 1'b1, $sformatf("%s: irq low with INT_FUSE_ERR set and enabled", what));
    reg_write_ok(REG_INT_STATUS, 32'h1 << INT_FUSE_ERR);
    wait_clk(2);
    check(env.vif.irq === 1'b0, $sformatf("%s: irq high after INT_FUSE_ERR was cleared", what));

    // Array: words before the failing one as in the image, the failing word without its lost
    // bits, later words blank or written, no header unless the header failed
    env.fuse_read(fuse);
    failed = fuse;
    for (int unsigned w = 0; w < FUSE_WORDS; w++) begin
      bit [31:0] want = w < image.size() ? image[w] & ~(fail.exists(w) ? fail[w] : '0) : '0;
      bit ok;
      if (header_failed) ok = fuse[w] == want;
      else if (w == 0) ok = fuse[w] == 0;
      else if (w < first) ok = fuse[w] == image[w];
      else if (w == first) ok = fuse[w] == want;
      else ok = fuse[w] == 0 || fuse[w] == want;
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
    reg_read(REG_FUSE_STATUS, value);
    check(value[7:4] == FUSE_ERR_NONE && value[3] && value[1:0] == FUSE_APPLIED, $sformatf(
          "%s, faults cleared: FUSE_STATUS 0x%08h, expected no error, programmed, state applied",
          what, value));
    reg_expect(REG_FUSE_VERIFY, 0, '1, VIA_APB, $sformatf("FUSE_VERIFY %s, faults cleared", what));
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
      check(load_state == FUSE_BLANK, $sformatf("%s: the model loads the array without a header as %s",
                                                what, load_state.name()));
    core_reset_measure(load_state == FUSE_BLANK ? 19 : 4096 + 3);
    expect_fuse(load_state, err, load_state == FUSE_BLANK ? 0 : -1, {what, ", next load"});
    expect_int(INT_FUSE_ERR, load_state == FUSE_CORRUPT, {what, ", next load"});
    reg_expect(REG_FUSE_VERIFY, 0, '1, VIA_APB, $sformatf("FUSE_VERIFY after the reset, %s", what));
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      amb_repair_t empty = '0;
      expect_active(c, empty, 1'b1, {what, ", next load"});
    end
  endtask

  virtual task run();
    bit [31:0] fail[int unsigned];
    map = new(cfg);
    states = new[cfg.num_collars];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b1);
    amb_fuse_image::encode(map, states, image);
    n = image.size() - 2;
    info($sformatf("image of %0d records", n));
    load_image(1'b1);
    case (kind)
      VERIFY_RECORD_BIT: begin
        int unsigned w = $urandom_range(n, 1);
        fail[w] = 32'h1 << set_bit(image[w]);
        verify_case(fail, "one record bit");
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
        check(lost >= 2 && amb_fuse_image::crc32(readback) == amb_fuse_image::crc32(words),
              $sformatf("the CRC-preserving failure loses %0d bits and changes the CRC", lost));
        info($sformatf("%0d bits over %0d record words leave the CRC 0x%08h", lost, fail.size(),
                       amb_fuse_image::crc32(readback)));
        verify_case(fail, "CRC-preserving record bits");
      end
      VERIFY_CRC_WORD: begin
        fail[n+1] = 32'h1 << set_bit(image[n+1]);
        verify_case(fail, "one CRC bit");
      end
      default: begin
        fail[0] = 32'h1 << set_bit(image[0], 16, 31);
        verify_case(fail, "one header magic bit");
        load_image(1'b0);
        fail.delete();
        fail[0] = 32'h1 << set_bit(image[0], 0, 15);
        verify_case(fail, "one header count bit");
      end
    endcase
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
    default: return null;
  endcase
endfunction
