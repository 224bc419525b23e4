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
per main and spare-row macro, and the fuse model. Everything else is in classes:

* ``amb_apb_driver`` runs APB4 transfers with random idle gaps and follows ``pready``.
* ``amb_tap_driver`` steps TMS and TDI on TCK, scans IR and DR, and runs the register access
  protocol (start, poll, capture). A DPI-C ``remote_bitbang`` server (``dv/tb/amb_bitbang.c``) lets
  OpenOCD drive the same pins in the OpenOCD test.
* ``amb_func_driver``, one per collar, issues random functional reads and writes at a set port
  utilization, keeps its own image of the memory, and checks every returned read word against it.
  A 1R1W read that meets a write to the same word in one cycle must return the old value.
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
runs every line with assertions on. Random choices come from the seed on the line, so every run is
repeatable.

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

Redundancy analysis, repair and the online test get their own model classes when those units are
built: an exhaustive NumPy allocator for the repair-rate target, and a transparent-test model that
replays functional traffic against the word under test.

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
       read is checked against the image, and at the end of each pass every word is read back and
       compared.
     - planned
   * - A repaired address never reaches a failed row, column or word.
     - The macro monitors flag every functional or repaired-mode access that reaches a row, IO or
       word that the fault map marks failed and the applied repair covers.
     - planned
   * - Fuse image, chain and collars round-trip bit-exact.
     - The repair signature that the model allocates is programmed, loaded at power-up and read back
       through the chain, and all three are compared bit by bit.
     - planned
   * - The set of faults detected equals the model's prediction, with misses listed.
     - Every record is matched in order per collar against the model's list. Every fault whose lone
       run fails must be detected, and the faults the program misses are printed by name.
     - running

Tests
-----

Top-level tests, by area (build in brackets where it is not the default):

=====================================  ===================================================================================
Test                                   What it checks
=====================================  ===================================================================================
``idcode_bypass``                      IR capture, IDCODE after reset and after Test-Logic-Reset, BYPASS, STATUS register
``reg_reset``                          every register's reset value and access type, unmapped addresses
``reg_access``                         read-write bits, partial strobes, value checks, W1C, write-only reads, TAP errors
``shadow_run``                         writes during a run reach only the shadows, the next RUN takes them
``cmd_busy``                           rejection while busy per master, ABORT always taken, errors while idle
``cmd_same_cycle``                     TAP and APB commands at every offset around one cycle
``irq``                                every interrupt source, enable at once, W1C against a set in the same cycle
``reset_domains``                      each reset alone in mid-traffic, core reset during a TAP access, TAP reset mid-access
``reset_first_cycle``                  APB and TAP access in the first cycle after each reset, TAP request at core release
``tap_poll``                           polling before ready, rejected start, no repeated result
``fifo_drain_mixed``                   FIFO drained by both masters interleaved, no record torn, lost or repeated
``keyon_func``                         strap high: no functional access until key-on done, data written after it reads back
``func_traffic``                       random functional traffic on every collar with runs on some groups
``openocd_march``                      OpenOCD over remote_bitbang runs March C- and reads the result
``march_faults``                       March C- raw mode with stuck-at, transition and coupling faults on every collar
``march_faults_tap``                   the same read through the TAP
``march_clean_cm/cp/cb`` (builds 0-4)  fault-free built-in programs on every build, access counts and no records
``march_clean_raw`` (builds 0, 3)      raw mode over spare rows and spare IOs
``march_dr04_spare_row`` (build 2)     stuck cell in spare row 2 of the 65,536-word collar
``march_dr06_hammer``                  diagnostic mode, FIFO full inside a hammer element
``march_dr06_recovery``                diagnostic mode, write-recovery fault, stalls between write and read
``march_keyon_throughput``             one access per cycle, turnaround at most 6, key-on length within 2% of the model
=====================================  ===================================================================================

Unit testbenches, each run by its own script and by ``make test``:

=======================  ========================================================================================
Bench                    What it checks
=======================  ========================================================================================
``tb_access``            register file, APB and TAP paths, command path, resets of each domain, against stubs
``tb_amb_scheduler``     first fit, budget, one start and one retire per cycle, timeout with stalls, abort, key-on
``amb_engine_tb``        every address order and mode on every shape, raw and repaired, turnaround, stall and rerun
``tb_amb_collar_port``   functional and test mux, SP and 1R1W, latency 1 and 2, byte enables, scramble, compare
``tb_amb_collar``        the whole collar with an engine stub sequence and an SRAM model
``tb_amb_fail_fifo``     arbiter fairness, ordering per collar, production drops and diagnostic back-pressure
=======================  ========================================================================================

Every design review finding has its test named in the design review table. Findings whose unit is not
built have a planned test there and a line in the known issues.

Resets. Each reset is applied alone in mid-traffic and an access is made in the first cycle after it
ends, for the APB, the TAP and the functional ports (``reset_domains``, ``reset_first_cycle``). The
checks are the rules of the interface specification: no transfer completes during reset, a TAP reset
never changes core state, and a core reset makes no TAP access happen twice or unasked.

Cover points
------------

Verilator's covergroups report no coverage at run time, so cover points are written as covergroups
with plain bins and crosses and read from the coverage data file after the run. The plan:

* Access: every command from each master, accepted and rejected, commands from both masters at
  offsets of -2 to 2 cycles, every ERR and INT bit set and cleared, and a W1C in the cycle of a set.
* TAP: every instruction, captures showing each of ready, error, rejected and lost, a start
  rejected while outstanding, and a TAP or core reset during an outstanding access.
* Scheduler: every group end state, a group skipped over budget, first fit starting a later group
  past a wider pending one, a timeout during a stall, and an abort with pending and running groups.
* Engine: every order by mode by ``col_fast``, every background, every operation kind with each
  polarity, hammer counts of 0, 1 and more, pauses of 0 and more, and raw and repaired mode.
* FIFO: full with production drops, full with diagnostic waits, both at once, a POP from both
  masters, and a POP in the cycle a record arrives.
* Functional port: a 1R1W read and write of one word in one cycle, a functional request waiting
  across a test start and end, and read latency 1 and 2 for each port kind.

Targets and how they are measured
---------------------------------

=================================  ===============================================================================  =========
Target                             Measurement                                                                      Status
=================================  ===============================================================================  =========
One access per cycle per collar    macro port trace in ``march_keyon_throughput``, every non-pause element           running
Turnaround at most 6 cycles        idle cycles between the last access of an element and the first of the next      running
Key-on within 2% of the model      KEYON_CYCLES against ``amb_sched_model`` for the default build                   running
Functional wait at most 2 cycles   online test at its highest rate with 90% random functional traffic               planned
No functional data corrupted       functional driver images during online test                                      planned
Redundancy at least 97%            2,000 clustered and scattered maps per spare configuration, fixed seeds           planned
Power-up repair at most 4,096      cycles from core reset release to ready with a full fuse image                   planned
Coverage 90% lines and branches    Verilator line and branch coverage over the test list, exclusions with reasons   planned
Mutants                            30 one-line mutants drawn by ``dv/mutants/draw.sh``, each against its test        running
=================================  ===============================================================================  =========

Formal
------

SymbiYosys proves, at small sizes, the properties that simulation misses most easily: the
failure FIFO with the collar stall logic losing or duplicating no record, the two-cycle stall bound
of the online arbiter, and the transparent restore. Each property is an immediate assertion in a
formal wrapper and also a concurrent assertion that Verilator runs. A bounded proof states its depth,
and an undecided proof counts as a failure. The FIFO proof comes first, and the other two wait for the
online test.

Not run yet
-----------

* Online test, redundancy analysis, repair chain and fuses: their invariants, targets and design
  review tests are planned, and the known issues list each one.
* The LFSR prefetch queue runs in ``amb_engine_tb`` on that bench's shapes. The worst window
  shortfall is computed by the reference model for the smallest depth of every width (the worst
  case of the width) in ``march_model_check``, which finds at most 4 addresses against the
  16-entry queue, but not by simulating the RTL on every depth.
* The scheduler's and the collar engine's own timing figures for the key-on length are nominal in
  the model, within the 2% tolerance.
* Coverage and cover points, formal proofs, the gate-level run from X, and ``make pnr``.
