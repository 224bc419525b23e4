// STATUS READ BACK TO BACK AROUND A TAP COMMAND
class amb_test_status_poll_tap_cmd extends amb_access_test;
  localparam int unsigned PHASES = 3;
  localparam int unsigned TAIL_READS = 4;  // reads after the first one showing the end
  localparam int unsigned WAIT_LIMIT = 64;  // wait states of one read
  localparam int unsigned REPORT_LIMIT = 4;  // mismatches reported per trial

  typedef struct {
    longint unsigned cycle;
    logic [31:0] value;
    logic err;
  } status_read_t;

  typedef struct {
    string what;  // case name for the messages
    amb_cmd_e cmd;
    logic [31:0] prior;
    logic [31:0] busy;
    logic [31:0] ended;
    longint unsigned bound;  // cycles the stream may take
  } poll_case_t;

  // TAP scan timing, taken once: Update-DR falling edge after the TCK rising edge that a trial
  // starts from, and the core clock period
  longint unsigned update_delay_ps;
  longint unsigned clk_period_ps;

  // Test state the expected STATUS words are formed from
  logic [1:0] fuse_state;
  bit done;
  bit pass;
  bit keyon_done;
  bit keyon_pass;

  status_read_t reads[$];
  bit tap_done;
  bit stream_done;
  bit stream_busy_seen;
  bit stream_end_seen;
  longint unsigned stream_start;
  longint unsigned irq_cycle;  // first cycle of the trial with irq high
  int unsigned first_cycle_hits;  // trials of a case with a read in the first BUSY cycle

  function logic [31:0] status_word(input bit busy, input bit done_bit, input bit pass_bit,
                                    input bit keyon_active, input bit keyon_done_bit,
                                    input bit keyon_pass_bit);
    logic [31:0] value = '0;
    value[ST_BUSY] = busy;
    value[ST_DONE] = done_bit;
    value[ST_PASS] = pass_bit;
    value[ST_KEYON_ACTIVE] = keyon_active;
    value[ST_KEYON_DONE] = keyon_done_bit;
    value[ST_KEYON_PASS] = keyon_pass_bit;
    value[ST_FUSE_STATE+:2] = fuse_state;
    return value;
  endfunction

  function logic [31:0] idle_word();
    return status_word(1'b0, done, pass, 1'b0, keyon_done, keyon_pass);
  endfunction

  // Group with the shallowest deepest collar
  function int unsigned small_group();
    int unsigned best = 0;
    int unsigned best_depth = 0;
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) begin
      int unsigned depth = 0;
      for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (int'(cfg.shape[c].group) == g && int'(cfg.shape[c].words) > depth)
        depth = int'(cfg.shape[c].words);
      if (depth != 0 && (best_depth == 0 || depth < best_depth)) begin
        best = g;
        best_depth = depth;
      end
    end
    return best;
  endfunction

  // The model's verdict on March C- in repaired mode over the collars of one group, or of all
  // collars for a key-on test
  function bit predict_pass(input int group);
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (group >= 0 && int'(cfg.shape[c].group) != group) continue;
      if (predict_fail(c, MODE_REPAIRED)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // CALIBRATION
  task automatic calibrate();
    amb_tap_cap_t cap;
    longint unsigned anchor;
    longint unsigned fall;
    longint unsigned first;
    @(posedge env.vif.clk);
    first = $time;
    @(posedge env.vif.clk);
    clk_period_ps = $time - first;
    env.tap.select_access();
    @(posedge env.vif.tck);
    anchor = $time;
    fork
      begin
        @(env.tap.updated);
        @(negedge env.vif.tck);
        fall = $time;
      end
      env.tap.access_scan(1'b0, 1'b0, '0, '0, cap);
    join
    update_delay_ps = fall - anchor;
    check(!cap.ready && !cap.rejected && !cap.lost, $sformatf(
          "capture-only scan ahead of the trials shows 0x%015h", cap.raw));
    info($sformatf(
         "Update-DR falls %0d ps after the TCK edge a scan starts from, clk period %0d ps",
         update_delay_ps,
         clk_period_ps
         ));
  endtask

  // READ STREAM
  // Each setup phase follows the access phase of the read before it, with nothing in between
  task automatic stream(input longint unsigned bound);
    int unsigned tail = 0;
    longint unsigned tap_done_cycle = 0;
    @(negedge env.vif.clk);
    stream_start = env.vif.cycle;
    forever begin
      status_read_t read;
      int unsigned  waits = 0;
      if (reads.size() != 0) @(negedge env.vif.clk);
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = 1'b0;
      env.vif.paddr = REG_STATUS;
      env.vif.pwdata = $urandom;
      env.vif.pstrb = '0;
      env.vif.pprot = 3'($urandom);
      @(negedge env.vif.clk);
      env.vif.penable = 1'b1;
      forever begin
        #1;
        if (env.vif.pready === 1'b1) break;
        waits++;
        if (waits > WAIT_LIMIT) break;
        @(negedge env.vif.clk);
      end
      read.cycle = env.vif.cycle;
      read.value = env.vif.prdata;
      read.err   = env.vif.pslverr;
      if (waits > WAIT_LIMIT) begin
        error($sformatf("STATUS read with PREADY low for %0d cycles", waits));
        break;
      end
      reads.push_back(read);
      if (read.value[ST_BUSY] === 1'b1) stream_busy_seen = 1'b1;
      else if (stream_busy_seen) stream_end_seen = 1'b1;
      if (stream_end_seen) tail++;
      if (tap_done && tap_done_cycle == 0) tap_done_cycle = env.vif.cycle;
      if (tap_done && tail > TAIL_READS) break;
      // A rejected command never shows BUSY
      if (tap_done && !stream_busy_seen && env.vif.cycle - tap_done_cycle > 300) break;
      if (env.vif.cycle - stream_start > bound) break;
    end
    @(negedge env.vif.clk);
    env.apb.idle_pins();
  endtask

  // ONE TRIAL
  // The stream starts lead - phase cycles ahead of the Update-DR falling edge of the start scan.
  // A read takes three cycles, so three phases put a read into every cycle after Update-DR.
  task automatic trial(input poll_case_t pc, input int unsigned phase);
    amb_tap_cap_t prior;
    amb_tap_cap_t cap;
    longint unsigned anchor;
    longint unsigned update_cycle;
    longint unsigned update_time = 0;
    longint unsigned lead;
    longint unsigned delay;
    int state = 0;  // 0 before the accept, 1 running, 2 ended
    int unsigned mismatches = 0;
    int unsigned before_reads = 0;
    int unsigned running_reads = 0;
    int unsigned after_reads = 0;
    longint last_before = 0;
    longint first_busy = 0;
    longint last_busy = 0;
    longint first_after = 0;
    logic [31:0] cycles_reg;
    longint end_offset = 0;
    longint accept_offset = 0;
    string cycles_name;
    string stim;
    string window;

    stim = $sformatf("%s, phase %0d", pc.what, phase);
    reads.delete();
    tap_done = 1'b0;
    stream_done = 1'b0;
    stream_busy_seen = 1'b0;
    stream_end_seen = 1'b0;
    irq_cycle = 0;

    // INT_DONE of the earlier test cleared, so that irq marks the end cycle of this one
    reg_write_ok(REG_INT_STATUS, 32'hFF);
    wait_clk(2);
    check(env.vif.irq === 1'b0, $sformatf("%s: irq %b with INT_STATUS cleared", stim, env.vif.irq));
    env.tap.select_access();
    lead = update_delay_ps / clk_period_ps - 2;
    @(posedge env.vif.tck);
    anchor = $time;
    fork
      begin
        fork
          begin
            @(env.tap.updated);
            @(negedge env.vif.tck);
            update_cycle = env.vif.cycle;
            update_time  = $time;
          end
        join_none
        env.tap.access_scan(1'b1, 1'b1, REG_CMD, 32'(pc.cmd), prior, 1'b1);
        env.tap.access_poll(cap);
        tap_done = 1'b1;
      end
      begin
        // One rising clk edge between the wait and the first setup phase, wherever the wait ends
        delay = update_delay_ps - (lead - longint'(phase)) * clk_period_ps;
        #(delay);
        @(posedge env.vif.clk);
        stream(pc.bound);
        stream_done = 1'b1;
      end
      while (!stream_done) begin
        @(negedge env.vif.clk);
        if (env.vif.irq === 1'b1 && irq_cycle == 0) irq_cycle = env.vif.cycle;
      end
    join

    // Scan timing as calibrated, so that each phase moves the stream by one cycle
    check(update_time == anchor + update_delay_ps, $sformatf(
          "%s: Update-DR fell %0d ps after the trial's TCK edge, calibrated %0d ps",
          stim,
          update_time - anchor,
          update_delay_ps
          ));
    check(update_cycle - stream_start == lead - phase - 1, $sformatf(
          "%s: the read stream started %0d cycles ahead of Update-DR, intended %0d",
          stim,
          update_cycle - stream_start,
          lead - phase - 1
          ));
    check(!prior.ready && !prior.rejected && !prior.lost, $sformatf(
          "%s: capture ahead of the CMD write shows 0x%015h", stim, prior.raw));
    check(cap.ready && !cap.error && !cap.rejected && !cap.lost, $sformatf(
          "%s: TAP write of command %0d to CMD captured 0x%015h, expected ready 1, error 0",
          stim,
          pc.cmd,
          cap.raw
          ));

    // Every read against the state it may show
    foreach (reads[i]) begin
      longint offset = longint'(reads[i].cycle) - longint'(update_cycle);
      logic [31:0] value = reads[i].value;
      string expected = "";
      bit ok;
      amb_report::checks++;
      if (reads[i].err !== 1'b0)
        error($sformatf(
              "%s: APB read #%0d of STATUS, completing %0d cycles after the Update-DR of the TAP's CMD write, answered PSLVERR",
              stim,
              i,
              offset
              ));
      if (state == 0 && value[ST_BUSY] === 1'b1) begin
        state = 1;
        first_busy = offset;
      end else if (state == 1 && value[ST_BUSY] !== 1'b1) begin
        state = 2;
        first_after = offset;
      end
      case (state)
        0: begin
          ok = value === pc.prior;
          expected = $sformatf("0x%08h before the accept or 0x%08h after it", pc.prior, pc.busy);
          before_reads++;
          last_before = offset;
        end
        1: begin
          ok = value === pc.busy;
          expected = $sformatf(
              "0x%08h while it runs (BUSY first seen %0d cycles after Update-DR)",
              pc.busy,
              first_busy
          );
          running_reads++;
          last_busy = offset;
        end
        default: begin
          ok = value === pc.ended;
          expected = $sformatf(
              "0x%08h once it has ended (BUSY 0 first seen %0d cycles after Update-DR)",
              pc.ended,
              first_after
          );
          after_reads++;
        end
      endcase
      amb_report::checks++;
      if (!ok) begin
        mismatches++;
        if (mismatches <= REPORT_LIMIT)
          error($sformatf(
                "%s: APB read #%0d of STATUS, completing %0d cycles after the Update-DR of the TAP's CMD write, returned 0x%08h, expected %s",
                stim,
                i,
                offset,
                value,
                expected
                ));
      end
    end
    if (mismatches > REPORT_LIMIT)
      error($sformatf(
            "%s: %0d STATUS reads in all differ from the expected states", stim, mismatches));
    check(before_reads != 0, $sformatf(
          "%s: no STATUS read showed the state before the accept (first read 0x%08h)",
          stim,
          reads.size() != 0 ? reads[0].value : 32'hx
          ));
    check(running_reads != 0, $sformatf("%s: no STATUS read in %0d showed BUSY", stim, reads.size()
          ));
    check(after_reads != 0, $sformatf(
          "%s: no STATUS read showed the end of the run within %0d cycles", stim, pc.bound));

    // irq rises in E + 1. The command completed in A = E - 1 - RUN_CYCLES (or KEYON_CYCLES), and
    // STATUS reads BUSY from A + 3 up to E + 1.
    cycles_name = pc.cmd == CMD_KEYON ? "KEYON_CYCLES" : "RUN_CYCLES";
    reg_read(pc.cmd == CMD_KEYON ? REG_KEYON_CYCLES : REG_RUN_CYCLES, cycles_reg);
    check(irq_cycle != 0, $sformatf("%s: irq did not rise with INT_DONE enabled", stim));
    end_offset = longint'(irq_cycle) - longint'(update_cycle) - 1;
    accept_offset = end_offset - 1 - longint'(cycles_reg);
    if (irq_cycle != 0 && before_reads != 0 && running_reads != 0 && after_reads != 0) begin
      check(last_before <= accept_offset + 2 && first_busy >= accept_offset + 3, $sformatf(
            "%s: reads showed the state before until %0d and BUSY from %0d cycles after Update-DR, expected BUSY from %0d (irq in %0d, %s %0d)",
            stim,
            last_before,
            first_busy,
            accept_offset + 3,
            end_offset + 1,
            cycles_name,
            cycles_reg
            ));
      check(last_busy <= end_offset + 1 && first_after >= end_offset + 2, $sformatf(
            "%s: reads showed BUSY until %0d and the end from %0d cycles after Update-DR, expected the end from %0d (irq in %0d)",
            stim,
            last_busy,
            first_after,
            end_offset + 2,
            end_offset + 1
            ));
      if (first_busy == accept_offset + 3) first_cycle_hits++;
    end
    expect_err_status(0, {stim, ", after the trial"});
    window = "";
    foreach (reads[i]) begin
      longint offset = longint'(reads[i].cycle) - longint'(update_cycle);
      if (offset >= last_before - 6 && offset <= first_busy + 3)
        window = {window, $sformatf(" %0d:%0h", offset, reads[i].value)};
    end
    info($sformatf("%s: reads around the accept (cycles after Update-DR, value):%s", stim, window));
    info($sformatf(
         "%s: %0d reads, the state before until %0d, BUSY from %0d to %0d, ended from %0d cycles after Update-DR, command completed in %0d and run ended in %0d by irq and %s %0d",
         stim,
         reads.size(),
         last_before,
         first_busy,
         last_busy,
         first_after,
         accept_offset,
         end_offset,
         cycles_name,
         cycles_reg
         ));
  endtask

  // One case: its trials across the phases, each command following one with the same result
  task automatic poll_case(input poll_case_t pc);
    first_cycle_hits = 0;
    for (int unsigned phase = 0; phase < PHASES; phase++) trial(pc, phase);
    check(first_cycle_hits != 0, $sformatf(
          "%s: in none of %0d phases did a STATUS read complete in the first cycle that reads BUSY",
          pc.what,
          PHASES
          ));
  endtask

  task automatic finish_run(input string what, input bit expected);
    bit seen;
    wait_done(200000, seen);
    check(seen == expected, $sformatf("%s: PASS %0d, the model gives %0d", what, seen, expected));
    done = 1'b1;
    pass = expected;
  endtask

  virtual task run();
    poll_case_t pc;
    int unsigned group;
    int unsigned collar;
    int unsigned depth_sum = 0;
    int unsigned group_depth = 0;
    bit expected;

    group = small_group();
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      depth_sum += int'(cfg.shape[c].words);
      if (int'(cfg.shape[c].group) == group && int'(cfg.shape[c].words) > group_depth)
        group_depth = int'(cfg.shape[c].words);
    end

    // Reset state with a blank fuse array
    fuse_state = FUSE_BLANK;
    done = 1'b0;
    pass = 1'b0;
    keyon_done = 1'b0;
    keyon_pass = 1'b0;
    reg_expect(REG_STATUS, idle_word(), '1, VIA_APB, "after reset with a blank fuse array");
    reg_write_ok(REG_INT_ENABLE, 32'(1) << INT_DONE);
    calibrate();

    // RUN after a passed RUN
    set_groups(MAX_GROUPS'(1) << group);
    expected = predict_pass(group);
    check(expected, "the model fails March C- on fault-free memories");
    start_run();
    finish_run("first RUN", expected);
    pc.what  = $sformatf("RUN through the TAP after a passed RUN, group %0d", group);
    pc.cmd   = CMD_RUN;
    pc.prior = idle_word();
    pc.busy  = status_word(1'b1, 1'b0, 1'b0, 1'b0, keyon_done, keyon_pass);
    pc.ended = status_word(1'b0, 1'b1, expected, 1'b0, keyon_done, keyon_pass);
    pc.bound = 20 * longint'(group_depth) + 10000;
    poll_case(pc);

    // RUN after a failed RUN: a stuck cell in the group's first collar
    collar = 0;
    while (int'(cfg.shape[collar].group) != group) collar++;
    stuck_cell(collar);
    expected = predict_pass(group);
    check(!expected, "the model passes March C- over a stuck cell");
    start_run();
    finish_run("RUN over a stuck cell", expected);
    pc.what  = $sformatf("RUN through the TAP after a failed RUN, group %0d", group);
    pc.prior = idle_word();
    pc.busy  = status_word(1'b1, 1'b0, 1'b0, 1'b0, keyon_done, keyon_pass);
    pc.ended = status_word(1'b0, 1'b1, expected, 1'b0, keyon_done, keyon_pass);
    poll_case(pc);

    // KEYON after a passed key-on
    array_of(collar).clear_faults();
    expected = predict_pass(-1);
    check(expected, "the model fails the key-on test on fault-free memories");
    command(CMD_KEYON);
    check(!last_err, "first KEYON rejected");
    finish_run("first key-on test", expected);
    keyon_done = 1'b1;
    keyon_pass = expected;
    reg_expect(REG_STATUS, idle_word(), '1, VIA_APB, "after the first key-on test");
    pc.what  = "KEYON through the TAP after a passed key-on test";
    pc.cmd   = CMD_KEYON;
    pc.prior = idle_word();
    pc.busy  = status_word(1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    pc.ended = status_word(1'b0, 1'b1, expected, 1'b0, 1'b1, expected);
    pc.bound = 20 * longint'(depth_sum) + 10000;
    poll_case(pc);
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_status_poll_test_create(string name);
  case (name)
    "status_poll_tap_cmd": begin
      amb_test_status_poll_tap_cmd test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
