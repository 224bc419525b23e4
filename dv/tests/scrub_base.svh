// SCRUB TEST BASE
// Scrubbing is the online engine's second mode, so the scrub tests build on the online test base
// and add the mode bit and the scrub counts of the collar windows.
class amb_scrub_test_base extends amb_online_test_base;
  // Collars of the build with ECC
  function logic [63:0] ecc_collars();
    logic [63:0] which = '0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      which[c] = shape_has_ecc(cfg.shape[c]);
    return which;
  endfunction

  // ONLINE_CTRL with the mode bit set, and the mask
  task automatic scrub_config(int unsigned rate, int unsigned threshold, logic [63:0] mask);
    online_config(rate, threshold, mask);
    reg_write_ok(REG_ONLINE_CTRL, 32'(rate & 16'hFFFF) | (32'(threshold & 8'hFF) << 16) |
                 (32'h1 << ONLINE_CTRL_SCRUB));
  endtask

  // Write-backs, demand scrubs and drops of one collar's window
  task automatic scrub_counts(int unsigned c, output int unsigned writebacks,
                              output int unsigned demands, output int unsigned drops);
    logic [31:0] value;
    reg_read(window(c, WIN_SCRUB_WRITEBACKS), value);
    writebacks = value[15:0];
    reg_read(window(c, WIN_SCRUB_DEMANDS), value);
    demands = value[15:0];
    reg_read(window(c, WIN_SCRUB_DROPS), value);
    drops = value[15:0];
  endtask
endclass
