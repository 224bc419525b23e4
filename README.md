# Algedi-MBIST

Algedi-MBIST is a memory built-in self-test and self-repair subsystem for up to 64 embedded SRAM
instances, written in SystemVerilog. One hub carries the IEEE 1149.1 TAP, an APB4 slave with an
interrupt, the scheduler, the microcoded March sequencers, the failure FIFO, the repair chain and
fuse controller, and the online test controller. One collar per SRAM sits between the functional
logic and the macro, runs the test at one access per cycle over its own address range, analyses
its fails, steers repaired accesses to spare rows, spare IOs and spare words, and runs the
transparent online test.

```
   TAP (tck)      APB4      irq   keyon_req/done/pass        fuse port
      |             |        ^          |                       |
  +---v-------------v--------+----------v-----------------------v------------+
  | amb_hub  tap -> bridge -> apb_regs/status -> scheduler -> march_seq xS    |
  |          repair_ctrl + fuse_ctrl (chain, image, CRC)   online (mask, rate)|
  |          fail_fifo <- round-robin tree <-----------+           |          |
  +------------------^---------------------------------|-----------|----------+
                     | fail records      amb_link      | cmd       ^ rsp
  +------------------|---------------------------------v-----------|----------+
  | amb_collar x N   capture <- compare <- port <- engine (addr_gen, data_gen)|
  |                  bira (fault table, ESP/RM/WORD) -> repair_reg (chain)    |
  |                  func_req/func_rsp <-> port (CAM, spare row, IO shift,     |
  |                  transparent engine) <-> main macro, spare-row macro      |
  +--------------------------------------------------------------------------+
```

## Features

- TAP with IDCODE, BYPASS, a register access data register (start bit, polling, reject while busy,
  lost on a reset of either domain) and a status register; four-phase TCK-to-core handshake.
- APB4 slave with wait states, PSTRB and PSLVERR, shadowed configuration latched by each command,
  write-one-to-clear status and a level interrupt. The TAP and the APB share one register file.
- Scheduler with a shape table, eight groups, first-fit start under a toggle budget, per-group
  timeout that ignores diagnostic stalls, abort, and the key-on test (strap or command).
- March sequencer slots with a per-collar element index, so shallow collars never wait for deep ones.
  Built-in March C- (10N), March C+ (14N) and checkerboard, and a 64-entry loadable store.
- Operations: read-and-compare, write, inverse write, hammer read and write, pause.
- Address orders: binary, Gray, complement, LFSR (one primitive polynomial per width 6 to 17,
  four states per cycle), walking; up, down, row-fast and column-fast; raw space with spare rows.
- Backgrounds: solid, physical checkerboard, row and column stripes, 55/AA pairs, per-operation
  polarity.
- Collar: functional and test muxing, SP and 1R1W, read latency 1 or 2, byte enables, row scramble,
  pipelined compare up to 148 bits, one record per failing read operation (one per hammer), local
  fail queue, and saturating fail counters per IO and per failing row that software reads after a
  run.
- Failure FIFO of 64 records, non-destructive head read from either master and explicit POP.
  Production mode drops and counts on overflow; diagnostic mode stalls at an address boundary and
  resumes by rerunning the program at speed with capture suppressed up to the stop point.
- Redundancy analysis per collar: fault table with stored IO vectors, must-repair during the test,
  ESP or RM allocation over spare rows and spare IOs, WORD repair through an 8-entry CAM, and a
  coverage check before any repair is claimed.
- Repair steering in the functional path (word CAM, spare row, per-bit IO shift from registers),
  one serial repair chain through every collar, fuse image with records for used spares only and a
  CRC-32, programming with blank check, a bit-for-bit read-back of every word written (the first
  failing word is reported) and header last, and power-up load with record checks that releases
  the functional ports on every outcome.
- Online transparent test: read, inverse write, read and compare, restore per word, in idle or
  stolen cycles, with functional writes to the held word merged in order, per-pass signatures, and
  at most two cycles of functional wait.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL and file lists (`rtl/amb.f` is the whole design) |
| `rtl/pkg/amb_pkg.sv` | configuration struct, builds, link and port types, register map |
| `dv/` | testbench, reference model, memory and fuse models, unit testbenches, test lists |
| `dv/ra/` | exhaustive repair allocator and fault map generator (Python, NumPy) |
| `dv/formal/` | SymbiYosys proofs of the failure FIFO and the online port |
| `dv/coverage/` | coverage build, exclusions with reasons, cover points |
| `dv/mutants/` | mutant table, draw and run scripts, waivers |
| `doc/` | interface specification, architecture, design review, verification plan |
| `rtl/pnr/` | layout build wrapper: the platform macros at each collar's macro ports, and the units laid out alone |
| `dv/mem/` | SRAM and fuse models, and our models of the platform macros of the layout build |
| `dv/gates/` | gate-level reset bench for Icarus |
| `sw/amb_regs.h` | C register header |
| `syn/` | lint, elaboration, synthesis, layout and gate-level scripts, ASAP7 flow configuration, constraints |

Builds are selected by the `BUILD` parameter of `amb_top`: 0 default (16 collars), 1 minimum (one
64x8 collar), 2 maximum shape (65536x144, four spare rows and columns), 3 spare sweep, 4 64 collars,
5 layout (three collars on the ASAP7 platform macros, top `amb_pnr_top` in `rtl/pnr/`).

## Running

The test command is `.ci/run`. It runs `make lint` (Verilator `-Wall` and slang on every build),
`make elab` (Yosys: no latch, loop, undriven or multiply driven net), `make test` (unit testbenches
and top-level tests from `dv/tests/cases/*.list`), `make coverage`, `make formal` (SymbiYosys
proofs and their Verilator runs) and `make mutants`, and ends with `N passed, N failed`. Tests
listed in `dv/known_issues.txt` run and report but do not fail it. `make synth`, `make pnr` and
`make gates` run outside CI.

`make test` builds the testbench once per build and runs every test of that build on that binary.
Build 0 is compiled with line, branch and cover point coverage, and each of its runs writes its own
data file. In CI, `make coverage REUSE=1` merges those files and adds only the report. Alone,
`make coverage` compiles and runs build 0 itself. The C++ of builds 0 to 3 is compiled at `-O1`.
Build 5, which runs one short test, and the 64-collar build are compiled at `-O0` (`CXX_OPT`,
`CXX_OPT_SHORT` for `SHORT_BUILDS`, `CXX_OPT_WIDE`). The unit benches are compiled
at `-O0` too, except the engine bench (`-O1`) and the Monte Carlo bench (Verilator's default),
whose simulations repay the longer compile, and the RAM bench, which keeps the default. The job pool starts the builds, then the unit
benches, then the tests, each longest first, so that it does not end on one long task.

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and builds only
the unit bench that the row names, at `-O0` and with `AMB_FAIL_FAST` defined, so the bench stops
with `$fatal` at its first error. Only the mutant runner defines it. `dv/mutants/benches.txt` cuts
a unit test to the benches that compile the mutated file, and the whole test runs when they do
not kill the mutant. A mutant whose unit test failed unmutated in `make test` of the same build
folder is reported NOBASE and fails the stage. A mutant counts as killed only when a simulation
log holds the bench's own failure report (a failed check, its cycle watchdog, an assertion); a
build error, a wall-clock time-out or a failure without such a report is not a kill. The mutants
of one test run one after the other in one folder, and Verilator's C++ files compile one by one
through ccache, so each mutant after the first compiles again only the files its line changes.

`make lint` runs Verilator twice per build, with its DFG optimization on and with `-fno-dfg`.
DFG folds some combinational paths before Verilator looks for loops, so a loop report that one run
hides still fails the other.

The runners share `dv/lib.sh` for the build folder, the compiler cache (ccache, in the build
folder, so a fresh build folder starts cold), the test list and the unit bench list. `TESTS`,
`TEST_BUILDS`, `UNITS` and `JOBS` select a subset, for example
`TESTS='^march_faults$' TEST_BUILDS=0 UNITS=none JOBS=2 dv/run_tests.sh`.

Needed on the machine: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with its
solvers, OpenOCD, GCC, Python 3 with NumPy. `.ci/run` runs `apt-get update` and installs the Debian
packages among them (and ccache) on every run, installs NumPy from PyPI when it is missing, and
passes with an empty `HOME`.

The two-core CI time was measured with
`taskset -c 0,1 env JOBS=2 HOME=$(mktemp -d) .ci/run` on a fresh clone, with a cold ccache, while
a layout run used four of the machine's other six cores. It took 80 min 32 s (9,076 CPU seconds),
past the 60 minutes asked of it (see `dv/known_issues.txt`), and ended `196 passed, 1 failed`. The
failure was the coverage check, on an exclusion whose line had moved with the RTL; with the line
corrected, `make coverage REUSE=1` on the same data passes. `make test` holds the run. The testbench
compiles took about 40% more CPU seconds in this run than in the one before on the same sources,
so part of the figure is the shared machine.

| Stage | Make target | Wall | CPU seconds |
|---|---|---|---|
| lint and elab, side by side | `make lint`, `make elab` | 4 min 20 s | 432 |
| testbench compiles, builds 0 (with coverage) to 5 | `make test` | | 1,684 |
| unit benches (11) | `make test` | | 1,778 |
| top-level runs (127) | `make test` | | 2,338 |
| test, whole stage | `make test` | 49 min 12 s | 5,872 |
| coverage report on the data of make test | `make coverage REUSE=1` | 12 s | 12 |
| formal proofs and their Verilator runs | `make formal` | 7 min 25 s | 498 |
| mutants | `make mutants` | 19 min 19 s | 2,258 |
| whole run | `.ci/run` | 80 min 32 s | 9,076 |

## Layout and sign-off

`make pnr` runs the stock OpenROAD flow on the layout build (build 5), unit by unit, because the
whole build is past the 40,000 cells a layout run here can take. The units are each collar with its
link and its macros (`amb_pnr_collar`, `PNR_UNITS=collar0 collar1 collar2`) and the hub
(`amb_pnr_hub`, `PNR_UNITS=hub`), all from one configuration (`syn/asap7/config.mk`, which picks the
top from `AMB_UNIT`) and one SDC (`syn/asap7/constraints.sdc`). Each unit goes through detailed
routing and the flow's final report with extraction, which also writes our sign-off sections
(`syn/asap7/signoff.tcl`). `syn/pnr.sh` then reads the flow's reports and fails on a missing
report or section, an unrouted net, a router DRC violation, negative setup or hold slack at the
slow (WC) or fast (BC) corner, or a port without both a minimum and a maximum delay. The clocks are
450 MHz on `clk` and 50 MHz on `tck`.

In the layout build the collars wrap the flow's ASAP7 macros. Collar 0 (256x32, two spare rows and
two spare columns) uses 32 data bits and 2 spare IOs of a fakeram7_256x34, with its spare rows in a
fakeram_32x46. Collar 1 (64x64, 1R1W, word repair) is a fakeregfile_64x64, and collar 2 (512x8,
word repair, read latency 2) a fakeram_512x8. The fakeram macros have no write mask, so these
collars write whole words and ignore byte enables.

`make gates` synthesizes `amb_pnr_top` and runs one top-level test (`march_faults`) on the netlist
in Verilator, with the cell functions that Yosys reads from the platform's Liberty, and the reset
from X in Icarus with the platform's Verilog cell models. Neither target runs in CI, and netlists,
logs and layouts stay in the build folder.

| Result | Figure | Measured by |
|---|---|---|
| Layout netlist, `amb_pnr_top` | 103,366 cells, 16,261 um2 after synthesis | `make gates` |
| Reset from X, Icarus | 6,196 checks of 16 control outputs, every one known from the first clock edge; read and write enables of all 8 macros known at 410 edges each | `make gates` |
| `march_faults` on the netlist, Verilator | passed, 49 checks, 6,346 cycles (the RTL takes 6,348 on the same seed); 8 min 41 s for both runs with the netlist already built | `make gates` |
| Collar 0 unit (SP, two spare rows and columns, fakeram7_256x34 and fakeram_32x46) | 26,970 cells, 4,244 um2 after synthesis; 32,134 nets, every one routed, 0 router DRC violations; setup +638.5 ps (WC) and +1,036 ps (BC), hold +49.6 ps (WC) and +19.6 ps (BC), no failing endpoint; 736 ports, each with a minimum and a maximum delay; 5,518 s | `make pnr` |
| Collar 1 unit (1R1W, word repair, fakeregfile_64x64) | 24,570 cells, 3,903 um2 after synthesis; 30,974 nets, every one routed, 0 router DRC violations; setup +621 ps (WC) and +1,085 ps (BC), hold +30 ps (WC) and +22 ps (BC), no failing endpoint; 736 ports, each with a minimum and a maximum delay; 3,026 s | `make pnr` |
| Collar 2 unit (SP, 512x8, read latency 2, word repair, fakeram_512x8) | 16,365 cells after synthesis; 19,755 nets, every one routed, 0 router DRC violations; setup +674 ps (WC) and +1,139 ps (BC), hold +37.5 ps (WC) and +23.5 ps (BC), no failing endpoint; 736 ports, each with a minimum and a maximum delay; 1,870 s | `make pnr` |
| Hub unit, with the FIFO's fakeregfile_64x64 macros | 47,828 cells, 7,350 um2 after synthesis; 58,346 nets, every one routed, 0 router DRC violations; setup +177.9 ps (WC) and +645.3 ps (BC), hold +50.3 ps (WC) and -15.8 ps (BC) at 177 FIFO macro write-data inputs, so sign-off fails (listed); 1,357 ports, each with a minimum and a maximum delay; 6,615 s | `make pnr` |

The layout runs used the sources before three later changes, none laid out again: the TAP drop
record fix in the hub, the word CAM lookups moved into `amb_word_cam` (the old and new
`amb_collar_port` were proved equivalent with eqy at the three layout-build shapes), and five more
records in each collar's local fail queue. Collars 1 and 2 were laid out before the per-source CAM
compare as well.

## Measured results

Figures below come from the named make target on an 8-core machine.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests (unit benches and top-level lists) | 138 passed, 0 failed (11 unit benches, 127 top-level runs) | all pass | `make test` |
| Whole CI run, two cores | 196 passed, 1 failed in 80 min 32 s (9,076 CPU seconds); the failure is the coverage check on an exclusion line moved by the RTL, corrected after the run and passing on the same data | within 60 minutes on two cores, all pass | `.ci/run` |
| Lint, Verilator `-Wall` (DFG on and off) and slang | builds 0 to 5 clean (build 5 run alone with `BUILDS=5`) | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net, builds 0 to 5 (build 5 run alone with `BUILDS=5`) | clean | `make elab` |
| Key-on length, default build | 40,991 cycles against the model's 40,990 (0.00%) | within 2% | `make test` (`march_keyon_throughput`) |
| Operation rate | one access per cycle inside every element, every collar | one per cycle | `make test` (`march_keyon_throughput`, `amb_engine_tb`) |
| Element turnaround | 0 idle cycles on every collar of the key-on; at most 4 after a width-15 LFSR element | at most 6 | `make test` (`march_keyon_throughput`, `amb_engine_tb`) |
| Repair rate, ESP and RM, per spare configuration | lowest 97.47% (ESP, 3 spare rows and 3 spare IOs); 98.50% and 98.59% at 4 and 4; 0 false claims over 36,000 maps | at least 97%, no false claim | `make test` (`tb_bira_mc`) |
| Functional wait under online test, 90% traffic, highest rate | 2 cycles worst on every collar; no read wrong, every word as found | at most 2, no corruption | `make test` (`online_intrusion`, `tb_amb_online`) |
| Power-up repair load, default build, every spare in use | 841 cycles (701-bit chain, 81 records, fuse read latency 4) | at most 4,096 | `make test` (`fuse_load_applied`, `tb_amb_repair`) |
| Power-up repair load, 64 collars (build 4), every spare in use | 483 cycles (243-bit chain, 37 records); the 4,096-cycle limit is the default build's | measured only | `make test` (`fuse_load_applied`, build 4) |
| Blank fuse array | ready 16 cycles after `rst_n` rises | within 16 cycles of the core leaving reset | `make test` (`fuse_blank_load`) |
| Formal | FIFO: nothing lost, duplicated or altered, diagnostic never drops (unbounded, two tasks bounded at 8 and 12); online port: wait of at most 2 cycles (unbounded), read and restore (unbounded on SP latency 1, depth 12 on SP latency 2 and 1R1W) | proved | `make formal` |
| Mutants (30 drawn over ten units) | 27 killed, 1 proved equivalent by eqy (m23, at the analysis module's default shape), 2 waived as equivalent by argument (m16, m28); 30 passed, 0 failed | every mutant killed, proved equivalent, or at most two waived | `make mutants` |
| Line and branch coverage, default build | 97.0% after exclusions (14,108 of 14,543 points), 250 of 250 cover bins hit, on the data of the two-core CI run with the corrected exclusion | 90% and every bin | `make coverage` |
| Setup slack at 450 MHz, slow corner, synthesized netlist | +130.7 ps on `clk`, +3,911 ps on `tck` (build 0, 577,543 cells, 82,106 um2) | no negative slack | `make synth BUILD=0` |
| Hold slack, fast corner, synthesized netlist | -1.06 ps at the failure FIFO's register-file write data (117 endpoints), ideal clocks and no hold buffering | no negative slack | `make synth BUILD=0` |

The repair-rate table in `doc/verification.rst` gives every configuration, the area and the
analysis time of each scheme. Synthesis figures are from the netlist before placement, with ideal
clocks, and from the sources before the deeper collar fail queues and the TAP drop record fix. The whole of build 4 was not synthesized (see `dv/known_issues.txt`, which lists every miss
and every check not run).

The flat netlist keeps no hierarchy on its gates, so `UNIT_STATS=1 make synth BUILD=0` maps the
same sources a second time with the hub, each collar and each link kept as modules. Ports sized for
the widest collar are not trimmed there, so its total (614,481 cells) is above the flat run's. The
table below comes from that mapping, on the sources before the word CAM compares were split per
source, a change of a few compares per word-repair collar.

| Unit | Collars | Cells | Area (um2) |
|---|---|---|---|
| Hub, with the four register-file macros of the FIFO | | 79,524 | 11,358 |
| SP with spare rows and columns (ESP or RM) | 0, 1, 2, 4, 5, 6, 8, 10 | 311,840 | 43,501 |
| 1R1W with spare rows and columns (ESP) | 3, 7 | 63,724 | 8,889 |
| Word repair (CAM) | 9, 11, 12, 13, 15 | 110,153 | 15,772 |
| SP without spares | 14 | 15,480 | 2,199 |
| Links | all 16 | 33,760 | 5,460 |
