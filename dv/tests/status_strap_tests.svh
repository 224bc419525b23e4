// STATUS ACROSS A STRAP START
// With keyon_req high the key-on test starts in the first cycle in which the power-up load has
// ended, so no STATUS read may show the load ended without BUSY and KEYON_ACTIVE. Each trial resets
// the core and reads STATUS back to back from just after the release to past the end of the
// key-on test, one cycle later than the trial before, so that over the trials a read completes in
// every cycle around the start and the end. Every read must be loading, the key-on test running
// with the load's final state, or the test ended. The first and last cycles that read BUSY then
// give the count that KEYON_CYCLES must equal, and the last one must be E + 1 after the keyon_done
// rise in E. One more trial writes a RUN right after the first read that shows the load ended,
// which must be rejected. Where the key-on test is long it is aborted a fixed number of cycles
// after the release, and the same checks then hold for the aborted test. The full variant runs
// the long key-on test to its end.
class amb_test_status_start_strap extends amb_test_base;
  localparam int unsigned RESET_LOW = 12;  // core cycles, more than one TCK period
  localparam int unsigned MAX_PHASES = 8;
  localparam longint ABORT_AFTER = 64;  // first running read of the first trial to the ABORT
  localparam longint EDGE = 3;  // cycles each side of the first and last BUSY cycle to cover

  typedef enum {
    READ_LOADING,
    READ_RUNNING,
    READ_ENDED,
    READ_OTHER
  } amb_read_kind_e;

  // Image under test and what the key-on test must show with it
  string image_name;
  bit [31:0] image[$];  // empty for a blank array
  amb_fuse_state_e final_state;
  bit full;  // the key-on test runs to its end, else it is aborted
  bit long_keyon = 1'b0;  // run a long key-on test to its end too
  bit pass;
  longint abort_at;  // completion cycle of the ABORT after the release, 0 until known
  longint limit;  // cycles after the release in which a trial must end

  // Reads of every trial of one image, by completion cycle after the release
  amb_read_kind_e seen_kind[longint];
  logic [31:0] seen_value[longint];
  int unsigned seen_trial[longint];
  longint end_cycle[$];  // E after the release, per trial
  logic [31:0] keyon_cycles[$];  // per trial
  longint abort_done[$];  // ABORT completion after the release, per trial
  int unsigned period;  // cycles between read completions in the first trial
  bit powered;

  // Pin rises, by cycle
  longint done_rises[$];
  longint pass_rises[$];

  function new();
    manual_power = 1'b1;
  endfunction

  // PINS
  task automatic watch_pins();
    fork
      begin
        logic done_q = 1'b0;
        logic pass_q = 1'b0;
        forever begin
          @(negedge env.vif.clk);
          if (env.vif.keyon_done === 1'b1 && done_q !== 1'b1)
            done_rises.push_back(longint'(env.vif.cycle));
          if (env.vif.keyon_pass === 1'b1 && pass_q !== 1'b1)
            pass_rises.push_back(longint'(env.vif.cycle));
          done_q = env.vif.keyon_done;
          pass_q = env.vif.keyon_pass;
        end
      end
    join_none
  endtask

  function longint rise_after(longint rises[$], longint since);
    foreach (rises[k]) if (rises[k] > since) return rises[k];
    return -1;
  endfunction

  // WORDS
  function logic [31:0] running_word();
    return (32'(1) << ST_BUSY) | (32'(1) << ST_KEYON_ACTIVE) | (32'(final_state) << ST_FUSE_STATE);
  endfunction

  function logic [31:0] ended_word();
    return (32'(1) << ST_DONE) | (32'(pass) << ST_PASS) | (32'(1) << ST_KEYON_DONE) |
        (32'(pass) << ST_KEYON_PASS) | (32'(final_state) << ST_FUSE_STATE);
  endfunction

  // FUSE_STATE loading and every other bit 0 but FUSE_BUSY, which is 1 while the load runs
  function amb_read_kind_e classify(logic [31:0] value);
    if ((value & ~(32'(1) << ST_FUSE_BUSY)) == 0) return READ_LOADING;
    if (value == running_word()) return READ_RUNNING;
    if (value == ended_word()) return READ_ENDED;
    return READ_OTHER;
  endfunction

  function string kind_text(amb_read_kind_e kind);
    case (kind)
      READ_LOADING: return "loading";
      READ_RUNNING: return "running";
      READ_ENDED: return "ended";
      default: return "other";
    endcase
  endfunction

  // RESETS
  // Both resets from time 0 for the first trial, a core reset alone for the others. The fuse
  // array gets the image while the core is in reset.
  task automatic reset_and_release(output longint released);
    env.vif.keyon_req = 1'b1;
    if (!powered) begin
      env.vif.tms = 1'b1;
      wait_clk(4);
      @(negedge env.vif.tck);
      #1000;
      env.vif.trst_n = 1'b1;
      env.tap.note_reset();
      wait_clk(3);
      powered = 1'b1;
    end else begin
      @(negedge env.vif.clk);
      #100;
      env.vif.rst_n = 1'b0;
      wait_clk(RESET_LOW);
    end
    env.fuse_blank();
    if (image.size() != 0) env.fuse_burn(image);
    env.release_core();
    released = longint'(env.vif.cycle);
  endtask

  // ONE TRIAL
  // Reads begin phase cycles later than in trial 0. The probe trial writes a RUN right after the
  // first read that shows the load ended and reads ERR_STATUS.
  task automatic trial(int unsigned index, int unsigned phase, bit probe);
    longint released;
    longint rise = -1;
    longint first_running = -1;
    longint last_at = -1;
    amb_read_kind_e last_kind = READ_LOADING;
    bit fuse_busy_seen = 1'b0;
    bit probed = 1'b0;
    bit aborted = 1'b0;
    logic [31:0] value;
    bit err;
    string what = $sformatf("%s, trial %0d (reads from phase %0d)", image_name, index, phase);

    if (probe) what = {what, " with a RUN after the load end"};
    reset_and_release(released);
    check(env.vif.keyon_done === 1'b0 && env.vif.keyon_pass === 1'b0, $sformatf(
          "%s: keyon_done %b and keyon_pass %b at the release of rst_n, expected 0 and 0", what,
          env.vif.keyon_done, env.vif.keyon_pass));
    wait_clk(3 + phase);

    forever begin
      longint at;
      amb_read_kind_e kind;

      // ABORT at its fixed cycle, reads stopping short of it
      if (!full && !aborted && abort_at > 0 &&
          longint'(env.vif.cycle) + 4 > released + abort_at - 3) begin
        while (longint'(env.vif.cycle) < released + abort_at - 3) @(negedge env.vif.clk);
        env.apb.write(REG_CMD, 32'(CMD_ABORT), err, 4'hF, 0);
        abort_done.push_back(longint'(env.apb.last_access_cycle) - released);
        check(!err, $sformatf("%s: ABORT completing %0d cycles after the release answered %s",
                              what, abort_done[$], "PSLVERR"));
        aborted = 1'b1;

        // The reads keep their phase past the ABORT
        wait_clk(phase);
      end

      env.apb.read(REG_STATUS, value, err, 0);
      at = longint'(env.apb.last_access_cycle) - released;
      check(!err, $sformatf("%s: STATUS read completing %0d cycles after the release answered %s",
                            what, at, "PSLVERR"));
      kind = classify(value);
      if (index == 0 && last_at >= 0 && (period == 0 || at - last_at < longint'(period)))
        period = int'(at - last_at);
      last_at = at;

      // Each read alone
      if (kind == READ_OTHER) begin
        if (value[ST_FUSE_STATE+:2] != FUSE_LOADING && !value[ST_BUSY] && !value[ST_DONE])
          error($sformatf({"%s: STATUS read completing %0d cycles after the release is 0x%08h, ",
                           "the load ended with BUSY 0 before the key-on test ended; expected ",
                           "0x%08h (running) or a loading value (0x00000400)"}, what, at, value,
                          running_word()));
        else
          error($sformatf({"%s: STATUS read completing %0d cycles after the release is 0x%08h, ",
                           "expected loading (0x00000400), running (0x%08h) or ended (0x%08h)"},
                          what, at, value, running_word(), ended_word()));
      end
      if (kind == READ_LOADING) begin
        if (value[ST_FUSE_BUSY]) fuse_busy_seen = 1'b1;
        else
          check(!fuse_busy_seen, $sformatf(
                "%s: STATUS 0x%08h completing %0d cycles after the release, FUSE_BUSY %s", what,
                value, at, "0 after a read showed the load running"));
      end

      // Order within the trial
      if (kind != READ_OTHER) begin
        check(kind >= last_kind, $sformatf(
              "%s: STATUS 0x%08h (%s) completing %0d cycles after the release follows a %s read",
              what, value, kind_text(kind), at, kind_text(last_kind)));
        if (kind > last_kind) last_kind = kind;
      end

      // Combined with the other trials
      if (seen_kind.exists(at)) begin
        check(seen_value[at] == value, $sformatf(
              "%s: STATUS 0x%08h completing %0d cycles after the release, trial %0d read 0x%08h %s",
              what, value, at, seen_trial[at], seen_value[at], "in the same cycle"));
      end else begin
        seen_kind[at]  = kind;
        seen_value[at] = value;
        seen_trial[at] = index;
      end

      if (kind == READ_RUNNING && first_running < 0) begin
        first_running = at;
        if (!full && abort_at == 0) abort_at = at + ABORT_AFTER;
      end

      // A RUN and ERR_STATUS right after the first read that shows the load ended
      if (probe && !probed && kind != READ_LOADING) begin
        probed = 1'b1;
        env.apb.write(REG_CMD, 32'(CMD_RUN), err, 4'hF, 0);
        at = longint'(env.apb.last_access_cycle) - released;
        check(err, $sformatf({"%s: RUN completing %0d cycles after the release, right after ",
                              "STATUS 0x%08h showed the load ended, answered OKAY; expected ",
                              "PSLVERR (the command path is busy with the key-on test)"}, what,
                             at, value));
        env.apb.read(REG_ERR_STATUS, value, err, 0);
        check(!err && value == (32'(1) << ERR_APB_CMD_REJECTED), $sformatf(
              "%s: ERR_STATUS 0x%08h (PSLVERR %0d) after the RUN, expected 0x%08h %s", what, value,
              err, 32'(1) << ERR_APB_CMD_REJECTED, "(APB_CMD_REJECTED)"));
        env.apb.write(REG_ERR_STATUS, 32'hF, err, 4'hF, 0);
        check(!err, $sformatf("%s: ERR_STATUS clear answered PSLVERR", what));
      end

      // Past the end
      if (rise < 0) rise = rise_after(done_rises, released);
      if (rise >= 0 && at > rise - released + 8) break;
      if (at > limit) begin
        error($sformatf("%s: keyon_done not high %0d cycles after the release (STATUS 0x%08h)",
                        what, limit, value));
        break;
      end
    end
    if (rise < 0) return;
    end_cycle.push_back(rise - released);
    check(first_running >= 0, $sformatf("%s: no STATUS read showed the key-on test running", what));
    check(!probe || probed, $sformatf("%s: no read showed the load ended, so no RUN was written",
                                      what));
    check(full || aborted, $sformatf("%s: the key-on test ended before its ABORT", what));

    // Results, pins and interrupts after the end
    reg_read(REG_KEYON_CYCLES, value);
    check(!last_err, $sformatf("%s: KEYON_CYCLES read answered PSLVERR", what));
    keyon_cycles.push_back(value);
    reg_expect(REG_INT_STATUS, (32'(1) << INT_DONE) | (32'(!pass) << INT_FAIL), 32'hFF, VIA_APB,
               {what, ": INT_STATUS after the key-on test"});
    reg_expect(REG_ERR_STATUS, 0, 32'hF, VIA_APB, {what, ": ERR_STATUS after the key-on test"});
    check(env.vif.keyon_done === 1'b1 && env.vif.keyon_pass === pass, $sformatf(
          "%s: keyon_done %b and keyon_pass %b after the key-on test, expected 1 and %0b", what,
          env.vif.keyon_done, env.vif.keyon_pass, pass));
    if (pass)
      check(rise_after(pass_rises, released) == rise, $sformatf(
            "%s: keyon_pass rose %0d cycles after the release, keyon_done %0d", what,
            rise_after(pass_rises, released) - released, rise - released));
    else
      check(rise_after(pass_rises, released) < 0, $sformatf(
            "%s: keyon_pass rose %0d cycles after the release, the key-on test was aborted", what,
            rise_after(pass_rises, released) - released));
    info($sformatf("%s: %0d cycles to the first running read, E %0d, KEYON_CYCLES %0d", what,
                   first_running, rise - released, value));
  endtask

  // COMBINED CHECKS
  task automatic check_image();
    longint first_busy = -1;
    longint last_busy = -1;
    longint last_loading = -1;
    longint first_ended = -1;
    longint lo = -1;
    longint hi = -1;
    int unsigned gaps = 0;
    int unsigned loading[2] = '{0, 0};
    string what = $sformatf("%s, %0d trials", image_name, end_cycle.size());
    foreach (seen_kind[at]) begin
      if (lo < 0) lo = at;
      hi = at;
      case (seen_kind[at])
        READ_LOADING: begin
          last_loading = at;
          loading[seen_value[at][ST_FUSE_BUSY]]++;
        end
        READ_RUNNING: begin
          if (first_busy < 0) first_busy = at;
          last_busy = at;
        end
        READ_ENDED: if (first_ended < 0) first_ended = at;
        default: ;
      endcase
    end
    if (first_busy < 0 || end_cycle.size() == 0) begin
      error($sformatf("%s: no key-on test seen running and ended", what));
      return;
    end

    // One end cycle for every trial, so that their reads line up
    foreach (end_cycle[k])
      check(end_cycle[k] == end_cycle[0], $sformatf(
            "%s: keyon_done rose %0d cycles after the release in trial %0d and %0d in trial 0%s",
            what, end_cycle[k], k, end_cycle[0], full ? "" : ", the ABORT timing differs"));

    // Loading, then running, then ended, across the trials
    check(last_loading < first_busy, $sformatf(
          "%s: a loading read completed %0d cycles after the release, the first running read %0d",
          what, last_loading, first_busy));
    check(first_ended < 0 || last_busy < first_ended, $sformatf(
          "%s: a running read completed %0d cycles after the release, the first ended read %0d",
          what, last_busy, first_ended));

    // Every cycle around the first and last BUSY cycle read, every other one but at the ABORT
    for (longint at = first_busy - EDGE; at <= first_busy + EDGE; at++)
      check(seen_kind.exists(at), $sformatf(
            "%s: no STATUS read completed %0d cycles after the release, %0d from the first %s", what,
            at, at - first_busy, "BUSY read"));
    for (longint at = last_busy - EDGE; at <= last_busy + EDGE; at++)
      check(seen_kind.exists(at), $sformatf(
            "%s: no STATUS read completed %0d cycles after the release, %0d from the last %s", what,
            at, at - last_busy, "BUSY read"));
    for (longint at = first_busy; at <= last_busy; at++) begin
      if (seen_kind.exists(at)) continue;
      gaps++;
      check(!full && abort_done.size() != 0 && at >= abort_done[0] - 8 && at <= abort_done[0] + 8,
            $sformatf("%s: no STATUS read completed %0d cycles after the release, inside the %s",
                      what, at, "BUSY span"));
    end

    // The count and the end
    foreach (keyon_cycles[k])
      check(longint'(keyon_cycles[k]) == last_busy - first_busy + 1, $sformatf(
            {"%s: KEYON_CYCLES %0d in trial %0d, STATUS read BUSY in %0d cycles ",
             "(%0d to %0d after the release)"}, what, keyon_cycles[k], k,
            last_busy - first_busy + 1, first_busy, last_busy));
    check(last_busy == end_cycle[0] + 1, $sformatf(
          "%s: the last STATUS read showing BUSY completed %0d cycles after the release, %s %0d",
          what, last_busy, "expected E + 1 after keyon_done rose in E =", end_cycle[0]));
    check(first_ended == end_cycle[0] + 2, $sformatf(
          "%s: the first STATUS read showing the end completed %0d cycles after the release, %s %0d",
          what, first_ended, "expected E + 2 after keyon_done rose in E =", end_cycle[0]));
    info($sformatf({"%s: reads from %0d to %0d after the release, loading to %0d (%0d cycles ",
                    "with FUSE_BUSY 1, %0d with 0), BUSY %0d to %0d, ABORT %0d, E %0d, %0d cycles ",
                    "unread in the BUSY span"}, what, lo, hi, last_loading, loading[1], loading[0],
                   first_busy, last_busy, abort_done.size() != 0 ? abort_done[0] : -1,
                   end_cycle[0], gaps));
  endtask

  // Trials over the phases of the read period, and one with the RUN
  task automatic run_image(string name, bit [31:0] words[$], amb_fuse_state_e state);
    amb_sched_model sched = new(cfg);
    int unsigned phases;
    image_name = name;
    image = words;
    final_state = state;
    full = long_keyon || sched.keyon_cycles() < 5000;
    pass = full;
    abort_at = 0;
    limit = 4096 + 64 + (full ? 2 * sched.keyon_cycles() + 2000 : ABORT_AFTER + 2000);
    seen_kind.delete();
    seen_value.delete();
    seen_trial.delete();
    end_cycle.delete();
    keyon_cycles.delete();
    abort_done.delete();
    period = 0;

    trial(0, 0, 1'b0);
    phases = period < 3 ? 3 : period;
    check(period != 0 && period <= MAX_PHASES, $sformatf(
          "%s: back-to-back STATUS reads completed %0d cycles apart, expected 1 to %0d", name,
          period, MAX_PHASES));
    if (phases > MAX_PHASES) phases = MAX_PHASES;
    for (int unsigned phase = 1; phase < phases; phase++) trial(phase, phase, 1'b0);
    trial(phases, 0, 1'b1);
    check_image();
    if (full) info($sformatf("%s: schedule model %0d busy cycles for the key-on test", name,
                             sched.keyon_cycles()));
  endtask

  virtual task run();
    amb_chain_map map = new(cfg);
    amb_repair_t states[];
    bit [31:0] words[$];
    bit [31:0] fuse[];
    amb_repair_t decoded[];
    amb_fuse_err_e err;
    int unsigned records;
    amb_fuse_state_e state;
    watch_pins();

    // Blank array
    words.delete();
    run_image("blank fuse array", words, FUSE_BLANK);

    // Every spare in use, or an image of no records where the build has no spares
    states = new[int'(cfg.num_collars)];
    foreach (states[c]) states[c] = amb_fuse_image::random_state(cfg.shape[c], 1'b1);
    amb_fuse_image::encode(map, states, words);
    fuse = new[FUSE_WORDS];
    foreach (words[w]) fuse[w] = words[w];
    state = amb_fuse_image::decode(map, fuse, decoded, err, records);
    check(state == FUSE_APPLIED, $sformatf("the model loads the image as %s, error %0d",
                                           state.name(), err));
    run_image($sformatf("image of %0d records", records), words, state);
  endtask
endclass

// FACTORY
function automatic amb_test_base amb_status_strap_test_create(string name);
  case (name)
    "status_start_strap": begin
      amb_test_status_start_strap test = new();
      return test;
    end
    "status_start_strap_full": begin
      amb_test_status_start_strap test = new();
      test.long_keyon = 1'b1;
      return test;
    end
    default: return null;
  endcase
endfunction
