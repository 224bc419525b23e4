// SCHEDULE MODEL
// Cycle counts of a run from the shape table and the scheduling rules: a group's width is the
// sum of its collars' macro widths, and in each start window the lowest-numbered pending group
// that fits in the unused toggle budget starts in a free slot. A group wider than the whole
// budget is skipped. Collars of a group run their programs back to back and the group retires
// when its slowest collar is done.
//
// The schedule's own steps take the cycles that the specification fixes. The collar's own
// latencies (start, element turnaround and the drain of its last reads) are only bounded by the
// specification, so they are nominal figures here, and the 2% tolerance covers them.
class amb_sched_model;
  amb_cfg_t cfg;

  // Fixed steps of the schedule, counted from the start cycle of a run
  int unsigned sum_cycles;  // widths summed and checked, start cycle to the first group start
  int unsigned start_spacing;  // further starts in one window
  int unsigned start_to_elem;  // start pulse at the scheduler to element 0 sent
  int unsigned fetch_wait;  // fetch arbitration between slots, 0 to slots - 1
  int unsigned credit_cycles;  // element taken at the collar to the next element there
  int unsigned retire_cycles;  // last collar's done to the group's retirement
  int unsigned restart_cycles;  // retirement to the next pending group's start
  int unsigned end_cycles;  // last retirement to the end of the run

  // Nominal collar latencies
  int unsigned collar_start;  // element 0 at the collar to its first access
  int unsigned elem_gap;  // idle cycles between two elements of one collar, normally 0
  int unsigned drain_extra;  // last access to done, beyond the read latency

  // Results of the last schedule, in cycles after the run's start cycle
  longint group_start[MAX_GROUPS];
  longint group_end[MAX_GROUPS];  // retirement
  bit group_skipped[MAX_GROUPS];
  int unsigned group_width[MAX_GROUPS];
  longint run_end;

  function new(amb_cfg_t cfg);
    int unsigned stages;
    this.cfg = cfg;
    stages = int'(cfg.link_stages);
    sum_cycles = (int'(cfg.num_collars) + 3) / 4 + 5;
    start_spacing = 2;
    start_to_elem = 5;
    fetch_wait = 0;
    credit_cycles = 2 * stages + 1;
    retire_cycles = stages + 1;
    restart_cycles = 3;
    end_cycles = 3;
    collar_start = 4;
    elem_gap = 0;
    drain_extra = 4;
  endfunction

  function int unsigned stages();
    return int'(cfg.link_stages);
  endfunction

  function int unsigned collar_words(int unsigned c, amb_mode_e mode);
    return mode == MODE_RAW ? shape_raw_words(cfg.shape[c]) : int'(cfg.shape[c].words);
  endfunction

  // Accesses of one element at one collar; walking visits 2P addresses (or only the base)
  function longint elem_accesses(int unsigned c, amb_march_prog prog, int unsigned e,
                                 amb_mode_e mode, amb_run_param_t param);
    longint repeats;
    longint per_word;
    longint visits;
    int unsigned count;
    repeats = param.hammer_count == 0 ? 1 : longint'(param.hammer_count);
    per_word = 0;
    for (int unsigned k = 0; k < prog.num_ops(e); k++) begin
      amb_opkind_e kind = prog.elems[e].ops[k].kind;
      per_word += (kind == OP_HAMMER_READ || kind == OP_HAMMER_WRITE) ? repeats : 1;
    end
    count = collar_words(c, mode);
    visits = count;
    if (prog.elems[e].amode == AMODE_WALKING) begin
      longint base = longint'(param.walk_base) < count ? longint'(param.walk_base) : 0;
      int unsigned lines = 0;
      while (base + (longint'(1) << lines) < count) lines++;
      visits = lines == 0 ? 1 : 2 * lines;
    end
    return per_word * visits;
  endfunction

  // Cycles from element 0 arriving at the collar to the collar's done
  function longint collar_cycles(int unsigned c, amb_march_prog prog, amb_mode_e mode,
                                 amb_run_param_t param);
    longint now;
    longint elem_first;
    longint pause;
    pause = param.pause_cycles == 0 ? 1 : longint'(param.pause_cycles);
    now = collar_start;  // first access of element 0
    elem_first = now;
    for (int unsigned e = 0; e < prog.num_elems(); e++) begin
      longint length;
      if (e != 0) begin
        longint next = now + elem_gap;
        if (elem_first + credit_cycles > next) next = elem_first + credit_cycles;
        now = next;
        elem_first = now;
      end
      length = prog.is_pause(e) ? pause : elem_accesses(c, prog, e, mode, param);
      now += length;
    end
    return now + longint'(cfg.shape[c].read_lat) + drain_extra;
  endfunction

  // Start cycle of a group to its retirement
  function longint group_cycles(int unsigned g, int unsigned collar_group[], amb_march_prog prog,
                                amb_mode_e mode, amb_run_param_t param);
    longint longest = 0;
    for (int unsigned c = 0; c < int'(cfg.num_collars); c++) begin
      if (collar_group[c] == g) begin
        longint cycles = collar_cycles(c, prog, mode, param);
        if (cycles > longest) longest = cycles;
      end
    end
    return start_to_elem + fetch_wait + stages() + longest + retire_cycles;
  endfunction

  // First-fit schedule of every enabled group; returns the number of cycles the run is busy,
  // from its start cycle to its end cycle, both included
  function longint schedule(bit enable[], int unsigned collar_group[], amb_march_prog progs[],
                            amb_mode_e modes[], int unsigned budget, amb_run_param_t param);
    bit pending[MAX_GROUPS];
    bit running[MAX_GROUPS];
    longint window;
    longint last_end;
    int unsigned used;
    int unsigned busy_slots;
    int unsigned groups;
    bit any;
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
    any = 1'b0;
    for (int unsigned g = 0; g < groups; g++) begin
      pending[g] = enable[g] && group_width[g] != 0;
      if (pending[g] && group_width[g] > budget) begin
        pending[g] = 1'b0;
        group_skipped[g] = 1'b1;
      end
      if (pending[g]) any = 1'b1;
    end
    window = sum_cycles;
    last_end = sum_cycles;
    used = 0;
    busy_slots = 0;
    while (any || busy_slots != 0) begin
      longint next_end;
      int unsigned finisher;
      // One start window: every group that fits, lowest number first, two cycles apart
      for (int unsigned g = 0; g < groups; g++) begin
        if (pending[g] && busy_slots < int'(cfg.num_slots) && used + group_width[g] <= budget) begin
          pending[g] = 1'b0;
          running[g] = 1'b1;
          used += group_width[g];
          busy_slots++;
          group_start[g] = window;
          group_end[g] = window + group_cycles(g, collar_group, progs[g], modes[g], param);
          window += start_spacing;
        end
      end
      any = 1'b0;
      for (int unsigned g = 0; g < groups; g++) if (pending[g]) any = 1'b1;
      if (busy_slots == 0) break;
      // Retire the group that ends first; a freed slot and width open the next window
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
      if (next_end + restart_cycles > window) window = next_end + restart_cycles;
      if (next_end > last_end) last_end = next_end;
    end
    run_end = last_end + end_cycles;
    return run_end + 1;
  endfunction

  // Key-on: every collar in its default group, every group enabled with March C- in repaired
  // mode, the build's reset budget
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
    param.hammer_count = HAMMER_W'(16);
    param.pause_cycles = PAUSE_W'(1024);
    return schedule(enable, collar_group, progs, modes, cfg.toggle_budget, param);
  endfunction

  function void print();
    for (int unsigned g = 0; g < int'(cfg.num_groups); g++) begin
      if (group_skipped[g]) $display("schedule: group %0d width %0d skipped", g, group_width[g]);
      else
        $display("schedule: group %0d width %0d start %0d retired %0d", g, group_width[g],
                 group_start[g], group_end[g]);
    end
    $display("schedule: run ends %0d cycles after its start", run_end);
  endfunction
endclass
