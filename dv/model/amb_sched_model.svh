// SCHEDULE MODEL
// Cycle counts of a run from the shape table and the scheduling rules: a group's width is the
// sum of its collars' macro widths, and whenever a slot is free the lowest-numbered pending
// group that fits in the unused toggle budget starts. A group wider than the whole budget is
// skipped. Collars of a group run their programs back to back and the group ends when its
// slowest collar ends.
class amb_sched_model;
  amb_cfg_t cfg;

  // Timing terms that the shape table does not fix
  int unsigned elem_gap;  // idle cycles between two elements of one collar
  int unsigned start_latency;  // group start to the first access of its collars
  int unsigned done_latency;  // last access to the group's end
  int unsigned group_restart;  // group end to the next group start in the freed slot
  int unsigned start_spacing;  // at most one group starts per cycle
  int unsigned run_latency;  // command to the first group start, plus last group end to done

  // Results of the last schedule
  longint group_start[MAX_GROUPS];
  longint group_end[MAX_GROUPS];
  bit group_skipped[MAX_GROUPS];
  int unsigned group_width[MAX_GROUPS];

  function new(amb_cfg_t cfg);
    this.cfg = cfg;
    elem_gap = 3;
    start_latency = 8;
    done_latency = 16;
    group_restart = 1;
    start_spacing = 1;
    run_latency = 8;
  endfunction

  function int unsigned collar_words(int unsigned c, amb_mode_e mode);
    return mode == MODE_RAW ? shape_raw_words(cfg.shape[c]) : int'(cfg.shape[c].words);
  endfunction

  // Cycles from a collar's first access to its last, for a program without walking elements
  function longint collar_cycles(int unsigned c, amb_march_prog prog, amb_mode_e mode,
                                 amb_run_param_t param);
    longint cycles;
    longint repeats;
    repeats = param.hammer_count == 0 ? 1 : longint'(param.hammer_count);
    cycles = 0;
    for (int unsigned e = 0; e < prog.num_elems(); e++) begin
      longint per_word;
      if (e != 0) cycles += elem_gap;
      if (prog.is_pause(e)) begin
        cycles += longint'(param.pause_cycles);
        continue;
      end
      per_word = 0;
      for (int unsigned k = 0; k < prog.num_ops(e); k++) begin
        amb_opkind_e kind = prog.elems[e].ops[k].kind;
        per_word += (kind == OP_HAMMER_READ || kind == OP_HAMMER_WRITE) ? repeats : 1;
      end
      cycles += per_word * collar_words(c, mode);
    end
    return cycles;
  endfunction

  function longint group_cycles(int unsigned g, int unsigned collar_group[], amb_march_prog prog,
                                amb_mode_e mode, amb_run_param_t param);
    longint longest = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (collar_group[c] == g) begin
        longint cycles = collar_cycles(c, prog, mode, param);
        if (cycles > longest) longest = cycles;
      end
    end
    return start_latency + longest + done_latency;
  endfunction

  // First-fit schedule of every enabled group; returns the run's cycle count
  function longint schedule(bit enable[], int unsigned collar_group[], amb_march_prog progs[],
                            amb_mode_e modes[], int unsigned budget, amb_run_param_t param);
    bit pending[MAX_GROUPS];
    bit running[MAX_GROUPS];
    longint now;
    longint last_end;
    int unsigned used;
    int unsigned busy_slots;
    int unsigned groups;
    groups = cfg.num_groups;
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      group_width[g] = 0;
      group_start[g] = -1;
      group_end[g] = -1;
      group_skipped[g] = 1'b0;
      running[g] = 1'b0;
      pending[g] = 1'b0;
    end
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++)
      if (collar_group[c] < groups) group_width[collar_group[c]] += shape_io_w(cfg.shape[c]);
    for (int unsigned g = 0; g < groups; g++) begin
      pending[g] = enable[g] && group_width[g] != 0;
      if (pending[g] && group_width[g] > budget) begin
        pending[g] = 1'b0;
        group_skipped[g] = 1'b1;
      end
    end
    now = run_latency;
    last_end = now;
    used = 0;
    busy_slots = 0;
    forever begin
      longint next_end;
      int unsigned finisher;
      // Start every group that fits, lowest number first
      for (int unsigned g = 0; g < groups; g++) begin
        if (pending[g] && busy_slots < int'(cfg.num_slots) && used + group_width[g] <= budget) begin
          pending[g] = 1'b0;
          running[g] = 1'b1;
          used += group_width[g];
          busy_slots++;
          group_start[g] = now;
          group_end[g] = now + group_cycles(g, collar_group, progs[g], modes[g], param);
          now += start_spacing;
        end
      end
      if (busy_slots == 0) break;
      next_end = -1;
      finisher = 0;
      for (int unsigned g = 0; g < groups; g++) begin
        if (running[g] && (next_end < 0 || group_end[g] < next_end)) begin
          next_end = group_end[g];
          finisher = g;
        end
      end
      running[finisher] = 1'b0;
      used -= group_width[finisher];
      busy_slots--;
      if (next_end + group_restart > now) now = next_end + group_restart;
      if (next_end > last_end) last_end = next_end;
    end
    return last_end + run_latency;
  endfunction

  // Key-on: every collar in its default group, every group enabled with March C- in repaired mode
  function longint keyon_cycles();
    bit enable[];
    int unsigned collar_group[];
    amb_march_prog progs[];
    amb_mode_e modes[];
    amb_run_param_t param;
    enable = new[MAX_GROUPS];
    progs = new[MAX_GROUPS];
    modes = new[MAX_GROUPS];
    collar_group = new[MAX_COLLARS];
    for (int unsigned g = 0; g < MAX_GROUPS; g++) begin
      enable[g] = 1'b1;
      progs[g] = amb_march_prog::march_cm();
      modes[g] = MODE_REPAIRED;
    end
    for (int unsigned c = 0; c < MAX_COLLARS; c++) collar_group[c] = cfg.shape[c].group;
    param = '0;
    return schedule(enable, collar_group, progs, modes, cfg.toggle_budget, param);
  endfunction

  function void print();
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) begin
      if (group_skipped[g]) $display("schedule: group %0d width %0d skipped", g, group_width[g]);
      else
        $display("schedule: group %0d width %0d start %0d end %0d", g, group_width[g],
                 group_start[g], group_end[g]);
    end
  endfunction
endclass
