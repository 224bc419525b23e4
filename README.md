# Algedi-MBIST

Algedi-MBIST is a memory built-in self-test and self-repair subsystem for up to 64 embedded SRAM
instances, written in SystemVerilog. Release 1.0 is the block without ECC, and this version adds
ECC-protected memories, in-field scrubbing of them, and a segmented access network behind the TAP
in place of its flat data registers. One hub carries the IEEE 1149.1 TAP, an APB4 slave with
an interrupt, the scheduler, the microcoded March sequencers, the failure FIFO, the repair chain
and fuse controller, and the online test controller. One collar per SRAM sits between the
functional logic and the macro. It runs the test at one access per cycle over its own address
range, analyses its fails, steers repaired accesses to spare rows, spare IOs and spare words, and
runs the transparent online test. A collar of an ECC shape also encodes functional writes,
decodes functional reads and keeps error records.

```
   TAP (tck)      APB4      irq   keyon_req/done/pass        fuse port
      |             |        ^          |                       |
  +---v-------------v--------+----------v-----------------------v------------+
  | amb_hub  tap -> network (SIBs: access, status, banks/collars) -> bridge   |
  |          bridge -> apb_regs/status -> scheduler -> march_seq xS           |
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

Release 1.0 has the following features, and ECC-protected memories, scrubbing and the access
network are added after them.

- TAP with IDCODE, BYPASS and NETWORK, an IEEE 1687-style network of segment insertion bits
  (SIBs) that replaces the release's flat REG_ACCESS and STATUS instructions. The root path has an
  access, a status and a collar SIB (3 bits closed). The access SIB hosts the register access data
  register (start bit with an 8-bit key beside it, polling, reject while an access is outstanding
  or on a wrong key), behind a four-phase TCK-to-core handshake, and the status SIB the status
  register. The collar SIB hosts one bank SIB per eight collars, each with a SIB and a 4-bit result
  register (COLLAR_STATUS) per collar, so one 85-bit scan reads every result of the default
  build. Each register latches its on-path flag at Capture-DR, and a TAP reset closes every SIB.
- TAP register access through resets. An access dropped by a reset of either domain is performed
  at most once, at a stated time, and the next capture reports it lost. The report survives resets
  that come one after the other. Resets of both domains together, or a TAP reset later in the scan
  that captured the result, lose the result without a report, and the specification tells the host
  what was performed in each case. `trst_n` must be low at power-up.
- APB4 slave with wait states, PSTRB and PSLVERR, shadowed configuration latched by each command,
  write-one-to-clear status and a level interrupt. The TAP and the APB share one register file.
- Scheduler with a shape table, eight groups, first-fit start under a toggle budget, per-group
  timeout that ignores diagnostic stalls, abort, and the key-on test (strap or command).
- March sequencer slots with a per-collar element index, so shallow collars never wait for deep
  ones. Built-in March C- (10N), March C+ (14N) and checkerboard, and a 64-entry loadable store.
- Operations: read-and-compare, write, inverse write, hammer read and write, pause.
- Address orders: binary, Gray, complement, LFSR (a primitive polynomial per width 6 to 17, four
  states per cycle) and walking, up or down, row-fast or column-fast, with or without spare rows.
- Backgrounds: solid, physical checkerboard, row and column stripes, 55/AA pairs, per-operation
  polarity.
- Collar with functional and test muxing, SP and 1R1W, read latency 1 or 2, byte enables, row
  scramble, pipelined compare up to 148 bits, one record per failing read operation, a local fail
  queue, and saturating fail counters per IO and per failing row.
- Failure FIFO of 64 records with a non-destructive head read from either master and explicit POP.
  Production mode drops and counts on overflow. Diagnostic mode stalls at an address boundary and
  resumes by rerunning the program at speed with capture suppressed up to the stop point.
- Redundancy analysis per collar: a fault table with stored IO vectors, must-repair during the
  test, ESP or RM allocation over spare rows and spare IOs, word repair through an 8-entry CAM, and
  a coverage check before any repair is claimed.
- Repair steering in the functional path (word CAM, spare row, per-bit IO shift), one serial repair
  chain through every collar, and a fuse image with records for used spares only and a CRC-32.
  Programming does a blank check, reads back every word written and writes the header last. The
  power-up load checks every record and releases the functional ports on every outcome.
- Online transparent test (read, inverse write, read and compare, restore per word) in idle or
  stolen cycles, with functional writes to the held word merged in order, per-pass signatures, and
  at most two cycles of functional wait.
- ECC-protected memories: a SECDED Hsiao code over lanes of 16, 32, 64 or 128 data bits per shape,
  chosen so that a fully inverted lane reads uncorrectable. Functional writes are encoded after
  acceptance (the lane is the write granule) and functional reads are decoded after the repair
  steering and flagged corrected or uncorrectable, one cycle later than without ECC. Every test mode
  works on all stored bits, so check-bit cells are tested and repaired like data bits, and the
  online test saves a corrected first read. Per ECC collar, error records and saturating counts for
  functional and online reads, read through a snapshot that a capture command takes and clears in
  one cycle, the ECC_UE and ECC_CE interrupts with a corrected-count threshold, a valid bit per
  collar in the hub, and a one-shot error injection of one or two stored bits.
- In-field scrubbing, the online engine's second mode (ONLINE_CTRL bit 24), on ECC collars only: a
  patrol of every word with one read through the decoder and a write-back of exactly the lanes it
  corrected, less any lane a functional write has written since the read (a whole-word collar
  writes a word back only with a corrected lane, no uncorrectable lane and no write since). No
  functional write is ever held off the macro, so a core reset during a scrub loses nothing. A
  demand queue of four addresses per collar takes functional reads that returned a corrected lane,
  without duplicates, alternating with the patrol. Uncorrectable scrub reads raise the online error
  interrupt, and the collar window counts write-backs, demand scrubs and drops. A pass takes
  `depth x (read_lat + 2 + rate)` cycles without traffic.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL and file lists (`rtl/amb.f` is the whole design) |
| `rtl/pkg/amb_pkg.sv` | configuration struct, builds, link and port types, register map |
| `rtl/pkg/amb_ecc_pkg.sv` | Hsiao parity-check columns, generated with `doc/ecc_matrix.rst` by `rtl/pkg/gen_ecc_pkg.py` |
| `rtl/pnr/` | layout build: the platform macros at each collar's macro ports, and the units laid out alone |
| `dv/` | testbench, reference model, unit testbenches, test lists (`dv/tests/cases/`) |
| `dv/mem/` | SRAM and fuse models, and our models of the platform macros |
| `dv/ra/` | exhaustive repair allocator and fault map generator (Python, NumPy) |
| `dv/formal/` | SymbiYosys proofs of the failure FIFO, the online port (transparent test and scrub), the ECC code and the access network, and their SVA twins |
| `dv/coverage/` | coverage build, exclusions with reasons, cover points |
| `dv/mutants/` | mutant table, draw and run scripts, eqy proofs of the equivalent mutants |
| `dv/gates/` | gate-level reset bench for Icarus |
| `doc/` | interface specification, architecture, design review, verification plan |
| `sw/amb_regs.h` | C register header |
| `syn/` | lint, elaboration, synthesis, layout and gate-level scripts, ASAP7 configuration and constraints |

The `BUILD` parameter of `amb_top` selects the build: 0 default (16 collars, five of them with
ECC), 1 minimum (one 64x8 collar), 2 maximum shape (65536x144, four spare rows and columns), 3
spare sweep, 4 64 collars, 5 layout (four collars on the ASAP7 platform macros, one with ECC, top
`amb_pnr_top`) and 6 ECC sweep (four ECC collars with lanes of 16, 64 and 128 bits).

## Running

The test command is `.ci/run`. It installs OpenOCD, make, g++ and ccache with apt-get, and NumPy
from PyPI when it is missing. A missing Verilator, slang, Yosys, SymbiYosys, eqy, OpenOCD, make,
g++ or Python 3 fails the run. From an empty build folder (`build/ci`), it runs two lanes side by
side:

- `make lint`, `make elab` and `make formal`, one job at a time
- `make test`, then `make coverage REUSE=1` on the data of `make test`, then `make mutants`

Each stage ends with `N passed, N failed` (lint and elab count as one check each), and the run ends
with the sum. A stage that prints no count, or exits with an error and counts no failure, fails the
run. Tests listed in `dv/known_issues.txt` run and report KNOWN without failing it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` with DFG on and off, and slang, on builds 0 to 6 |
| `make elab` | Yosys on builds 0 to 6: no latch, combinational loop, undriven or multiply driven net; on the hub of builds 0 and 5, the TCK domain's copy of the core reset drives only reset pins and the data input of one flop, and `trst_n` only reset pins |
| `make test` | one testbench binary per build, the untagged lines of `dv/tests/cases/*.list`, the unit benches of `dv/unit/` |
| `make coverage` | line, branch and cover point coverage of build 0's RTL against 90% and every bin |
| `make formal` | SymbiYosys proofs and their SVA twins in Verilator, `FORMAL_JOBS` (else `JOBS`) at a time, longest first |
| `make mutants` | each row of `dv/mutants/mutants.tsv` on a copy of the tree, against its test |
| `make regress` | outside CI: the `regress` lines of the test lists and the regress configurations of the unit benches |
| `make synth` | outside CI: synthesis and timing of one build (`BUILD`), or of its hub or one collar alone (`SYNTH_UNIT=hub`, `SYNTH_UNIT=collar2`), with the ECC decoder path of the collars with ECC |
| `make pnr` | outside CI: layout of build 5, unit by unit |
| `make gates` | outside CI: one top-level test and the reset from X on the build 5 netlist |

`make test` runs builds, unit benches and tests `JOBS` at a time, longest first, each compiled with
one make job. Build 0 is
compiled with coverage of the RTL only (`dv/coverage/rtl_only.vlt`), and `make coverage REUSE=1`
merges the data of its runs. Alone, `make coverage` compiles and runs build 0 itself.

`make regress` repeats cases on builds 0, 2 and 4, and runs `tb_access` on builds 1 and 4, the
repair bench on builds 3 and 4 and scheduler configuration 98, in `BUILD_DIR/regress`. Every test still runs in
CI on at least one build. `doc/verification.rst` (Regression outside CI) gives the reasons.

`make mutants` builds the bench that a row names exactly as `make test` does (unoptimised, file by
file, from the tree root on relative paths, with `AMB_FAIL_FAST`, on which a bench stops at its
first error), so that the files a mutated line leaves unchanged come from `make test`'s compiler
cache. A mutant counts as killed only when a simulation log holds the
bench's own failure report, never on a build error or a time-out. A survivor with a proof in
`dv/mutants/eqy/` is proved equivalent to the unmutated tree by eqy. Up to two may be waived in
`dv/mutants/waivers.txt` (m16 and m28 are). A row with a proof or a waiver runs only the setting
that `dv/mutants/benches.txt` gives it, or its whole test when it has none.

`TESTS`, `TEST_BUILDS`, `UNITS` and `JOBS` select a subset, for example
`TESTS='^march_faults$' TEST_BUILDS=0 UNITS=none JOBS=2 dv/run_tests.sh`.

Needed on the machine: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with its
solvers, eqy, OpenOCD, GCC, ccache and Python 3 with NumPy. `make synth`, `make pnr` and
`make gates` also need the OpenROAD flow with its ASAP7 platform (`FLOW_HOME`) and Icarus Verilog.

## Layout and sign-off

`make pnr` lays out build 5 unit by unit with the stock OpenROAD flow, because the whole build is
past 40,000 cells. The units are each collar with its link and macros (`amb_pnr_collar`,
`PNR_UNITS=collar0 collar1 collar2 collar3`) and the hub (`amb_pnr_hub`, `PNR_UNITS=hub`), from one
configuration (`syn/asap7/config.mk`) and one SDC (`syn/asap7/constraints.sdc`), at 450 MHz on
`clk` and 50 MHz on `tck`. After detailed routing and the final report with extraction,
`syn/pnr.sh` fails on a missing report, an unrouted net, a router DRC violation, negative setup or
hold slack at the slow (WC) or fast (BC) corner, or a port without both a minimum and a maximum
delay.

Laid out alone, a collar unit's `hub_cmd`, `hub_rsp` and `hub_fail` ports (with `hub_fail_valid`
and `hub_fail_ready`) are the internal link of `amb_pnr_top`. With `hub_cmd` all zero except mode
0 (functional) and `func_en` 1, the unit serves its functional port as it does in `amb_pnr_top`.

The flow repairs hold to a 30 ps margin (`HOLD_SLACK_MARGIN`). Repaired to zero on estimated
parasitics, the hub's register-file write-data pins (50 ps library hold, late clock pins on a long
macro clock net) stayed within a picosecond of zero and went negative after extraction. With the
margin they signed off at +6.9 ps at BC on the release sources and +15.7 ps on the scrubbing
sources. One layout with the access network failed hold there by 137.8 ps at BC after extraction,
the layout before the STATUS change at the start of a run signed off with hold +8.1 ps at BC, and
the layout of the present hub with +3.5 ps at BC and +64.7 ps at WC.

In build 5 the collars wrap the flow's ASAP7 macros. Collar 0 (256x32, two spare rows and columns)
uses 34-bit fakeram7_256x34 words for its 32 data bits and 2 spare IOs, and a fakeram_32x46 for
its spare rows. Collar 1 (64x64, 1R1W, word repair) is a fakeregfile_64x64, and collar 2 (512x8,
word repair, read latency 2) a fakeram_512x8. Collar 3 (64x22, one 16-bit ECC lane) is a
fakeram_64x22, whose 22-bit word is one codeword. The fakeram macros have no write mask, so these
collars write whole words.

`make synth` times the netlist before placement with ideal clocks. `UNIT_STATS=1` maps the design
a second time with the hub, each collar and each link kept as modules. Ports sized for the widest
collar are not trimmed there, so its total is above the flat run's. `make gates` runs
`march_faults` on the `amb_pnr_top` netlist in Verilator, with cell functions read from the
platform's Liberty, and the reset from X in Icarus with the platform's Verilog cell models.

## Measured results

Figures come from the named make target on an 8-core machine.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests (unit benches and top-level lists) | 207 passed, 0 failed in the two-core CI run beside the hub layout (14 unit benches and 193 top-level runs, the network's 14 runs on builds 0, 1 and 4 among them) | all pass | `make test` |
| Whole CI run, two cores | 78 min 41 s (4,721 s, 9,227 CPU seconds), 332 passed and 0 failed, with the other cores of the machine idle, on the sources before the STATUS change at the start of a run. On the present sources it was measured only beside a layout run (2 h 6 min 12 s, see below). The run before, on the access network's sources, took 63 min 47 s (7,454 CPU seconds), and before its cuts 79 min 46 s (9,400 CPU seconds). Release 1.0 took 102 min 41 s (11,337 CPU seconds), the ECC landing 107 min 8 s (12,493), the ECC closure 55 min 54 s (6,621) and scrubbing 75 min 34 s (8,761) | within 60 minutes on two cores, all pass | `.ci/run` |
| Runs outside CI | With the access network: 24 passed, 0 failed (21 list lines on builds 0, 2 and 4, `net_scan_time` on build 4 and `tap_reset_started` and `tap_reset_kept` on build 0 among them, the access bench on builds 1 and 4 with both groups of cases, the repair bench on builds 3 and 4, scheduler configuration 98), 13 min 30 s and 2,410 CPU seconds at `JOBS=4`. Before the network: 23 passed, 0 failed in 18 min 39 s | all pass | `make regress` |
| Lint, Verilator `-Wall` (DFG on and off) and slang | builds 0 to 6 clean | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net, builds 0 to 6 | clean | `make elab` |
| Key-on length, default build | 40,992 cycles against the model's 40,991 (0.00%), with ECC on five collars. The model's figure counts the start and end cycles, which KEYON_CYCLES does not, so on like terms it is 40,989 (0.01%) | within 2% | `make test` (`march_keyon_throughput`) |
| Operation rate | one access per cycle inside every element, every collar | one per cycle | `make test` (`march_keyon_throughput`, `amb_engine_tb`) |
| Element turnaround | 0 idle cycles on every collar of the key-on, at most 4 after a width-15 LFSR element | at most 6 | `make test` (`march_keyon_throughput`, `amb_engine_tb`) |
| Repair rate, ESP and RM, per spare configuration | lowest 97.47% (ESP, 3 spare rows and 3 spare IOs), 98.50% and 98.59% at 4 and 4, 0 false claims over 36,000 maps | at least 97%, no false claim | `make test` (`tb_bira_mc`) |
| Functional wait under online test, 90% traffic, highest rate | 2 cycles worst on every collar of builds 0 and 6 (ECC collars included), no read wrong, every word as found | at most 2, no corruption | `make test` (`online_intrusion`, `tb_amb_online`) |
| Functional wait while scrubbing, 90% traffic, rate 0 | 1 cycle worst on every ECC collar of builds 0 and 6, no read wrong, every correctable soft error gone after a pass, uncorrectable words bit-exact | at most 2, no corruption | `make test` (`scrub_patrol`) |
| Scrub pass time at rate 0, no traffic, default build | 16,384, 16,384, 6,144, 4,096 and 3,072 cycles on collars 0, 1, 4, 6 and 7, equal to the specification's `depth x (read_lat + 2 + rate)`, with and without write-backs (at rate 1: 20,480, 20,480, 8,192, 5,120 and 4,096) | the specification's figure | `make test` (`scrub_pass_time`) |
| Scrub pass with a stuck cell read every other cycle | 8,192 cycles on collar 7 of build 0 against a bound of 10,240 (twice the pass time plus one cycle per functional read) | within that bound | `make test` (`scrub_stuck_loop`) |
| Power-up repair load, default build, every spare in use | 841 cycles (701-bit chain, 81 records, fuse read latency 4) | at most 4,096 | `make test` (`fuse_load_applied`, `tb_amb_repair`) |
| Power-up repair load, 64 collars (build 4), every spare in use | 483 cycles (243-bit chain, 37 records) | measured only | `make test` (`fuse_load_applied`, build 4) |
| Blank fuse array | ready 16 cycles after `rst_n` rises | within 16 cycles of the core leaving reset | `make test` (`fuse_blank_load`) |
| Formal | FIFO: nothing lost, duplicated or altered, diagnostic never drops (unbounded, two tasks bounded at 8 and 12). Online port: wait of at most 2 cycles (unbounded), read and restore (unbounded on SP latency 1, depth 12 on SP latency 2 and 1R1W, depth 10 on the ECC shapes, SP and 1R1W). ECC code per lane width (16, 32, 64, 128): codeword and flags proofs (depth 1, combinational, prove mode) and a cover task. Scrub mode of the online port (two 16-bit lanes, SP latency 1 and 2, 1R1W, whole-word): only corrected lanes not written since the read are written back, no functional write diverted, the wait bound (unbounded), and the data after a scrub (depth 10, each lane's data all zeros or all ones), with cover tasks. Access network, two collars in one bank, through the design's TAP controller: a bit shifted in at TDI leaves at TDO after exactly as many shifts as the active path is long, at the network's end and at the TDO pin, no capture or update off the path, the configuration changing only at Update-DR under NETWORK or at a TAP reset, no start without the key or off the path, the payload where it stands (all unbounded), and a cover task at depth 90. 71 passed, 0 failed, with the SVA twins | proved | `make formal` |
| Mutants (58 rows: the 30 of release 1.0, 10 drawn over the ECC lines, 10 over the scrubbing lines and 8 over the access network's lines, half in control) | 50 killed, 6 proved equivalent by eqy (m23, m34, m40, m42, m44, m49), 2 waived (m16, m28), in the two-core CI run | every mutant killed, proved equivalent, or at most two waived | `make mutants` |
| Line and branch coverage of the RTL, default build | 96.4% after exclusions (15,305 of 15,883 points, line 5,973 of 6,079, branch 9,332 of 9,804), 357 of 357 cover bins hit, on the data of the two-core CI run beside the hub layout | 90% and every bin | `make coverage` |
| Synthesis and timing, default build, before ECC and the access network | 616,635 cells, 87,412 um2. Setup at WC +180.94 ps on `clk` and +3,910.89 ps on `tck`. Hold at BC before placement, reported only: -1.34 ps on `clk` at the failure FIFO's register-file write-data inputs (ideal clocks, no hold buffers), +30.83 ps on `tck` | no negative slack at 450 MHz | `make synth BUILD=0` |
| Synthesis and timing, default build with ECC, before scrubbing and the access network | 627,873 cells, 89,277 um2. Setup at WC +181.83 ps on `clk` (the collars' functional request to macro request, between the 30% input and output budgets) and +3,910.89 ps on `tck`. ECC decoder path of collar 0 +653.7 ps (64 register bits). Hold at BC before placement, reported only: -1.06 ps on `clk`, +30.83 ps on `tck` | no negative slack at 450 MHz | `make synth BUILD=0` |
| Synthesis and timing, default build with ECC, scrubbing and the access network | 635,472 cells, 90,327 um2. Setup at WC +190.16 ps on `clk` (a collar's functional request to its macro request, between the 30% input and output budgets) and +3,910.89 ps on `tck`. ECC decoder path of collar 0 +729.9 ps (64 register bits). 105,739 registers on `clk` and 701 on `tck`. Hold at BC before placement, reported only: -1.06 ps on `clk` at the failure FIFO's register-file write-data inputs, +30.83 ps on `tck`. 30 min 26 s at `JOBS=2`, 5.3 GB at most | no negative slack at 450 MHz | `make synth BUILD=0` |
| ECC decoder path, 64-bit lane (collar 0 of the default build, synthesized alone) | +731.2 ps at WC, from the macro's read data through the steering, the held-word select and the decoder to the decoded read-data register (64 register bits). The collar alone: 66,079 cells, 9,260 um2, setup +178.67 ps (the functional request's combinational path to the macro request, between the 30% input and output budgets) | no negative slack at 450 MHz | `make synth BUILD=0 SYNTH_UNIT=collar0` |
| ECC decoder path, 128-bit lane (collar 2 of the ECC sweep build, synthesized alone) | +676.6 ps at WC on the same path (128 register bits). The collar alone: 66,996 cells, 9,522 um2, setup +255.94 ps, its worst path from the byte enables to the spare-row macro's write mask. Before each write-mask bit took its own byte enable, one lane enable drove all 274 mask bits of both macro requests and setup failed by -62.91 ps | no negative slack at 450 MHz | `make synth BUILD=6 SYNTH_UNIT=collar2` |
| ECC collar with scrubbing (collar 0 of the default build, synthesized alone) | 66,977 cells, 9,397 um2 (66,079 and 9,260 before scrubbing). Setup at WC +194.09 ps (the functional request's path to the macro request, between the 30% input and output budgets), endpoints in the port (with the online engine and amb_scrub) +366.14 ps, ECC decoder path +718.0 ps | no negative slack at 450 MHz | `make synth BUILD=0 SYNTH_UNIT=collar0` |
| Hub of the default build alone, with the access network | 81,411 cells, 11,655 um2. Setup at WC +646.00 ps on `clk` and +3,910.89 ps on `tck`. 705 registers on `tck`, 10,263 on `clk`. Hold at BC before placement, reported only: -1.34 ps on `clk` at the failure FIFO's register-file write-data inputs, +30.83 ps on `tck` | no negative slack at 450 MHz and 50 MHz | `make synth BUILD=0 SYNTH_UNIT=hub` |
| Hub of the 64-collar build alone, with the access network | 172,548 cells, 23,180 um2 (164,005 and 21,975 before the network). Setup at WC +357.18 ps on `clk` (the sequencer slot, +432.40 ps before) and +3,910.89 ps on `tck`. 1,827 registers on `tck`, 19,659 on `clk`. Hold at BC before placement, reported only: -1.17 ps on `clk` at the same FIFO inputs, +30.83 ps on `tck` | no negative slack at 450 MHz and 50 MHz | `make synth BUILD=4 SYNTH_UNIT=hub` |

The repair-rate table in `doc/verification.rst` gives every spare configuration, and the area and
analysis time of each scheme.

Time of each stage of the two-core CI run (`TIME` lines of `.ci/run`, and the runner's own
`times.txt` for the parts of `make test`):

| Stage | Make target | Wall | CPU seconds |
|---|---|---|---|
| lint, then elab, then formal, in one lane | `make lint`, `make elab`, `make formal` | 5 min 44 s, 3 min 21 s, 18 min 50 s | 207, 134, 773 |
| testbench compiles, builds 0 (with coverage) to 6 | `make test` | | 1,438 |
| unit benches (14) | `make test` | | 1,620 (the access bench 386, the online bench 289) |
| top-level runs (186) | `make test` | | 2,107 |
| test, whole stage | `make test` | 53 min 12 s | 5,262 |
| coverage report on the data of make test | `make coverage REUSE=1` | 13 s | 12 |
| mutants (58 rows) | `make mutants` | 25 min 12 s | 2,835 |
| whole run | `.ci/run` | 78 min 41 s | 9,227 |

The run was `taskset -c 0,1 env JOBS=2 HOME=$(mktemp -d) .ci/run` on a fresh clone with a cold
compiler cache, with the other six cores of the machine idle, on the sources before the STATUS
change at the start of a run. Against the
run of 63 min 47 s, the new top-level tests (the end of a run, a scrub start with a demand word,
the steal wait) take about 60 CPU seconds and `make elab` checks the hub's reset crossings on two
builds, while benches and tests that did not change took more CPU seconds than in that run (the
access bench 386 against 309, the online bench 289 against 247, the testbench compiles 1,438
against 1,252), so most of the difference is not in the added work.

On the present sources the run was measured only with the hub's layout running on the other six
cores: 2 h 6 min 12 s (7,572 s, 14,826 CPU seconds), 338 passed and 1 failed. The failure was a
coverage exclusion left on a moved line, and `make coverage REUSE=1` on the same data passes with
the exclusion moved (the commit after the one the run took). Every stage took about 1.6 times the
CPU seconds of the table above, the unchanged ones too (lint 322, formal 1,324, the testbench
compiles 2,564, mutants 4,356), so that figure measures the machine's load rather than the project.
The top-level tests added since (STATUS at the start of a run, across a strap start and around a
TAP command) took 52 CPU seconds in it.

Cells and area per unit of the default build (`UNIT_STATS=1 make synth BUILD=0`), from a run before the
access network:

| Unit | Collars | Cells | Area (um2) |
|---|---|---|---|
| Hub, with the four register-file macros of the FIFO | | 78,783 | 11,291 |
| SP with spare rows and columns (ESP or RM) | 0, 1, 2, 4, 5, 6, 8, 10 | 331,626 | 46,278 |
| 1R1W with spare rows and columns (ESP) | 3, 7 | 68,442 | 9,548 |
| Word repair (CAM) | 9, 11, 12, 13, 15 | 122,067 | 17,384 |
| SP without spares | 14 | 17,300 | 2,442 |
| Links | all 16 | 33,760 | 5,460 |
| Whole design, units kept | | 651,978 | 92,403 |

Layout and gate level, build 5 (target: every net routed, no router DRC violation, no negative
setup or hold slack at WC and BC, a minimum and a maximum delay on every port, one top-level test
passing on the netlist, and every control output known after reset from X):

| Result | Figure | Measured by |
|---|---|---|
| Collar 0 (SP, two spare rows and columns, fakeram7_256x34 and fakeram_32x46), with scrubbing sources (no ECC, scrub signals tied off) | 28,874 cells and 4,515 um2 after synthesis. 34,960 nets, every one routed, 0 router DRC violations. Setup +464.9 ps (WC) and +1,030.5 ps (BC), hold +61.6 ps (WC) and +26.5 ps (BC). 781 ports, each with a minimum and a maximum delay. 3,673 s at 3 cores, with 10.8 GB at most. The first attempt on these sources was stopped by the machine's out-of-memory killer in detailed routing after about 3,600 s, while other builds ran beside it | `make pnr PNR_UNITS=collar0` |
| Collar 1 (1R1W, word repair, fakeregfile_64x64), with scrubbing sources (no ECC) | 27,549 cells and 4,279 um2 after synthesis. 35,015 nets, every one routed, 0 router DRC violations. Setup +507.5 ps (WC) and +1,032.5 ps (BC), hold +64.1 ps (WC) and +28.4 ps (BC). 781 ports, each with a minimum and a maximum delay. 3,695 s at 3 cores, with 10.7 GB at most | `make pnr PNR_UNITS=collar1` |
| Collar 2 (SP, 512x8, read latency 2, word repair, fakeram_512x8), with scrubbing sources | 17,527 cells and 2,688 um2 after synthesis. 21,476 nets, every one routed, 0 router DRC violations. Setup +816.3 ps (WC) and +1,215.6 ps (BC), hold +63.5 ps (WC) and +28.5 ps (BC). 781 ports, each with a minimum and a maximum delay. 2,514 s at 3 cores, with 7.1 GB at most | `make pnr PNR_UNITS=collar2` |
| Collar 3 (SP, 64x22, one 16-bit ECC lane, fakeram_64x22), present sources | 17,783 cells and 2,679 um2 after synthesis. 22,682 nets, every one routed, 0 router DRC violations. Setup +794.4 ps (WC) and +1,233.5 ps (BC), hold +60.8 ps (WC) and +27.2 ps (BC). 781 ports, each with a minimum and a maximum delay. 3,072 s at 3 cores beside the hub's layout, with 7.1 GB at most | `make pnr PNR_UNITS=collar3` |
| Hub, with the FIFO's fakeregfile_64x64 macros, present sources | 49,111 cells and 7,504 um2 after synthesis. 62,775 nets, every one routed, 0 router DRC violations. Setup +216.6 ps (WC) and +633.4 ps (BC), hold +64.7 ps (WC) and +3.5 ps (BC), no failing endpoint. 1,921 ports, each with a minimum and a maximum delay. 12,741 s at 4 cores beside the CI run and `make gates`, with 18.8 GB at most in detailed routing, which took 2 h 44 min and stayed at 36 to 38 violations for several iterations before it reached 0. An earlier layout of the same sources at 5 threads was stopped in detailed routing at 36 violations after 2 h 16 min there | `make pnr PNR_UNITS=hub` |
| Layout netlist, `amb_pnr_top`, present sources | 136,791 cells, 21,136 um2 after synthesis | `make gates` |
| Reset from X, Icarus, present sources | 7,426 checks on 19 outputs (`tdo_en`, `pready`, `pslverr`, `irq`, `fuse_req_valid`, `keyon_done`, `keyon_pass`, and `rd_ready`, `wr_ready` and `rd_valid` of each of the four collars), every one known from the first clock edge, and the read and write enables of all 9 macros (the four collars' five and the FIFO's four) known at 410 edges each | `make gates` |
| `march_faults` on the netlist, Verilator, present sources | passed, 65 checks, 6,328 cycles. The whole of `make gates` at `JOBS=2` beside a layout run took 19 min 6 s and 1,006 CPU seconds with the netlist testbench's compile stopped for memory, and 2 min 6 s and 123 CPU seconds to finish on the second call | `make gates` |

## Known issues

`dv/known_issues.txt` lists every failing test, missed or unmeasured target, check not run and
weakness of the design, with its reason. No test fails. In short:

- `make pnr` passes on the hub and collar 3 from the present sources. Collars 0 to 2 were laid
  out on the scrubbing sources, and the collar RTL changed since then only in scrub logic that
  their shapes without ECC tie off. The hub's hold slack at BC is +3.5 ps at the present layout, after
  one layout with the access network that failed hold at the FIFO's register-file macros.
- On an ECC collar a two-bit misread in the online test's first read is written back, as the
  specification states, and the ECC online read and restore proofs are bounded at depth 10.
- The scrub data proofs are bounded at depth 10 with each lane's data all zeros or all ones, and
  the whole-word scrub cover bins are excluded on the default build. m16 is waived, because eqy
  cannot prove it without grouping nets.
- The whole 64-collar build has not been synthesized.
- The two-core CI run took 78 min 41 s on the sources before the STATUS change at the start of a
  run, against an aim of 60 (63 min 47 s on the run before). On the present sources it was measured
  only beside a layout run.
- On builds 2 and 4 the repair tests run the checkerboard instead of March C-, and the online tests
  see part of a pass. Build 1 runs no top-level repair or online test. No functional, online or
  repair test runs on a whole-word collar of the layout build.
- Fuse programming that stops with error 3 at 1,022 records is never run, and a core reset during
  programming is tested only before the header. A fuse array that answered across a core reset
  (which the specification forbids) would leave the power-up load waiting.
- System rules of the specification: `trst_n` low at power-up, `rst_n` low for at least one TCK
  period (after a shorter core reset a TAP capture can mix a performed and a lost answer), the
  online test stopped before a
  core reset that must keep memory contents (a reset in a hold window can leave that word
  inverted), and a host that never polls REG_ACCESS across its own TAP reset or resets of both
  domains (it has no busy bit).
- Checks that no test reaches: a TAP start while the core finishes a dropped handshake, the lost
  bit after a core reset once the core took the access, resets exactly at a bounding TCK edge, the
  LFSR queue of the RTL on every depth, and a TAP reset cover bin through `trst_n`.
- Two features are not built: the shared-bus collar for clusters of small memories, and 2R2W
  macros, which come after it.
