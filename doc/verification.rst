Verification plan
=================

We verify Algedi-MBIST against the interface specification with class-based SystemVerilog run in
Verilator, one transaction-level reference model, and a few unit testbenches for the units that are
hardest to reach from the top. The model and the tests are written from the specification and the
top-level ports only. Expected values come from the model or from an independent computation in the
test, never from the design, and when the design and the specification disagree the design is
changed.

Testbench
---------

The top-level testbench (``dv/tb/tb_top.sv``) instantiates ``amb_top`` for one build, one SRAM model
per main and spare-row macro, and the fuse model. For the layout build (5) it instantiates
``amb_pnr_top`` instead, whose platform macros resolve to our models of them in ``dv/mem`` (one
module per macro, with the macro's pin names). Those models keep their cells in the same fault
arrays as the SRAM models and register them by collar, found from the instance path, so tests
inject faults and check contents the same way on every build. Everything else is in classes:

* ``amb_apb_driver`` runs APB4 transfers with random idle gaps and follows ``pready``.
* ``amb_tap_driver`` steps TMS and TDI on TCK, scans IR and DR, and runs the register access
  protocol (start, poll, capture). A DPI-C ``remote_bitbang`` server (``dv/tb/amb_bitbang.c``) lets
  OpenOCD drive the same pins in the OpenOCD test.
* ``amb_func_driver``, one per collar, issues random functional reads and writes at a set port
  utilization, keeps its own image of the memory, and checks every returned read word against it.
  A 1R1W read that meets a write to the same word in one cycle must return the old value. On an
  ECC collar it uses the functional width ``F`` and latency ``read_lat + 1``, draws byte enables
  per lane (a directed pattern is widened to whole lanes), and checks both flags of every read
  against an expectation per lane, which is clean unless a test sets it. The ECC tests clear this
  check and score the flags themselves. The macros of every ECC collar start filled with zeros,
  the codeword of data 0.
* The SRAM models record every access with its cycle when a test turns tracing on, and the
  throughput test checks the trace. A macro model flags a read and a write in one cycle on an SP
  macro and any address out of range.
* ``amb_env`` builds the drivers from the build's configuration, and ``amb_test_base`` gives every
  test reset control, register helpers through either master, and the check and report calls.
* The scoreboard in the March tests reads the FIFO through the chosen master, pops every record,
  sorts the records by collar and compares each collar's list in order with the model's list.
  Records are never compared across collars, because their interleaving is free.

Tests are classes picked by name. A test list line is ``BUILD TESTNAME SEED`` in
``dv/tests/cases/*.list``, and ``dv/run_tests.sh`` (``make test``) builds one binary per build and
runs every line with assertions on. A line that ends in ``regress`` runs in ``make regress`` instead
(see below). Random choices come from the seed on the line, so every run is repeatable.

Reference model
---------------

The model (``dv/model``) is a package of classes:

* Fault classes for the fault models of the reference documents: stuck-at, transition, coupling
  (inversion, idempotent and state), address decoder, write recovery, read recovery and decoder
  delay. Each fault acts on reads and writes of a fault array and may depend on the previous access,
  which is what the recovery and delay faults need.
* ``amb_fault_array`` is the storage of one macro with its faults. The SRAM models use the same
  class, so the faults that the model predicts and the faults the design meets are the same objects.
* ``amb_march_prog`` holds a program as element descriptors, with the three built-in programs.
* ``amb_march_interp`` runs a program over a copy of a fault array exactly as the specification
  orders the accesses: address modes, ``col_fast``, backgrounds, polarity, inverse writes, hammer
  and pause. It returns the fail records in issue order and, running each fault alone, the set of
  faults the program detects and the set it misses.
* ``amb_sched_model`` places the groups by first fit in the budget and computes every group's start
  and end and the key-on length.
* ``amb_fuse_image`` maps chain entries to collars and spares, computes the CRC-32, encodes a repair
  state into a fuse image and decodes an image by the load rules of the specification.
* ``amb_repair_map``, ``amb_repair_check`` and ``amb_repair_alloc`` build a collar's fault map from
  the injected faults or from fail records, check a claimed repair cell by cell, and decide by
  exhaustive search whether a map can be repaired at all.
* ``amb_online_model`` checks that every word is as found after an online test, with the functional
  writes applied, and bounds the pass count from the rate.
* The ECC model encodes and decodes lanes, keeps the error records, counts and snapshots of both
  sources, and predicts the flags, the interrupts and the effect of an injection. It takes the
  parity-check columns from the same generated table as the RTL (``rtl/pkg/amb_ecc_pkg.sv``), which
  the interface specification prints and which is part of it. Its encoder, decoder and record rules
  are its own code, written from the specification.
* ``amb_scrub_model`` predicts a collar's stored codewords under scrubbing: from the words found at
  ONLINE_START, the functional writes in order (injections included) and the soft errors and stuck
  cells placed later, a word scrub corrects the correctable lanes and leaves clean and
  uncorrectable lanes as stored, with the whole-word rule. It also gives a functional read before
  and after a scrub, and the pass time. ``amb_scrub_queue_model`` is one collar's demand queue and
  word choice, fed cycle by cycle with the corrected responses, scrub reads and write-backs that
  the testbench sees at the ports. It checks the word of every scrub read and the lanes of every
  write-back, and predicts the demand, drop and write-back counts.

The repair-rate target has its own independent implementation in Python (``dv/ra``): an exhaustive
allocator, a checker of a repair signature against a fault map, and a generator of clustered and
scattered fault maps from fixed seeds. ``dv/unit/bira_mc`` plays each map into ``amb_bira`` as the
fail stream of a March C- run and checks every result with the Python side.

Invariants
----------

The four invariants each have one scoreboard check, run in every test where they apply.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Invariant
     - Check
     - Status
   * - A transparent test leaves every word as found, with concurrent functional writes applied in
       order.
     - The functional drivers keep their memory images through the online test. Every functional
       read is checked against the image, and at the end of each online test every macro word is
       compared with the image and the spare-row macros with their contents before the test.
     - running
   * - A repaired address never reaches a failed row, column or word.
     - Every analysis result is checked against the injected fault map by the model's coverage
       checker. After the repair is applied a repaired-mode March must pass, functional traffic must
       read back what it wrote, and the macro monitors count every functional access that reaches a
       replaced row or a CAM word at the main macro, which must be none.
     - running
   * - Fuse image, chain and collars round-trip bit-exact.
     - The applied repair is programmed, the fuse array is decoded by the model and compared with
       the collars' active state through the collar windows, the core is reset, and the reloaded
       state is compared again bit by bit (``fuse_program_roundtrip``).
     - running
   * - The set of faults detected equals the model's prediction, with misses listed.
     - Every record is matched in order per collar against the model's list. Every fault whose lone
       run fails must be detected, and the faults the program misses are printed by name.
     - running

Tests
-----

Top-level tests, by area (build in brackets where it is not the default):

===============================================  =========================================================================================================================
Test                                             What it checks
===============================================  =========================================================================================================================
``idcode_bypass`` (builds 0, 1)                  IR capture, IDCODE after reset and after Test-Logic-Reset, BYPASS and the freed codes, STATUS through the network
``reg_reset`` (builds 0, 1)                      every register's reset value and access type, unmapped addresses
``reg_access`` (build 1)                         read-write bits, partial strobes, value checks, W1C, write-only reads, TAP errors
``shadow_run`` (build 1)                         writes during a run reach only the shadows, the next RUN takes them
``cmd_busy`` (build 1)                           rejection while busy per master, ABORT always taken, errors while idle
``cmd_same_cycle`` (build 1)                     TAP and APB commands at every offset around one cycle
``irq`` (build 1)                                every interrupt source, enable at once, W1C against a set in the same cycle
``reset_domains`` (builds 0, 1)                  each reset alone in mid-traffic, core reset during a TAP access, TAP reset mid-access
``reset_first_cycle`` (build 1)                  APB and TAP access in the first cycle after each reset, TAP request at core release
``tap_poll`` (builds 0, 1)                       polling before ready, rejected start, no repeated result
``tap_pause`` (builds 0, 1)                      IR, IDCODE, BYPASS and register access scans through Pause and Exit2 at every position
``fifo_drain_mixed`` (build 1)                   FIFO drained by both masters interleaved, no record torn, lost or repeated
``fifo_full_modes``                              every collar failing, diagnostic and production groups at once: records, drops, counts
``group_end_states``                             abort with every group running and with one pending, timeout, group over the budget
``keyon_func`` (builds 0, 1)                     strap high: no functional access until key-on done, data written after it reads back
``func_traffic`` (builds 0, 3)                   random functional traffic on every collar with runs on some groups
``func_reset``                                   core and TAP resets in mid-traffic on the functional ports
``run_params``                                   HAMMER_COUNT 0 and 1, PAUSE_CYCLES 0, an inverse write without a read
``openocd_march`` (build 0)                      OpenOCD over remote_bitbang runs raw March C- with faults in seven collars, scans through Pause and Exit2, and reads every COLLAR_STATUS through REG_ACCESS and every collar result in one network scan, each checked against the model's fail and repair allocation of that collar
``march_model_check``                            the reference model alone against known answers: orders, data, faults, LFSR shortfall
``march_faults`` (builds 0, 3, 5)                March C- raw mode with stuck-at, transition and coupling faults on every collar
``march_faults_tap``                             the same read through the TAP
``march_faults_af``                              address decoder, decoder-delay and read-recovery faults, misses predicted by the model
``march_modes`` (builds 0, 3)                    every order, row-fast and column-fast, every background, 55/AA pairs, raw mode
``march_hammer_pause`` (builds 0, 1)             read-disturb cells found only by the longer hammer, retention only after the long pause
``march_repaired_orders``                        complement, Gray, LFSR and walking orders in repaired mode with row, column and word repair
``march_clean_cm/cp/cb`` (builds 0-4, 6)         fault-free built-in programs on every build, access counts and no records, and on ECC collars every word read back as data 0 with no flag after March C- and C+
``march_clean_raw`` (builds 0, 3)                raw mode over spare rows and spare IOs
``march_dr04_spare_row`` (build 2)               stuck cell in spare row 2 of the 65,536-word collar
``march_dr06_hammer``                            diagnostic mode, FIFO full inside a hammer element
``march_dr06_recovery``                          diagnostic mode, write-recovery fault, stalls between write and read
``march_keyon_throughput`` (builds 0, 4)         one access per cycle, turnaround at most 6, key-on length within 2% of the model
``sched_first_fit`` (builds 0, 3)                first fit under several toggle budgets against the schedule model
``sched_over_budget`` (builds 1, 3)              a group wider than the whole budget is skipped
``sched_timeout`` (build 3)                      a group timing out while others run, the budget returned at its end
``sched_timeout_diag`` (build 3)                 a timeout that does not count a diagnostic stall
``sched_abort`` (build 3)                        ABORT in a pause and a hammer with groups pending, then a new RUN
``sched_run_busy`` (build 3)                     commands and shadow writes during a run
``sched_regroup`` (build 3)                      collars moved between groups
``sched_dr11``                                   a 64-word collar finishes its elements while a 4,096-word one is in its first
``run_end_status`` (builds 0, 1, 3)              STATUS, GROUP_STATUS and INT_STATUS read back to back across the end of runs and key-on tests from every phase, and STATUS read right behind the command: BUSY from A + 3 up to E + 1 and the results from E + 2, bits exact, INT_DONE (and INT_FAIL after an ABORT) from E + 1, RUN_CYCLES and KEYON_CYCLES E - A - 1, the key-on pins from E
``run_end_cmd`` (builds 0, 1)                    RUN and KEYON after a RUN or a key-on test, completing from four cycles before to three after the end cycle: rejected through the end cycle E and accepted from E + 1, E being the cycle before the first test's ``irq`` rise
``run_end_keyon`` (build 0, full sweep regress)  one default-build key-on test polled to its end, a RUN completing in its end cycle (rejected) and in the next (accepted)
``status_start_run`` (builds 0, 1)               STATUS in all 32 bits in every cycle from the first read behind an accepted RUN (A + 3) to A + 45, after RUNs and key-on tests that passed, failed or were aborted: DONE, PASS and the key-on results cleared, KEYON_ACTIVE equal to BUSY
``status_start_keyon`` (builds 0, 1)             the same behind an accepted KEYON, after the strap key-on test and after key-on tests that passed or were aborted, with the key-on pins in every cycle (on build 0 one phase, every phase in regress)
``status_start_strap`` (builds 0, 1)             strap high, blank and programmed fuse arrays, STATUS read in every cycle from the core reset's release past the key-on end over several trials: loading, running or ended exactly, never the load ended without BUSY, KEYON_CYCLES equal to the cycles that read BUSY, BUSY up to E + 1, a RUN behind the first read after the load rejected (on build 0 the key-on test is aborted, run whole in regress)
``status_poll_tap_cmd`` (build 1, 0 regress)     RUN and KEYON written through the TAP while the APB reads STATUS without gaps from three phases, after a passed RUN, a failed RUN and a passed key-on test: every read exactly the state before, the running word from A + 3 or the end word from E + 2, in that order
``fuse_blank_load``                              blank array: ready within 16 cycles, state blank, no error
``fuse_load_applied`` (builds 0, 2, 3, 4)        image with every spare used: load time, active state equals the image, traffic
``fuse_corrupt_image``                           every kind of corrupt image: ready released, error code, interrupt, no repair
``fuse_reset_mid_load``                          core resets at random points of a load, reload applies
``fuse_program_roundtrip`` (builds 0, 2, 3, 4)   analysis, apply, program, reset, reload, all compared bit by bit
``fuse_program_not_blank``                       programming over a set word stops with an error and writes no header
``fuse_verify_record``                           a record bit that does not program, after a blank load: FUSE_STATUS, FUSE_VERIFY
``fuse_verify_crc_escape``                       record bits that do not program but keep the CRC, after a programming, and that image loaded under a header
``fuse_verify_crc_word``                         a CRC word bit that does not program, after a blank load: FUSE_STATUS, FUSE_VERIFY
``fuse_verify_header``                           a magic bit after a programming and a count bit after a blank load: FUSE_STATUS
``fuse_verify_status``                           FUSE_STATUS after success, set words, a verify error, a rejected command, a reset
``count_march``                                  fail counters after March C-, a saturating program and a diagnostic rerun, against the model
``count_sweep`` (build 3)                        fail counters of every collar in raw and repaired runs, row tables short, full and over
``repair_apply_retest`` (builds 0, 2, 3, 4)      raw March with faults on six collars, results checked, apply, repaired retest
``march_dr05_spare_fault``                       must-repair row with a faulty spare row 0 (collars 2 and 7)
``bira_spare_io_row_fault`` (builds 0, 2, 3, 4)  bad row through the spare IO plus a bad data IO
``repair_spare_row_fault`` (builds 0, 2, 3, 4)   faulty spare rows never used, repair with the others
``repair_word_cam``                              WORD collars with up to 8 and with 9 failing words
``online_basic``                                 passes, signatures, stop, every word as found
``online_intrusion`` (builds 0, 2, 3, 4, 6)      rate 0, threshold 0, 90% random traffic on every collar, waits and data
``online_window_writes`` (builds 0, 2, 3, 4, 6)  hot words written and read while they are held, SP and 1R1W
``online_1r1w_order`` (builds 0, 3, 4)           circular-buffer traffic on 1R1W collars, order as presented
``online_fault_detect``                          stuck cells found, first failing collar, interrupt, error address
``online_rejects``                               commands rejected during the load and while online test runs
``online_stop_mid``                              stops at random times with and without traffic
``ecc_traffic`` (builds 0, 6)                    random functional traffic with stuck-at and transient faults in data and check bits: data, latency, flags, records, counts and interrupts
``ecc_inject`` (builds 0, 6)                     single and double injections in every lane at data and check positions, equal positions, disarm, replace, taken, writes that do not take it
``ecc_record_rules`` (builds 0, 6)               record fill, overwrite of a corrected record, overflow, lowest lane, saturating counts, the threshold interrupt again after a capture
``ecc_capture_race`` (builds 0, 6)               an uncorrectable error while the snapshot is read, then a capture, and errors in the capture cycle (DR-18)
``ecc_online_persistent`` (builds 0, 6)          an uncorrectable word under online test for several passes and a functional error elsewhere, one interrupt per start (DR-19)
``ecc_reset_hold`` (builds 0, 6)                 core reset in an online hold window, then every lane of the word reads uncorrectable (DR-20)
``ecc_online_misread`` (builds 0, 6)             read-recovery misread on the first online read of a word: data unchanged, online record (DR-21)
``ecc_bist_checkbit`` (builds 0, 6)              check-bit faults found by March C- in raw and repaired mode, repair of a check-bit IO, no ECC error from test reads
``ecc_regs`` (builds 0, 6)                       ECC register resets, strobes and error answers, window words 48 to 54, SHAPE1 ECC field, interrupt bits 6 and 7, access through the TAP
``ecc_lane_writes`` (builds 0, 6)                every lane mask, none and all included, on macro words of every ECC collar with an injection armed in the top lane, on the word the online test holds, on a CAM word and on the words of a row moved to a spare row: readback, flags, records and stored codewords against the model
``scrub_pass_time`` (builds 0, 6)                scrub reads of every ECC collar exactly ``read_lat + 2 + rate`` apart at rate 0 and above, write-backs in their slot with the corrected lanes, pass time equal to the specification's with and without write-backs, counts and online snapshot
``scrub_patrol`` (builds 0, 6)                   scrubbing at rate 0 under 90% traffic with soft errors, stuck cells and injections in data and check bits: stored bits against the model after a pass, every read and flag, waits at most 2 cycles, counts, records and interrupts
``scrub_write_cycles`` (builds 0, 6)             a functional write to the scrubbed word in each cycle of its scrub and of a delayed write-back, SP latency 1 and 2 and 1R1W: stored word and SCRUB_WRITEBACKS (DR-24)
``scrub_whole_word`` (build 6)                   whole-word two-lane collar: corrected and uncorrectable lanes left as stored, corrected words written back whole unless written since the read (DR-26)
``scrub_reset`` (builds 0, 6)                    core reset between a functional write to the scrubbed word and its write-back, access in the first cycle after it: no write lost, counts cleared (DR-27)
``scrub_interrupt`` (builds 0, 6)                many corrected scrub events, then an uncorrectable one raises INT_ONLINE_ERR, once per start (DR-25)
``scrub_start_rules`` (builds 0, 6)              scrub start with a collar without ECC rejected from both masters, mode changes by stop and start, stop with a write-back pending
``scrub_demand_first`` (builds 0, 6)             a demand scrub removes an error ahead of the patrol, counts exact
``scrub_demand_dups`` (builds 0, 6)              reads of a queued word and of the word being scrubbed not queued, reads returning after the scrub queued again, demand counts exact (DR-28)
``scrub_demand_drops`` (builds 0, 6)             a full queue's drops counted, FIFO order, demand and patrol alternating, queue emptied by a stop
``scrub_stuck_loop`` (builds 0, 6)               a stuck cell read every other cycle: every pass within twice the pass time plus one cycle per functional read (DR-23)
``scrub_start_demand`` (builds 0, 6)             a corrected read returning from before the enable rise to after the first choice of a start, rates 0 and above: demand word first only from the rise through the choice, patrol from word 0, pass count exactly after word ``depth - 1``
``scrub_steal_wait`` (builds 0, 6)               a functional write that drops the write-back in its slot, after a held cycle or in flight, and a partial write, each followed by far reads and writes, at rate 0 with thresholds 0, 1 and 2 and at rate 1: every acceptance and engine access against the steal rules, on SP collars against a port model
``cover_commands``                               every command from the TAP taken and rejected, TAP ABORT, APB commands at every offset around a TAP one, W1C during drops
``cover_orders``                                 every order up and down, complement row-fast and column-fast, raw and repaired, every collar
``cover_analysis``                               scattered faults that fill the fault table (ESP and RM), and more bad rows than spare rows (RM)
``tap_reset_outstanding`` (builds 0, 1)          TAP POP, write and window read dropped by trst_n or Test-Logic-Reset at the core, lost, never or once as stated
``tap_reset_twice`` (build 1)                    a write dropped after its start performed once, still reported lost after a second TAP reset before the first capture
``tap_capture_reset``                            trst_n in either half of Capture-DR and across its last edge: held result dropped, report kept, core unchanged
``tap_reset_sequence``                           TAP and core resets 3 TCK edges apart in several orders, Test-Logic-Reset in and next to a core reset: lost kept
``tap_reset_both``                               trst_n and rst_n overlapping in every order or under 3 TCK edges apart: nothing reported, no access after, fresh access
``tap_reset_started`` (builds 0, 1)              trst_n 0 to 32 cycles and at both stated bounds after a TAP POP or write, nine TCK phases: outcome as stated, APB wait
``tap_reset_kept`` (builds 0, 1)                 held result kept by a core reset, same-domain resets 0 to 2 edges apart, rejected per reset, APB read ahead of a start
``tap_core_lost`` (build 1)                      core reset on a TAP POP, write or window read at the core or started in it: ready and lost, never performed, held result kept
``tap_reset_taken`` (build 1)                    trst_n after the core took a TAP POP or write held behind an APB window read: performed once, lost alone, APB wait at most 3 more
``tap_shift_reset`` (build 1)                    trst_n 0 to 49 bits into the shift of a capture: shifted bits are the captured word, word lost unreported, tdo_en low
``tap_reset_both_taken`` (build 1)               trst_n and rst_n together in every order after the core took a TAP POP or write: nothing reported or performed after
``net_random_config`` (builds 0, 1, 4)           random SIB configurations over many scans, bank and collar SIBs opened and closed under open and closed parents, inner configurations back when a parent reopens, every TDO bit against the model
``net_results`` (builds 0, 4)                    a key-on test and RUNs with faults in several collars, then every collar result read in one scan, against the model (the raw run's repair bits from its exhaustive allocator on the fault map of the run, checked against the fault plan) and COLLAR_STATUS over the APB
``net_close_on_start``                           a read and a write started in the scan that closes the access SIB, performed once, polled after reopening (ready 1, lost 0), the reopening and opening scans start nothing (DR-30)
``net_wrong_length``                             scans one and two bits short and long with the access SIB open and start set with the key, and Test-Logic-Reset from mid Shift-DR: nothing performed (APB side watched), rejected or cleared as stated (DR-29)
``net_tap_reset`` (builds 0, 4)                  trst_n and Test-Logic-Reset in Shift-DR with segments open, then the 3-bit first scan, with accesses outstanding
``net_core_reset``                               a core reset with the collar segment open and nonzero results, captures in the first scans after it (old or 0 inside the window, 0 after), and a start in the first scan that reaches REG_ACCESS (DR-31)
``net_ir_change``                                IDCODE, BYPASS and the freed codes 1000 and 1001 (BYPASS) between NETWORK scans with segments open, the network kept
``net_wrong_key``                                14 wrong keys on scans of the right length, one with a write outstanding and one in a scan that closes the access SIB: nothing performed, rejected reported across other scans and instructions, cleared by either TAP reset and kept by a core reset
``net_sib_rules``                                either TAP reset closing SIBs left open under a closed parent, a scan that closes a bank or the collar SIB still updating the SIBs on its path, a lost report waiting across other instructions, and ``rst_n`` falling mid Shift-DR
``net_scan_time`` (build 0, regress 4)           TCK cycles to read every collar result in one network scan and by one REG_ACCESS read per collar, against the specification's figures
===============================================  =========================================================================================================================

Unit testbenches, each run by its own script and by ``make test``:

=======================  ========================================================================================
Bench                    What it checks
=======================  ========================================================================================
``tb_access``            register file, APB and TAP paths, command path, resets of each domain, the TAP lost report under resets of both domains (Capture-DR, 2 and 3 edges apart, together), trst_n swept around the core's start of a POP or write, a core reset while an answer crosses into TCK, the ECC registers (threshold strobes, capture and injection targets and their refusals, pulse timing before a window read, valid bits, interrupt bits 6 and 7, SHAPE1 ECC field), and the access network through the reference model's network and TAP classes (segment lengths, every collar result in one scan and a change at the fifth TCK edge, inner SIBs under a closed parent, wrong keys, a start in the scan that closes the access SIB, scans one and two bits short and long, Test-Logic-Reset from Shift-DR, a scan with no shift after ready), against stubs. Its register and network cases are built as two benches (``CASES``), 32 seeds each
``tb_amb_scheduler``     first fit, budget, one start and one retire per cycle, timeout with stalls, abort, key-on
``amb_engine_tb``        every address order and mode on every shape, raw and repaired, turnaround, stall and rerun
``tb_amb_collar_port``   functional and test mux, SP and 1R1W, latency 1 and 2, byte enables, scramble, compare
``tb_amb_collar``        the whole collar with an engine stub sequence and an SRAM model
``tb_amb_fail_fifo``     arbiter fairness, ordering per collar, production drops and diagnostic back-pressure
``tb_amb_bira``          directed maps (DR-05, DR-12, DR-14, must-repair, overflow, WORD) and random maps
``tb_bira_mc``           2,000 maps per spare configuration and scheme against the exhaustive allocator
``tb_amb_repair``        chain, load, corrupt images, reset mid-load, program round trip, read-back failures, steering
``tb_amb_online``        transparent test under 90% traffic, every offset of the window, DR-13, stops, and scrubbing on four ECC shapes (word and pass time, functional accesses in each cycle of a word scrub, whole-word lanes, demand queue, a stuck cell read in a loop, stop with a write-back pending, random traffic with soft errors)
``tb_amb_online_ctrl``   the hub's online controller
``tb_amb_ram_1r1w``      the RAM wrapper's macro tiling against its behavioural model
``dv/unit/ecc``          encoder and decoder of every lane width, two lanes, against the checker of the ECC proofs (columns from the table): every single position, every double pair and the full inversion, as SVA
``dv/unit/ecc_report``   the ECC record module on three lane widths (fill, overwrite, overflow, capture with an error in its cycle, saturation, thresholds, online start, injection arm), and whole collars with ECC
``dv/unit/network``      the access network's SVA bench (``tb_amb_net_sva``, the twin of the network proofs) on two collars with cut widths and on nine collars in two banks, with the RTL's own assertions, 3,000 scans each
``amb_model_selftest``   the reference model's SRAM, fuse and fail counter models on hand-worked cases
=======================  ========================================================================================

Every design review finding has its test named in the design review table.

Each reset is applied alone in mid-traffic and an access is made in the first cycle after it
ends, for the APB, the TAP and the functional ports (``reset_domains``, ``reset_first_cycle``). The
checks are the rules of the interface specification: no transfer completes during reset, a TAP reset
never changes core state, and a core reset makes no TAP access happen twice or unasked.

Regression outside CI
---------------------

``make test`` has to fit the CI time on two cores, so runs that repeat a case of another run in
CI go to ``make regress``, which runs them in its own folder (``BUILD_DIR/regress``) and leaves the
results and coverage data of ``make test`` as they were. Nothing was removed, and every test, every
build and every unit bench still runs in CI. A run moved only where all of these hold:

* The test runs in CI on another build. Where the moved run is on the default build, ``make
  coverage`` still reaches its target and every cover bin without it, and the figure it gives is
  the one stated in the README.
* Every build still compiles and runs at least one top-level test in CI.
* No moved run measures a target on its build, and no mutant or formal proof depends on it.
* The test is not a failing test of ``dv/known_issues.txt``.

What runs in ``make regress``:

===========================================  ===========================================================================
Runs                                         Why they can move
===========================================  ===========================================================================
build 2: ``march_clean_cm/cp/cb``,           the same tests run on the default build in CI, and build 2 keeps
``online_window_writes``,                    ``march_dr04_spare_row``, its own test, and ``online_intrusion``, which
``repair_apply_retest``,                     checks the intrusion target on its 144-bit, 65,536-word collar
``fuse_program_roundtrip``,
``fuse_load_applied``,
``repair_spare_row_fault``,
``bira_spare_io_row_fault``
build 4: the same tests but                  the same tests run on the default build in CI, and build 4 keeps
``fuse_load_applied``, and                   ``march_keyon_throughput`` (one access per cycle on 64 collars),
``online_1r1w_order``                        ``fuse_load_applied`` (the 64-collar load time in the measured results)
                                             and ``online_intrusion`` (the intrusion target on 64 collars)
``tb_access`` on build 4                     the bench runs on build 0 in CI with the same seeds, and the
                                             64-collar status roll-up runs in CI in the build 4 tests
``tb_access`` on build 1                     the bench runs on build 0 in CI with the same seeds, and build 1's register
                                             file runs in CI in its top-level tests (``reg_access``, ``reg_reset``,
                                             ``cmd_busy``, ``shadow_run``, ``irq``)
build 0: ``tap_reset_started``               it runs in CI on build 1 with the same seed and checks the TAP bridge and
                                             the hub's register path, which do not depend on the collar count; build 0's
                                             coverage without it is 97.0% with every bin (97.1% with it)
build 0: ``tap_reset_kept``                  the same reasons; on build 0 it took about 70 CPU seconds against 3 on build
                                             1, and build 0's coverage is 96.4% (15,270 of 15,841 points) with every
                                             bin, with it or without it
``tb_amb_repair`` on builds 3 and 4          the bench runs on build 0 in CI, which has the longest chain and the load
                                             time target, and the chain and load of builds 3 and 4 run in CI in
                                             ``fuse_load_applied`` and ``fuse_program_roundtrip`` (build 3)
``tb_amb_scheduler`` configuration 98        it is configuration 99 with four link stages instead of one, and the same
                                             cases run in CI on configuration 99 and on the default build
build 4: ``net_scan_time``                   the test runs on the default build in CI, and build 4 keeps
                                             ``net_random_config``, ``net_results`` and ``net_tap_reset``; its run
                                             takes about 180 CPU seconds and gives the 64-collar scan time, which
                                             is a figure of the specification and no target of the requirements
build 0: ``run_end_keyon_full``              ``run_end_keyon`` runs in CI on build 0 with one key-on test and a RUN in
                                             its end cycle and the next, and ``run_end_status`` and ``run_end_cmd``
                                             sweep every offset on builds 0 and 1; the full sweep takes four key-on
                                             tests, about 140 CPU seconds with coverage
build 0: ``status_start_keyon_full``         ``status_start_keyon`` runs in CI on build 0 with the reads of one phase
                                             behind a KEYON and a RUN after a passed key-on test, and with every phase
                                             on build 1; the full sweep takes six default-build key-on tests, about 116
                                             CPU seconds with coverage
build 0: ``status_start_strap_full``         ``status_start_strap`` runs in CI on build 0 with the key-on test aborted
                                             64 cycles after its start, and whole on build 1; the full run takes a
                                             default-build key-on test per trial, about 122 CPU seconds
build 0: ``status_poll_tap_cmd``             the test runs in CI on build 1 with the same cases and phases in under a
                                             second; on build 0 its key-on tests take about 75 CPU seconds
===========================================  ===========================================================================

Each testbench build and each unit bench is compiled with one make job, so that Verilator writes
the per-cycle code of a testbench build into one C++ file and its start-up code into another. Build
1 then compiles in 91 CPU seconds, against 112 with two files of each kind and 404 with a file per
module and class, and build 0 with coverage in 369 against 429 (``make test``, measured one build
at a time on a loaded machine). ``make test`` runs JOBS of these tasks side by side. The unit
benches are the exception to one file of each kind, because the mutant runner reuses their
compiles (see Mutants). The C++ optimisation stays as it was per build: at ``-O0`` a run of
``fifo_drain_mixed`` on build 1 took 100 CPU seconds against 17 at ``-O1``, so ``-O0`` pays only
on builds 4 and 5, whose runs are few, and ``-O2`` on build 0 passed 670 CPU seconds on one file
before it was stopped.

``dv/run_tests.sh`` holds the unit bench entries (``unit_ci`` and ``unit_regress``). A unit bench
script run alone, and the mutant runner, still takes every build and configuration. Build 3 runs
all of its tests in CI, because its runs take a few seconds each. ``make regress`` is run before a
release and after a change to the builds it covers.

Cover points
------------

Cover points are covergroups in ``dv/coverage/amb_cover.sv``, bound into the design modules and
compiled only into the coverage build. Verilator's covergroups report no coverage at run time and
ignore ``binsof``, so every covergroup has plain bins and crosses, takes its values as
``sample()`` arguments, and is read from the coverage data file after the run. Bins of one
covergroup add up over every instance of the module it is bound into. ``make coverage`` lists
every bin with its count and fails when a bin is missed, when a point below has no bins in the
data, or when the data has a point that is not below. A bin that no design state can reach is
excluded by name in ``dv/coverage/exclusions.txt`` with its reason, as the line and branch
exclusions are. The tests in ``dv/tests/cover_tests.svh`` (list ``cover.list``) exist for bins and
branches that the other tests leave unhit on the default build, and ``cover.list`` also runs
``tap_poll`` and ``reset_domains`` on the default build.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Area
     - Cover points
     - Bins
   * - Access
     - ``amb_command_cg.command_cp``, ``amb_command_cg.master_cp``,
       ``amb_command_cg.outcome_cp``, ``amb_command_cg.command_cross``
     - every command but ABORT, by master (APB, TAP) and outcome (accepted, rejected)
   * -
     - ``amb_abort_cg.abort_cp``
     - ABORT from each master (it is never rejected)
   * -
     - ``amb_collision_cg.offset_cp``, ``amb_lost_cg.apb_lost_cp``
     - APB command arrival -2 to 2 cycles from a TAP command's, and the APB command lost to it
   * -
     - ``amb_int_bit_cg.int_bit_cp``, ``amb_int_bit_cg.action_cp``,
       ``amb_int_bit_cg.int_cross``, ``amb_err_bit_cg.err_bit_cp``,
       ``amb_err_bit_cg.action_cp``, ``amb_err_bit_cg.err_cross``,
       ``amb_w1c_cg.w1c_set_cp``
     - every INT_STATUS and ERR_STATUS bit set and cleared, and a W1C in the cycle of a set
   * -
     - ``amb_pop_cg.pop_cp``
     - a FIFO POP from each master
   * - TAP
     - ``amb_tap_state_cg.state_cp``, ``amb_tap_instruction_cg.instruction_cp``
     - every controller state, Pause and Exit2 included, and every instruction at Update-IR
       (IDCODE, NETWORK, BYPASS, the freed codes 1000 and 1001, another unused code)
   * -
     - ``amb_tap_capture_cg.ready_cp``, ``amb_tap_capture_cg.error_cp``,
       ``amb_tap_capture_cg.rejected_cp``, ``amb_tap_capture_cg.lost_cp``,
       ``amb_tap_capture_cg.not_ready_cp``
     - REG_ACCESS captures showing ready, error, rejected, lost and not ready
   * -
     - ``amb_tap_outstanding_cg.start_rejected_cp``, ``amb_tap_outstanding_cg.tap_reset_cp``,
       ``amb_tap_outstanding_cg.core_reset_cp``
     - a start while an access is outstanding, and a Test-Logic-Reset or core reset during one
       (trst_n clears the TAP side at once, before a TCK edge can sample it)
   * - Scheduler
     - ``amb_group_end_cg.end_state_cp``
     - every group end state (PASS, FAIL, TIMEOUT, SKIPPED, ABORTED)
   * -
     - ``amb_sched_cg.first_fit_cp``, ``amb_sched_cg.budget_wait_cp``,
       ``amb_sched_cg.timeout_cp``, ``amb_sched_cg.stall_hold_cp``, ``amb_sched_cg.abort_cp``
     - first fit starting a group past a wider pending one, a group within the budget waiting
       for running ones, a timeout, a timed group's timer held by a diagnostic stall, and an
       abort with pending and running groups
   * - Engine
     - ``amb_order_cg.amode_cp``, ``amb_order_cg.direction_cp``, ``amb_order_cg.order_cp``,
       ``amb_order_cg.mode_cp``, ``amb_order_cg.order_cross``
     - every address order by direction (up, down) and mode (raw, repaired), and the either
       order
   * -
     - ``amb_cursor_cg.cursor_cp``
     - row-fast and column-fast for the binary and complement orders
   * -
     - ``amb_background_cg.background_cp``
     - every background
   * -
     - ``amb_operation_cg.kind_cp``, ``amb_operation_cg.polarity_cp``,
       ``amb_operation_cg.operation_cross``
     - every operation kind with each polarity (an inverse write by its resolved polarity)
   * -
     - ``amb_hammer_cg.hammer_count_cp``, ``amb_pause_cg.pause_cycles_cp``
     - hammer counts of 0, 1 and more, pauses of 0 and more cycles
   * - FIFO
     - ``amb_fifo_cg.production_drop_cp``, ``amb_fifo_cg.diagnostic_wait_cp``,
       ``amb_fifo_cg.local_drop_cp``, ``amb_fifo_cg.both_cp``, ``amb_fifo_cg.pop_arrive_cp``
     - full with production drops, full with diagnostic waits, a local queue drop, both modes
       at once, and a POP in the cycle a record arrives
   * - Analysis
     - ``amb_analysis_cg.scheme_cp``, ``amb_analysis_cg.outcome_cp``,
       ``amb_analysis_cg.analysis_cross``
     - repairable, not repairable and fault table overflow for each scheme (ESP, RM, WORD)
   * - Fuses
     - ``amb_fuse_load_cg.load_cp``
     - load outcomes: blank, applied, CRC error, bad header, bad count, bad order, bad record,
       and a core reset in the middle of a load
   * - Online
     - ``amb_online_outcome_cg.pass_cp``, ``amb_online_outcome_cg.error_cp``,
       ``amb_online_outcome_cg.stop_cp``
     - a pass, an error and a stop drained
   * -
     - ``amb_steal_cg.run_cp``, ``amb_steal_cg.waiting_cp``, ``amb_steal_cg.run_waiting_cross``,
       ``amb_held_cg.write_cp``, ``amb_held_cg.read_cp``
     - first and second steal cycle, with and without a functional access waiting, and a
       functional write merged into and a read answered from the held word
   * - Functional port
     - ``amb_port_wait_cg.access_cp``, ``amb_port_wait_cg.wait_cp``,
       ``amb_port_wait_cg.wait_cross``
     - reads and writes waiting 0, 1 and 2 cycles under online test
   * -
     - ``amb_port_read_cg.port_cp``, ``amb_port_read_cg.latency_cp``,
       ``amb_port_read_cg.read_cross``
     - read latency 1 and 2 for each port kind (SP, 1R1W)
   * -
     - ``amb_port_event_cg.same_word_cp``, ``amb_port_event_cg.across_test_cp``
     - a 1R1W read and write of one word in one cycle, and a request waiting across a test
   * - ECC
     - ``amb_ecc_read_cg.flags_cp``
     - a functional read flagged corrected, uncorrectable, and both (two lanes; excluded on the
       default build, which has no collar of two lanes)
   * -
     - ``amb_ecc_record_cg.class_cp``, ``amb_ecc_record_cg.source_cp``,
       ``amb_ecc_record_cg.outcome_cp``, ``amb_ecc_record_cg.record_cross``
     - each class from each source, and a record filled, overwritten and overflowed
   * -
     - ``amb_ecc_capture_cg.capture_cp``, ``amb_ecc_inject_cg.inject_cp``,
       ``amb_ecc_threshold_cg.threshold_cp``
     - a capture with and without an error in its cycle, an injection armed and taken, and the
       corrected count reaching ECC_CE_THRESHOLD
   * - Scrub
     - ``amb_scrub_start_cg.mode_cp``, ``amb_scrub_wb_cg.kind_cp``,
       ``amb_scrub_demand_cg.outcome_cp``, ``amb_scrub_choice_cg.choice_cp``
     - the mode at each start (transparent, scrub), how a word scrub ends (written back, write-back
       dropped by a functional write, nothing to write, and on a whole-word collar refused for an
       uncorrectable lane or a write, excluded on the default build, which has none), a corrected
       response inserted, already queued, for the word being scrubbed and dropped, and a demand
       word after a patrol word and a patrol word after a demand word
   * - Access network
     - ``amb_net_sib_cg.sib_cp``, ``amb_net_sib_cg.action_cp``, ``amb_net_sib_cg.sib_cross``
     - every SIB of the default build (collar, status and access SIB, banks 0 and 1, collars 0 to
       15) opened and closed by an update
   * -
     - ``amb_net_bank_cg.bank_cp``
     - a capture with each bank's collar entries on the path
   * -
     - ``amb_net_access_cg.key_error_cp``, ``amb_net_access_cg.closing_start_cp``
     - a rejected key, and a start in the scan that closes the access SIB
   * -
     - ``amb_net_reset_cg.reset_cp``
     - ``trst_n``, Test-Logic-Reset and the core reset, each with a SIB open

Targets and how they are measured
---------------------------------

=================================  ===============================================================================  =========
Target                             Measurement                                                                      Status
=================================  ===============================================================================  =========
One access per cycle per collar    macro port trace in ``march_keyon_throughput``, every non-pause element           running
Turnaround at most 6 cycles        idle cycles between the last access of an element and the first of the next      running
Key-on within 2% of the model      KEYON_CYCLES against ``amb_sched_model`` for the default build                   running
Functional wait at most 2 cycles   online test at its highest rate with 90% random functional traffic               running
No functional data corrupted       functional driver images during online test                                      running
Redundancy at least 97%            2,000 clustered and scattered maps per spare configuration, fixed seeds           running
Power-up repair at most 4,096      cycles from core reset release to ready with a full fuse image                   running
Coverage 90% lines and branches    Verilator line and branch coverage over the test list, exclusions with reasons   running
Mutants                            50 one-line mutants drawn by ``dv/mutants/draw.sh``, each against its test        running
=================================  ===============================================================================  =========

Repair schemes compared
-----------------------

``tb_bira_mc`` (run by ``make test``) plays 2,000 fault maps per configuration into ``amb_bira``,
half clustered (cells, 2x2 and small clusters, row and column segments, word-line and bit-line
failures) and half scattered, about 30% of them with faults in spare rows or spare IOs, from fixed
seeds. The rate counts the maps that the exhaustive allocator finds repairable. Analysis time runs
from the end of the program to the result. Area is Yosys with the ASAP7 slow-corner library,
fault table in flops, one shape per scheme.

=======  ==========  ==========  =======  ============  ==============  ==================================
Scheme   Maps        Repairable  Rate     False claims  Cycles (mean,   Area
                                                        max)
=======  ==========  ==========  =======  ============  ==============  ==================================
ESP      16,000      7,797       99.24%   0             62.4, 338       2,806 um², 20,884 cells (4096x72, 4/4)
RM       16,000      7,797       99.29%   0             62.5, 338       2,851 um², 21,307 cells (4096x72, 4/4)
WORD     4,000       2,199       100%     0             2.0, 2          74.6 um², 567 cells (640x32, 8 words)
=======  ==========  ==========  =======  ============  ==============  ==================================

Per configuration (spare rows and spare IOs), ESP and RM:

=============================  ========  ========  =============
Shape                          ESP       RM        Cycles (mean)
=============================  ========  ========  =============
512x64 mux 4, 1 and 1          99.58%    99.58%    31
2048x39 mux 4, 2 and 1         99.60%    99.60%    50
1024x72 mux 4, 2 and 2         99.40%    99.29%    67
4096x72 mux 8, 4 and 4         98.50%    98.59%    186
256x32 mux 2, 0 and 2          100%      100%      9
1024x40 mux 4, 4 and 0         100%      100%      30
320x20 mux 2, 0 and 4          100%      100%      10
512x24 mux 2, 3 and 3          97.47%    97.82%    116
=============================  ========  ========  =============

The two schemes differ only in the line they take once must-repair has nothing to force, and on
these maps that choice rarely matters. WORD repairs every map with at most 8 failing words. Its
area is small because its table is the CAM list itself, but a word-line or bit-line failure uses
up all of its entries at once, so it suits only the small collars it is given.

Mutants
-------

``dv/mutants/draw.sh`` draws each unit's three lines once with ``shuf`` and picks the fault from a
fixed operator list, half of them in control logic, and the table ``dv/mutants/mutants.tsv`` is
committed before a run. ``make mutants`` applies each row to a copy of the tree and runs the row's
test. The runner follows each line through git from the commit that drew it, so a line that only
moved is still found, and a line that was changed or removed reports GONE. Three rows left the table
that way (their lines were rewritten with the online test, the width sum and the word-by-word fuse
read-back), and one replacement each was drawn for their units and kinds. A survivor either has an equivalence proof in
``dv/mutants/eqy`` that the runner reruns, or a written waiver in ``dv/mutants/waivers.txt``, at
most two.

The runner classes each run from the logs that the benches leave in the copy
(``dv/mutants/verdict.sh``), not from what the bench script prints. A Verilator or C++ error in a
build log, or a run in which no simulation started, is NOBUILD. A run stopped by the wall-clock
limit is TIMEOUT, never a kill. A failed test is KILLED only when a simulation log holds the
bench's own failure report: an ERROR or FAIL line from a check or from the cycle watchdog, a failed
assertion or a ``$fatal``. A failed test without one (a crash, a missing tool) is NOVERDICT, and
it fails the stage like a survivor. ``dv/mutants/verdict_test.sh`` checks these rules on recorded
logs before every run. A mutant's bench is built exactly as ``make test`` builds it, so that ``make mutants``, which runs
after ``make test`` in the same build folder, takes from ``make test``'s ccache every file that the
mutated line leaves unchanged. The unit bench scripts run Verilator from the tree root on relative
paths (an absolute path would put the copy's folder into every ``$fatal`` and assertion of the
generated C++), compile each generated file on its own (``--output-groups 0``), and define
``AMB_FAIL_FAST`` in ``make test`` too, because a define of the runner's own would change the
model's header and so every file. A passing bench never reaches it, and a failing bench in ``make
test`` now stops at its first error. The slow code keeps gcc's default ``-O0`` without an
``OPT_SLOW`` flag, so that its precompiled header is a cache entry apart from the fast one: gcc
writes a different header on every compile, and files built against the other one would miss. A
line that adds or removes a variable still changes the header, and the whole bench then compiles
again. Every unit bench script builds through one function, ``amb_unit_build`` in ``dv/lib.sh``,
which holds this Verilator call, so no script can drift from it. Each script adds only its own
warnings, X handling, parameters and sources. The RAM wrapper bench keeps ``-Wall`` without
``-Wno-fatal``, so a lint warning in the wrapper or the macro models fails it. The model
self-test and the Monte Carlo repair bench have one configuration each and no mutant row, so
they pass ``--output-groups 1`` and compile their per-cycle and start-up code as one file each,
at ``-O1``. A file per module and class had raised the self-test to 69 CPU seconds in ``make
test``, against 29 before and 27 now. When the first ten scripts moved onto the function, the generated
``.cpp`` and ``.h`` files of all 29 configurations of those benches were compared with those of
the old scripts and were identical, except the bira bench's, which now defines ``AMB_FAIL_FAST``
like the others (its harness already tested the define), and the fifo bench built with the old
scripts and then the new ones into one cache took 39 of 39 files from it.

``dv/mutants/benches.txt`` gives a row settings of its bench script that pick the bench, build,
seed or harness that kills it. The runner runs those settings first and the whole test when they
do not kill. A row with an equivalence proof or a waiver runs only its settings, because the proof
or the waiver decides it, but those settings must still build the mutated line. The runner reads
the sources of each build from Verilator's ``__ver.d`` files and reports NOTEST when no build read
the mutated file. m42 runs one seed of the register cases of build 0, where its proof is, m40 and
m49 run the online bench's ``sp1`` harness, and m44, whose line only the ECC shapes build, its
``ecc_whole`` harness. The online bench script passes ``HARNESSES`` (``sp1``, ``sp2``, ``dual1``,
``dual2``, ``ecc_sp``, ``ecc_dual``, ``ecc_whole``, ``ecc_whole2``) to ``tb_amb_online`` as a string parameter. The bench looks each name up in its own
harness table and builds only those port shapes, and a name that the table lacks stops the build
with ``$fatal``. The ECC report bench script takes ``BENCHES``. Every online row and m51 were
paired by applying each row to a copy the way the runner does and trying the shapes cheapest
first, keeping the first whose own failure report killed it:

========  =====================================  ===================  ==================
Rows      Setting                                CPU s before         CPU s after
========  =====================================  ===================  ==================
m29       ``HARNESSES=sp1``                      87                   21
m30       ``HARNESSES=sp1``                      99                   7
m41       ``HARNESSES=sp1``                      233                  7
m45-m48   ``HARNESSES=ecc_whole``                253, 284, 134, 127   56, 56, 35, 31
m28, m40  ``BENCHES=tb_amb_online_ctrl`` (eqy)   141, 139             0, 0 (m28 since waived)
m51       ``BENCHES=tb_amb_ecc_collar``          23                   3
========  =====================================  ===================  ==================

These are the CPU seconds of each row's bench run, after ``make test``'s own run of the bench in
the same build folder, on a machine that other jobs kept loaded. The eleven online and m51 rows,
with the runner's verdict self-test and four eqy proofs, took 1,767 CPU seconds before the
pairing and 517 after, 11 passed and 0 failed both times, every kill from the setting alone.
Later rows of one shape take the earlier row's unchanged files from the cache. m28 had a recipe
when the table was measured. Since its waiver it runs the sp1 harness (``HARNESSES=sp1``), because
a waived row runs only its setting, in 25 CPU seconds against 168 for the whole bench. m51 sits in the
collar, which the ECC record bench never builds, so its three record builds were wasted. The same
split of the collar port bench (m21, m38 and m39, 31, 27 and 93 CPU seconds each) was estimated at
60 to 80 CPU seconds and not made.

Until then m40, m44 and m49 ran the online controller bench, which builds none of their files, so
their runs had exercised nothing of the mutants. They now build the harnesses named above, which
costs CPU time. m44 builds ``ecc_whole`` first, and m45 then takes that shape from the cache.
Instead of the port bench, the collar bench now runs m21 and m39. It kills m21 at the engine's
read-resolve assertion and m39 at an assertion of the port without ECC, and its build is smaller
than the ten port shapes. m38 changes the ECC datapath, which only the port bench builds, and
stays on it. m42 no longer builds the network cases. Each row was run through the runner, and every
kill came from its setting alone:

========  =====================================================  ============  ============
Row       Setting                                                CPU s before  CPU s after
========  =====================================================  ============  ============
m21       ``BENCHES=tb_amb_collar``                              32            15
m39       ``BENCHES=tb_amb_collar``                              106           13
m42       ``BUILDS=0 SEEDS=1 CASES=register`` (eqy)              34            12
m40       ``BENCHES=tb_amb_online HARNESSES=sp1`` (eqy)          0             9
m44       ``BENCHES=tb_amb_online HARNESSES=ecc_whole`` (eqy)    0             54
m45       ``BENCHES=tb_amb_online HARNESSES=ecc_whole``          53            23
m49       ``BENCHES=tb_amb_online HARNESSES=sp1`` (eqy)          0             8
========  =====================================================  ============  ============

These are the bench runs alone, 225 CPU seconds before and 134 after. The runner also writes each
proof's wall and CPU seconds to ``times.txt``, on a line that gives ``eqy`` in place of the test.
We ran the runner of ``make mutants`` (``dv/mutants/run_mutants.sh``) twice after one run of the
unit benches, each from a copy of that compiler cache, with ``JOBS=2`` on cores that other jobs kept loaded. Both gave 58 passed and
0 failed. Before the change the stage took 2,557 CPU seconds (1,398 in bench runs and 1,128 in the
six proofs, by eqy's own count) and 2,865 s, and after it 2,270 CPU seconds (1,243 and 996) and
1,591 s. The second run had a less loaded machine for most of its time: the rows that did not
change took 1,173 and 1,109 CPU seconds and the unchanged proofs 132 fewer, so about 90 of the 287
CPU seconds come from the change. The proofs are nearly half of the stage (m42 330 CPU seconds, m40
188, m49 171, m34 162, m23 103, m44 42). The dearest rows left are the bira rows (m24 137, m22 96
and m23 50), whose script has no setting that picks a case, m33 (80, killed late in the first
build of the repair bench), m14 (63) and m46 (55).

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A proof counts only if it would fail on a real difference. Every recipe lets eqy form its own
partitions at matched nets, with no group, and leaves a net unmatched only with a reason written
in the recipe. eqy's ``sat`` strategy runs ``sat -tempinduct -set-init-undef -set-def-formal``,
and once a partition holds a flop of the gate those two options contradict each other, so the
base case from the initial state is never checked. A real difference behind a flop then usually
ends as "equivalence unknown", but sat's induction step alone passed a planted reset value of
``running_q`` in the collar port (a flop whose next state is a constant), so a sat pass on a
partition with a flop is no proof. The ``sby`` strategy (smtbmc with yices, at the depth stated in
the recipe) checks every partition from the initial state and reports "partitions not
equivalent" with a counterexample. No partition of these recipes holds a flop behind another flop,
so depth 2 covers one.

* m23, m40, m42 and m44 run sby first, then sat. Every partition is then checked from the initial
  state.
* m34 and m49 run sat first and sby for what sat leaves open, because sby first takes about 25 CPU
  minutes on their 2,892 and 3,461 partitions. Their mutants cannot make the kind of difference
  that sat misses: m34 changes the decoder's combinational logic, whose partitions hold no flop
  (the flops of its wrapper are the same in gold and gate), and m49 changes a tie-off that has no
  load. On m49's port, the planted reset value of ``running_q`` passed this recipe (it failed with
  sby first, in 1,486 CPU seconds), which is listed in ``dv/known_issues.txt``.

Each recipe was run as the runner runs it, on the mutant and on a planted difference that passes
through a register of the mutated module, and with sby first also on a planted reset value. The
planted differences are deliberate test bugs, applied to scratch copies only:

* m23, ``amb_bira_alloc`` at its default shape: ``amb_bira_alloc.sv:491``,
  ``col_count_q <= init_col_count;`` to ``col_count_q <= init_col_count ^ count_t'(1);`` (register
  ``col_count_q``), not equivalent by sby.
* m34, the decoders of the four lane widths with registered outputs (``m34_top.sv``):
  ``m34_top.sv:131``, ``data16 <= data16_d;`` to ``data16 <= data16_d ^ 32'd1;`` (register
  ``data16``), unknown by sat and not equivalent by sby at step 1. A second plant inside the
  decoder (an XOR of a syndrome row turned into XNOR) failed at the partition before the wrapper's
  registers.
* m40, ``amb_transparent`` at collar 4 of the default build: ``amb_transparent.sv:382``,
  ``save_q <= save_d;`` to ``save_q <= save_d ^ DataW'(1);`` (register ``save_q``), and the reset
  value of ``en_q`` at ``amb_transparent.sv:253`` from 0 to 1, each not equivalent by sby.
* m42, ``amb_apb_command`` at the default build: ``amb_apb_command.sv:408``,
  ``write_data <= merged;`` to ``write_data <= merged ^ 32'd1;`` (register ``write_data``, an
  inverted write-data bit as in the case that a grouped recipe had passed), and the reset value of
  ``write_pending`` at ``amb_apb_command.sv:393`` from 0 to 1, each not equivalent by sby.
* m44, ``amb_scrub``: ``amb_scrub.sv:179``, ``demand_q <= pick_demand`` to ``demand_q <=
  !pick_demand`` (register ``demand_q``), and the reset value of ``demand_q`` at
  ``amb_scrub.sv:177`` from 0 to 1, each not equivalent by sby.
* m49, ``amb_collar_port`` at collar 15 of the default build: ``amb_collar_port.sv:287``,
  ``test_q.capture <= test_capture;`` to ``... <= !test_capture;`` (register ``test_q``), unknown
  by sat and not equivalent by sby.

Every mutant was proved (DONE PASS) and every planted difference failed its recipe (DONE FAIL),
except the reset value of ``running_q`` under m49's recipe, described above. With sby first the
proofs take about 120 CPU seconds (m23), 220 (m40), 380 (m42) and 40 (m44) on a loaded machine,
and m34 and m49 about 165 and 180.

Two rows are waived in ``dv/mutants/waivers.txt``, the most the table allows, both reset values
that no test can see:

* m16, the reset value of the engine's ``cur_valid_q`` (0 to 1). It lasts only until the first
  start or abort clears it, and until then ``busy_q``, ``stall_q``, ``addr_valid_q`` and ``cur_q``
  keep every reader inactive. eqy cannot prove it without grouping nets. At the engine, ``busy_q``
  is also the ``busy`` output, which eqy cuts into a free input even when it is left unmatched. At
  the collar, where ``busy`` is internal, the clearing term is shared with the address generator's
  flush, which eqy then cuts as well, and that run was stopped after 18 minutes with partitions
  failing through it.
* m28, the reset value of ``wr_wait_q`` in the online engine (0 to 1). It raises the read order
  hold in reset and in the first cycle after it, when the read ready is low anyway because
  ``running_q`` is still low, and ``wr_first_q`` reads it only with both requests, which
  ``open_base`` keeps low in that cycle. Its recipe with sat first passed it, which is no proof for
  a reset value, and sby first on the 3,311 partitions of the port takes about 30 CPU minutes.
  Run once outside CI with sby first, that recipe proved the mutant (DONE PASS) in 1,616 CPU
  seconds and 1,823 s on a loaded machine, past the runner's limit of 1,800 s. The recipe is not
  kept, so the runner builds and runs the online bench's sp1 harness against m28 and reports the
  waiver.

In the two-core ``.ci/run`` (``taskset -c 0,1``, ``JOBS=2``, no other process on those cores),
``make mutants`` gave 40 passed and 0 failed in 942 s and 1,815 CPU seconds, after ``make test`` in
the same build folder. In the two-core run of the release it had taken 2,098 s and 3,501 CPU
seconds for 30 rows, beside other jobs on the same cores.

Ten rows (m44 to m53) were drawn over the lines that scrubbing added or changed since the last
commit before it: five in the engine (``amb_transparent.sv`` and ``amb_scrub.sv``), one in the
port, two in the ECC report and collar window, and two in the hub's start check, five of them
control lines. The port's new lines hold no control line, so the engine took the port's second
row. m44 (an extra pass of the queue's insert loop, which touches an entry that does not exist)
and m49 (the corrected-response tie-off of a collar without ECC, which drives nothing) are proved
equivalent by eqy with recipes that group no more than the module's own outputs, and each recipe
was shown to fail on a planted real difference. m51 survived its first run and is killed by a case
added to the ECC collar bench, and the access bench gained the scrub mode and start checks that
kill m52. m45 to m48 ran the whole online bench in that run, about 130 to 310 CPU seconds each,
and now run its ``ecc_whole`` harness alone (see the pairing table above). In the two-core
``.ci/run`` with scrubbing, ``make mutants`` gave 50 passed and 0 failed in 1,730 s and 3,172 CPU
seconds.

Eight rows (m54 to m61) were drawn over the access network's lines: ``amb_sib.sv`` and
``amb_tap_network.sv`` whole, and the lines of ``amb_tap.sv`` and ``amb_tap_bridge.sv`` changed for
the network, four of them control lines, against the access bench. Every one is killed on the
first seed of build 0 (``make mutants MUTANTS="54 55 56 57 58 59 60 61"`` outside CI, 8 passed and
0 failed): m55 (a start taken while one is outstanding) and m59 (a SIB capturing whenever its
parent is open) by the bench's own checks, the other six by the network's assertions (an on-path
flag above its parent's, STATUS shifting off the path, a SIB opened by Test-Logic-Reset, the path
changing outside Update-DR, a capture off the path, a key error off the path). In the two-core
``.ci/run`` with the access network, ``make mutants`` gave 58 passed and 0 failed in 2,715 s and
4,577 CPU seconds: 50 killed, 6 proved equivalent and 2 waived. Each network row builds the access
bench again, in 115 to 126 CPU seconds, and m61 in 665.

The network's SVA bench was then given a unit script (``dv/unit/network``), and m54 and m56 to m61
were paired with it, because each rebuild of the access bench took 115 to 126 CPU seconds (m61
665). Run through the runner on that bench alone (``MUTANTS="54 56 57 58 59 60 61"`` outside CI),
all seven were killed on its two-collar configuration by the harness's assertions (``a_sib_load``
for m54 and m59, ``a_status_value``, ``a_config_reset``, ``a_config_change``,
``a_access_capture`` and ``a_start_on_path``), in 68 s and 68 CPU seconds for the seven. m55
changes the bridge, which that bench leaves out, and stays on the access bench. In the two-core
``.ci/run`` with this pairing and the settings above, ``make mutants`` gave 58 passed and 0 failed
in 1,213 s and 2,246 CPU seconds: 50 killed, 6 proved equivalent and 2 waived, with 1,177 CPU
seconds of bench runs and 1,049 of eqy proofs.

Formal
------

``make formal`` runs SymbiYosys on small instances. Each property is an immediate assertion in a
formal wrapper and also a concurrent assertion that Verilator runs in the same wrapper. A bounded
proof states its depth, and an undecided proof counts as a failure.

* Failure FIFO, 3 collars and depth 4, production and diagnostic mode, with pops and clears: a free
  symbolic record is delivered once and intact, nothing is lost or duplicated, the diagnostic mode
  never drops, and the overflow count matches the drops. Its cover task runs on yices (4.4 to 6.6 CPU seconds against 6.8
  to 9.4 on bitwuzla).
* Online port, SP latency 1 and 2 and 1R1W latency 1: every functional access waits at most two
  cycles, a functional read returns what a plain memory would, and the held word is restored with
  every functional write merged in order. The unbounded read and restore proofs of SP latency 1 run
  abc's ``scorr`` and ``dc2`` ahead of pdr, because pdr alone, whose schedule over the outputs
  depends on wall time, once missed the 900 s limit on the restore proof with its core shared
  three ways in a two-core CI run.
* ECC code, per lane width (16, 32, 64 and 128 data bits) and two lanes. The encoder and decoder
  are combinational, so each proof has depth 1. A codeword proof checks the encoder's check bits
  against the table and that each lane's syndrome is the XOR of the columns of its inverted bits. A
  flags proof takes that as an assumption: for any data word it encodes, inverts no stored bit, any
  one, any two or every stored bit, and decodes. A word without an error returns its data with no
  flag, every single error is corrected with the syndrome of its column, and every double error
  and the full inversion are flagged uncorrectable. A cover task per width shows that the
  assumptions can be met. The flags tasks of the 128-bit and 64-bit lanes run on bitwuzla (22 and
  4.5 CPU seconds against 32 and 7.4 on yices), and the narrower lanes stay on yices.
* Online port on an ECC collar (a 22-bit word that starts as a codeword), SP and 1R1W: the same
  wait, read and restore properties, the read and restore ones bounded at depth 10 because the
  PDR engine did not converge on them.
* Scrub mode of the online port, on ECC shapes of two 16-bit lanes (SP latency 1 and 2, 1R1W
  latency 1) and a whole-word two-lane shape: the engine writes only lanes that the scrub read
  corrected and that no functional write has touched since (on the whole-word shape only a word
  with a corrected lane, no uncorrectable lane and no write since the read), every accepted
  functional write reaches the macro in its cycle with its codeword and lane mask, and the wait
  bound, all unbounded. The data proof, bounded at depth 10 on SP latency 2, 1R1W and the
  whole-word shape, shows that each lane ends as its expected codeword (the functional writes in
  order) plus only its own stored error bits, so a corrected lane loses its error and an
  uncorrectable lane's stored bits never change. Stored lanes start with 0, 1 or 2 bit errors, and
  misreads and upsets are at most one bit per lane. Each lane's data is all zeros or all ones in
  the data proof, because with free data bits the bounded check did not finish depth 10 in 400 s.
  The ECC code proofs cover every data value, and the port proofs use free data. Cover tasks show a
  write-back, a dropped write-back and a demand scrub within 10 steps.
* Access network, two collars in one bank, with REG_ACCESS cut to 10 bits (start, key and write)
  and STATUS to 2 bits (the ``ACCESS_W`` and ``STATUS_W`` parameters of ``amb_tap_network``). The
  harness drives the network through the TAP controller of the design (``amb_tap``), so NETWORK
  has to be shifted into the instruction register from TDI before the network sees a strobe, and
  ``trst_n``, TMS, TDI, the capture values and the collar results are free after the first step.
  Each solver step is one TCK edge, so the capture and shift at the rising edge and the update and
  the TDO flop at the falling edge take turns as in the RTL. The checker computes the expected path
  of a scan from ``sib_open`` at Capture-DR by the specification's rule, never from the design.
  Five proofs, all unbounded (abc pdr, the length proof after abc's ``scorr`` and ``dc2``, which took
  47 to 57 CPU seconds against 68 to 97 with plain pdr):

  - Path: REG_ACCESS, STATUS and each result TDR capture and shift only on the path fixed at
    Capture-DR and hold their shift flops otherwise, a capture loads the capture value, a SIB's
    update flop changes only at the falling edge in Update-DR with its own on-path flag, and the
    start and the key error come only in Update-DR with the REG_ACCESS flag set.
  - Configuration: ``sib_open`` changes only at the falling edge in Update-DR under NETWORK or in
    Test-Logic-Reset, is 0 while ``trst_n`` is low and from the first rising edge in
    Test-Logic-Reset, and its bits outside the build stay 0.
  - Key: the start is exactly Update-DR with the REG_ACCESS flag, start 1 and key 0x4B, and the key
    error exactly the same with any other key.
  - Length: a free bit shifted in at any shift of a scan is at the network's TDO end after exactly
    as many shifts as the path is long, Pause-DR included, for every SIB configuration, and the
    controller's TDO pin carries it from the next falling edge in Shift-DR.
  - Payload: in Update-DR, when that bit stands in REG_ACCESS by the specification's scan bit
    positions, the payload bit there holds it.

  A cover task (depth 90) reaches a collar result shifting on the path, a rejected key and the
  tracked bit at the TDO pin through an open result. The STATUS and result shift flops are not
  visible at the network's ports, so the proof script connects the checker to ``status_shift`` and
  ``result_shift`` after flattening, and a rename of either stops the run with an error.
  ``tb_amb_net_sva`` runs the same properties as concurrent SVA on the two-collar network and on a
  nine-collar network in two banks with the shipped widths, 3,000 scans each, with scans 1 to 3
  bits short or long, pauses, instruction changes and resets of both kinds, and it also checks
  that each SIB's update flop loads the tracked bit (that proof took about five minutes of CPU and
  is not in ``make formal``). Each property was shown to fail on a deliberate test bug in a
  scratch copy (16 faults, among them an on-path flag set without its parent, STATUS or a result
  captured off the path, the start gated by the SIB's update flop instead of its flag, a SIB not
  closed by Test-Logic-Reset, a key bit ignored, and a shift multiplexer that skips a flop). Two
  SIB faults pass and are equivalent: an update without the SIB's own flag, and an update also in
  Capture-DR, because a SIB's shift flop equals its update flop whenever it is off the path. The
  bridge and the values that the collar result synchronizer passes on, with its agreement rule,
  are outside these proofs.

  With the design's own controller in the harness, these deliberate test bugs were applied to a
  scratch copy as well:

  .. list-table::
     :header-rows: 1

     * - Test bug
       - Fails
     * - ``amb_tap`` TDO flop on the rising edge of TCK
       - length (TDO pin), twin ``a_tdo``
     * - ``amb_tap`` TDO from the IDCODE and BYPASS register under NETWORK
       - length (TDO pin), twin ``a_tdo``
     * - ``amb_sib`` shift stage taking TDI when open and the segment when closed
       - length (both ends), twin ``a_sib_load``
     * - ``amb_tap_network`` REG_ACCESS captured by the access SIB's on-path flag instead of its
         update flop
       - path (``p_access_capture``), twin ``a_access_capture``

Results and depths are in the README's measured results.

Layout build and gate level
---------------------------

``make test`` runs ``march_faults`` (March C- in raw mode with stuck-at, transition and coupling
faults on every collar, checked against the model) on the layout build at RTL. ``make gates``
synthesizes ``amb_pnr_top`` with the flow and runs two checks on the netlist outside CI:

* The same ``march_faults`` test in Verilator, with cell functions that Yosys writes from the
  platform's Liberty and the testbench unchanged (the netlist takes the place of the RTL). The
  platform's Verilog cell models are used only in the Icarus run.
* The reset from X in Icarus (``dv/gates/tb_reset_x.sv``): every flop and macro starts at X, both
  resets fall at 1 ps and are released six cycles later, and from the first clock edge to 400
  cycles after the release the bench checks on every edge that ``tdo_en``, ``pready``, ``pslverr``, ``irq``,
  ``fuse_req_valid``, ``keyon_done``, ``keyon_pass`` and each collar's ``rd_ready``, ``wr_ready`` and
  ``rd_valid`` are known. The macro models count unknown read and write enables over the same
  window, and the run fails unless every macro of the netlist reports and none saw one.

The testbench's functional driver and the online tests model byte enables, so they do not yet
cover a whole-word collar, and only ``march_faults`` is listed for the layout build.

Not run yet
-----------

* The LFSR prefetch queue runs in ``amb_engine_tb`` on that bench's shapes. The worst window
  shortfall is computed by the reference model for the smallest depth of every width (the worst
  case of the width) in ``march_model_check`` (``make test``), which finds at most 4 addresses
  against the 16-entry queue, but not by simulating the RTL on every depth.
* The scheduler's and the collar engine's own timing figures for the key-on length are nominal in
  the model, within the 2% tolerance.
* A start after a TAP reset that is accepted while the core is still finishing the handshake of
  the dropped access (interface specification, Register access protocol) is not reached by a
  top-level test. After a TAP reset the host scans the IR, opens the access SIB and scans REG_ACCESS with start set, and
  at 50 MHz TCK that rescan takes about 570 core cycles, long after the core has finished the
  dropped access (a collar window read answers within 40 cycles). ``tb_access`` does not check it
  either. In its TAP and reset tasks the next start comes only after the dropped access has ended
  at the core (the bench waits for the collar stub to go idle, or for 20 cycles and a capture), or
  after a core reset that clears the core's half of the handshake.
