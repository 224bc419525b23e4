Architecture
============

Algedi-MBIST is one hub and one collar per SRAM. The hub holds everything that is shared: the TAP
and APB access, the register file, the scheduler with its March sequencer slots and program store,
the failure FIFO, the repair and fuse controller and the online test controller. The collar holds
everything that depends on the memory's shape: the test engine with its address and data
generators, the functional and test mux, the comparator, failure capture, redundancy analysis, the
repair register with its steering and word CAM, the transparent test engine with its save
register and, on a collar with ECC, the encoder, the decoder and the error records. The hub sends a
collar one element descriptor per March element, never an address or a data word, so each collar
runs one access per cycle over its own address range and the hub's wiring does not grow with the
data width.

Block diagram
-------------

::

        tck tms tdi tdo/tdo_en     APB4 slave        irq      fuse port   keyon_req/done/pass
             |                        |               ^           |              |
   +---------v------------------------v---------------+-----------v--------------v----------+
   | amb_hub                                                                                 |
   |   amb_tap --> amb_tap_network (SIBs, TDRs, collar results) <-- COLLAR_STATUS            |
   |   (tck domain)      | REG_ACCESS capture, start, key error, payload                     |
   |                     v                                                                   |
   |   amb_tap_bridge --------------+                                                        |
   |   four-phase                   +--> amb_apb_regs + amb_status --> irq, status           |
   |                                |      | run_cfg, commands, program store port          |
   |                                |      v                                                 |
   |                                |   amb_scheduler --- amb_prog_store (built-in + 64)    |
   |                                |      | first fit, budget, timeout, key-on              |
   |                                |      +-- amb_march_seq x slots (element index/collar)  |
   |   amb_repair_ctrl + amb_fuse_ctrl (chain, image, CRC) <--> fuse port                    |
   |   amb_online (mask, rate, pass and error roll-up)                                       |
   |   amb_fail_fifo <-- round-robin tree <----------------+------------------+              |
   +-----------^------------------------------------------|------------------|--------------+
               | fail records (valid/ready)               | amb_cmd_t        ^ amb_rsp_t
               |          amb_link: LINK_STAGES registers and skid buffers on every path
   +-----------|------------------------------------------v------------------|--------------+
   | amb_collar (one per SRAM instance)                                                      |
   |   amb_collar_engine --> amb_addr_gen --> amb_addr_scramble --+                          |
   |         |                amb_data_gen                         v                         |
   |         |                         func_req ----------> amb_collar_port ----> mem_req    |
   |         |                                              (mux, steering)  ----> spare_req |
   |         +--> amb_fail_capture <-- amb_compare <-- read data <------------- mem_rsp      |
   |               (local queue)     |                                func_rsp <--           |
   |                                 +--> amb_bira --> amb_repair_reg --> steering, word CAM  |
   |                                      (fault table,  (chain segment,   amb_transparent   |
   |                                       allocation)    active state)    (online engine)   |
   |   ECC collars: amb_collar_ecc in the port (amb_ecc_enc after write acceptance,          |
   |   amb_ecc_dec and its register in front of func_rsp), and amb_ecc_report (records,      |
   |   capture and the injection arm)                                                        |
   +-----------------------------------------------------------------------------------------+

Clocks and resets
-----------------

Everything runs on the 450 MHz ``clk`` except the TAP controller, the access network and the TCK
side of the bridge, which run on the 50 MHz ``tck``. The crossings are the four-phase request and
acknowledge of the TAP register access, the STATUS snapshot and the collar results, all through the
``amb_sync`` wrapper. The payload and the answer of the register access cross beside the handshake,
which holds them steady while the other side takes them. Each domain has its own active-low
asynchronous reset. Core flops use ``amb_rst_sync``, so assertion is immediate and release is
synchronized, and the TCK side of the bridge sees the core reset through its own
``amb_rst_sync``. The TAP controller is the exception and resets straight from ``trst_n``, because
it must follow TMS from the first TCK edge after the release. That release is a recovery-timing
exception in the constraints.

Partition
---------

========================  =======  ========================================================================================================================
Unit                      Sits in  Modules
========================  =======  ========================================================================================================================
Access and registers      hub      amb_tap, amb_tap_network, amb_sib, amb_tap_bridge, amb_apb_regs, amb_apb_access, amb_apb_command, amb_apb_read, amb_apb_pkg, amb_status
Scheduler and sequencers  hub      amb_scheduler, amb_sched_groups, amb_sched_start, amb_march_seq, amb_prog_store
Failure FIFO              hub      amb_fail_fifo
Repair and fuses          hub      amb_repair_ctrl, amb_fuse_load, amb_fuse_program, amb_fuse_ctrl, amb_crc32
Online test control       hub      amb_online
Test engine               collar   amb_collar_engine, amb_addr_gen, amb_data_gen
Collar datapath           collar   amb_collar, amb_collar_port, amb_collar_ecc, amb_addr_scramble, amb_repair_steer, amb_word_cam, amb_ecc_enc, amb_ecc_dec
Compare and capture       collar   amb_compare, amb_fail_capture, amb_fail_count
Redundancy analysis       collar   amb_bira, amb_bira_rowcol, amb_bira_table, amb_bira_alloc, amb_bira_check
Repair register           collar   amb_repair_reg
Online test engine        collar   amb_transparent, amb_scrub
Link and wrappers         common   amb_link, amb_skid, amb_sync, amb_rst_sync, amb_ram_1r1w
========================  =======  ========================================================================================================================

The configuration package defines one ``amb_cfg_t`` per build, and every unit takes the whole struct
or its own shape from it. Functional and macro port structs and the link structs are type
parameters. Storage above 4,096 bits goes through ``amb_ram_1r1w``: the failure FIFO (64 records
of 195 bits) and the fault tables of the larger collars. The program store is 64 entries of 64 bits in flops.

Access network
--------------

The access network replaces the flat REG_ACCESS and STATUS registers of the TAP. It sits in the hub,
in the TCK domain, in ``amb_tap_network``, which generates its SIBs (``amb_sib``), the REG_ACCESS and
STATUS TDRs and one result TDR per collar from the configuration. The collars get no TCK and stay
single-clock, because COLLAR_STATUS already lives in the hub. Its bits come into the network
straight from core flops, and each collar's four bits pass a two-stage ``amb_sync`` and the same
two-sample agreement as the STATUS word.

Each SIB's input multiplexer feeds its own shift flop, and the SIB's bit sits on the TDO side of its
segment, so every hop of the path is flop, multiplexer, flop, whatever is open. At Capture-DR every
SIB and TDR captures when the SIBs above it are open, and latches the same condition as its own
on-path flag. From then on that flag, never a SIB's update flop, gates its shift and its update, and
for REG_ACCESS the start, the key check and the payload. These are therefore fixed for the whole
scan, also in a scan that closes the access SIB. A result TDR has no update but still keeps its own
flag, because its collar SIB's flag is set whenever that SIB is on the path, open or closed.

What changed around it:

* ``amb_tap`` keeps the controller, the IR and IDCODE and BYPASS. It decodes NETWORK and drives the
  network's capture, shift and update strobes in those states, and its falling-edge TDO flop takes
  the collar SIB's shift flop. The shared 50-bit data shift register and the REG_ACCESS and STATUS
  decodes are gone.
* ``amb_tap_bridge`` takes the capture of REG_ACCESS, gated by the access SIB at Capture-DR, and the
  start and the key error, gated by the REG_ACCESS flag, from the network, and the payload from the
  new field positions. A key error sets the
  rejected flag as a start during an outstanding access does. The handshake, the owed record, the
  lost report and the STATUS synchronizer are unchanged.
* ``amb_hub`` wires every collar's COLLAR_STATUS bits 3:0 to the network.

Links
-----

Each collar has its own point-to-point command and response links, ``LINK_STAGES`` register stages
each (1 by default, 2 in the maximum-shape build). The command link carries the mode, start and
abort, the run parameters, element descriptors with a credit, collar register reads, and the ECC
capture and injection pulses with the corrected-error threshold. The response link carries element
taken, done, fail, stalled and rerun, the register read answer, and the ECC pulses for an
uncorrectable read and a threshold reached with the level of the functional record's valid bit.
Fail records travel on their own valid and ready path with a two-entry skid buffer per stage, so no
stage has a combinational ready path and nothing is lost when the FIFO pushes back.

The sequencer slot keeps an element index per collar. A collar holds its current and its next
descriptor. As soon as the next-descriptor register frees, the slot sends the following element, and
one program store fetch serves every collar of the group that needs the same element in that cycle.
Collars of one group therefore run back to back at their own pace, and the group only joins at the
end.

Collar pipeline
---------------

The engine expands an element into one access per cycle. Nothing in the pipeline stalls in
production mode, and a read right after a write to the same address is in order at the macro, so an
element boundary needs no drain.

=====  ===================================================================================
Stage  Work
=====  ===================================================================================
1      Address generator: next logical address of the element's order, from a two-entry queue
2      Operation decode, data background and polarity, scramble to physical row and mux select
3      Test access register in front of the functional and test mux
4      Macro access, read latency 1 or 2
5      Read data capture, then XOR with the delayed expected data
6      OR reduction over up to 148 bits, split over two stages
7      Failure capture: fail vector, element, operation and address into the local queue
=====  ===================================================================================

The address generator is loaded with the next element while the current one runs, so an element
boundary costs 0 to 2 idle cycles in the built-in programs, and we measured 0 on every collar of
the key-on test (``march_keyon_throughput`` in ``make test``). After an LFSR element of a wide
address the prefetch queue has to refill, which we measured at up to 4 idle cycles
(``amb_engine_tb`` in ``make test``). Gray order walks precomputed index intervals whose codes are in
range, which gives one in-range address per cycle with no search. Complement order runs two cursors.
The data generator reduces every background to one value for the even IOs and one for the odd IOs,
because a mux of two or more gives every IO of a word the same column parity.

Diagnostic mode adds a credit check in front of stage 1. An address starts only when the local
queue has room for every compared read of that address plus the reads in flight. When it has not,
the collar stops at the address boundary, and when room returns it reruns the program from element
0 at speed with capture suppressed up to the stop point. The rerun rebuilds the memory state and the
access history, so a recovery fault that a replayed write would repair still shows.

Failure FIFO
------------

Each collar's records reach the hub through its link and a round-robin arbiter tree, registered at
every level, that moves one record per cycle into the 64-entry FIFO. Production-mode records that
meet a full FIFO are taken and dropped with a count, and diagnostic-mode records wait. The head is
read without side effects through the register file, and only an explicit POP removes it, so the two
masters cannot tear a record.

Redundancy analysis
-------------------

``amb_bira`` sits beside failure capture in every collar and sees each failing compared read of a
raw-mode run, whether or not its record reaches the FIFO. WORD collars keep a list of distinct
failing words in flops, in first-fail order. ESP and RM collars use ``amb_bira_rowcol``:

* The fault table holds ``2R + R x C + 1`` tracked main rows. A small row CAM in flops finds a row's
  entry, and the ORed failing IO vectors sit in an ``amb_ram_1r1w`` array, so the table of the
  4096x72 collar is a 25-entry CAM and a 25 x 76-bit array. Back-to-back fails of one row are
  forwarded around the array's write.
* Per-IO distinct-row counts and per-row IO counts saturate just above the must-repair limits, so
  must-repair is flagged while the test runs and later fails on a flagged line are dropped.
* After the program ends, a sequencer walks the table for each allocation step. Every step is a
  scan of the entries with registered count and priority trees, so the clock never sees a search
  over the whole table in one cycle. The collar holds its program done until the result is ready,
  a few hundred cycles at most for the default build's shapes.
* The last pass checks the allocation against every stored vector and the spare rows' own vectors
  before the result may claim a repair.

Repair chain and fuses
----------------------

Each collar's ``amb_repair_reg`` holds its chain segment, the active repair state and the steering
registers. The IO shift of every data bit is computed into registers in the cycles after an apply,
so the functional path sees only a registered select per bit, never a count. Functional ``ready`` is
held low for those cycles. The word CAM holds the repaired words in flops, and a hit keeps the
access off both macros. It has one lookup per source address (test, online, functional read and
functional write), each compared with every entry in parallel, and the port's source select only
picks the hit and the matching entry. The macro enables therefore never wait for a compare behind
the select.

The hub's ``amb_repair_ctrl`` moves the chain with a valid bit per hop over the collar links, so the
link stages never need to line up, and it sends capture and apply to every collar with the same
delay. It keeps the command sequence, the chain counters and the entry walk, and hands the fuse
port to ``amb_fuse_load`` or ``amb_fuse_program``. ``amb_fuse_ctrl`` keeps up to four fuse
requests in flight. A load expands records on the fly into chain bits, checking order, width and
count as they come and the CRC at the end, and applies only a clean image. With link stages of 1
and a fuse read latency of 4 the default build's chain is 701 bits and a full load takes 841
cycles (``fuse_load_applied`` in ``make test``).

Programming circulates the chain once and writes one record per used spare after a blank check of
each word. The blank checks run up to three words ahead. Each word written is read back as the
next fuse request and compared bit for bit before the next word is written, because the controller
keeps only the word in flight and not the image. The first word that reads back wrong therefore
stops the programming with nothing written after it, and its address goes to FUSE_VERIFY. The CRC
word follows the records, and the header is written and read back last, only after every record
and the CRC word compared equal. A full default-build programming takes 1,818 cycles in
``tb_amb_repair`` (``make test``) with a program latency of 16 cycles.

Online test
-----------

The hub's ``amb_online`` latches the mask, rate and steal threshold at ONLINE_START, enables the
collars, and collects passes and the first failing collar. In each enabled collar,
``amb_transparent`` runs the word tests through the same repair steering as functional traffic. It
takes a macro port only in cycles the functional side leaves idle, or by stealing it after the
threshold, at most two cycles in a row and only when no functional access was left waiting by the
previous steal, which bounds every functional wait at two cycles. While a word is held, functional
writes to it merge into the save register and functional reads of it are answered from the save
register with the macro's latency. On a 1R1W collar the engine takes one port at a time, and a read
presented after a waiting write to the same word waits for that write, so the order presented is
kept.

In-field scrubbing
------------------

Scrubbing is a second mode of the same engine, selected by the mode bit that ONLINE_START latches
with the other online controls. The hub only latches the bit and rejects a start in scrub mode
whose mask selects a collar without ECC. Everything else happens in the collar, and a collar without
ECC has no scrub logic at all.

In scrub mode ``amb_transparent`` runs a shorter word sequence on its own states and port sharing:
the scrub read, whose data goes through the decoder into the save register as the first read of a
word test does, then one write-back slot, then the rate gap. The first read of the transparent test
already had the corrected-codeword path, so scrubbing adds no path to the macro. The engine never
holds a word in scrub mode, so the held-word merge and select stay off and every functional write
goes to the macro in its cycle. This is what makes a core reset harmless during a scrub.

``amb_scrub``, instantiated on ECC shapes only, holds what is new:

* The write-back lane mask, one flop per lane. It takes the lanes that the scrub read corrected,
  less the lanes written by functional writes to the word since the scrub read reached the macro,
  which it tracks in a second lane mask from that cycle on. Functional writes keep taking lanes out
  while a write-back waits for the port, and the write-back is dropped when none is left. A
  whole-word shape takes all lanes or none. The mask reaches the port as the engine's write mask, so
  the write-back writes only its lanes in the macro, the spare-row macro or the word CAM.
* The demand queue, four word addresses with valid bits, entry 0 the head. A corrected functional
  response is compared with every entry and with the word being scrubbed in one cycle, then
  inserted at the first free entry, ignored or dropped. The queue shifts down by one when the head's
  scrub read is issued.
* The word choice, made in the cycle before a scrub read is first wanted: the head after a patrol
  word, else the next patrol word. One flop remembers which kind went last.
* The three saturating window counts.

The corrected flag and the address of a functional response come from the decoded read register,
so the queue compares registered values. The lane flags of the scrub read come from the decoder in
the return cycle, on the same path as the corrected codeword into the save register. In the collar's
ECC report module the mode taken at the enable's rise decides whether a corrected online event sets
the online error flag.

Scheduler
---------

At each run start the scheduler sums every group's width (``W + C`` of its collars) a few collars per
cycle, then starts groups by first fit. In each cycle with a free slot it starts the
lowest-numbered pending group that fits in the unused toggle budget, at most one per cycle, and it
retires at most one finished slot per cycle. A group wider than the whole budget is skipped with an
error. Per-slot timers count running cycles that are not stalled, so a diagnostic stall never times
a group out.

ECC
---

A collar whose shape has an ECC field keeps the code in its functional path and nowhere else. The
stored width ``W`` is the whole codeword of every lane, so the test engine, the comparator, failure
capture, redundancy analysis and the repair steering see stored bits and need no change. Every raw
and repaired test access bypasses the code, and check-bit cells are tested and repaired like
data-bit cells.

* ``amb_collar_ecc`` holds the encoder, the injection, the decoder, the decoded read register and
  the error event. The port instantiates it on ECC shapes only, so a shape without ECC has the same
  port logic and latency as before ECC was added.
* ``amb_ecc_enc`` is one XOR tree per lane on the accepted write data. It sits in front of the
  repair steering and runs in parallel with the write address compares, so it adds no cycle. Its
  codeword is what every store of the write receives (the macro, a spare row, the word CAM and the
  save register). An armed injection inverts its positions in the codeword of the write that takes
  it. Each write-mask bit is driven from the byte enable of its own data byte, and each check bit
  from one of its lane's byte enables in turn. A lane's enables are all equal (an assertion), so the
  mask is the lane mask, but no single enable drives every mask bit of a wide lane. With one enable
  for the whole lane, the 137-bit collar of the ECC sweep build missed setup on that fan-out.
* ``amb_ecc_dec`` is combinational and decodes each lane alone from the table that
  ``rtl/pkg/gen_ecc_pkg.py`` writes. It is the last step of the read path, after the word CAM, the
  spare-row and IO-shift steering and the held-word select. Its data and flags go into one new
  register in front of ``func_rsp``, which is the extra cycle of an ECC collar's read latency
  (``read_lat + 1``). The first read of an online word test is decoded too, and the save register
  takes it with its correctable lanes corrected.
* The collar's ECC report module takes one event per decoded read that has an error, marked
  functional or online, with its class, address, lowest lane and syndrome. It keeps the live records
  and counts of both sources and their snapshots, applies a capture in one cycle, clears the online
  source at ONLINE_START, and answers window words 48 to 54. It drives the uncorrectable pulse, the
  threshold pulse and the functional valid bit on the response link.
* In the hub, the register file holds ECC_CE_THRESHOLD and turns an accepted ECC_CAPTURE or
  ECC_INJECT write into a pulse to the addressed collar over its command link. ``amb_status`` sets
  INT_ECC_UE and INT_ECC_CE from the collars' pulses and collects their valid bits into ECC_VALID_LO
  and ECC_VALID_HI. The specification bounds each of these paths, link stages included, at 8
  cycles.

Apart from the corrected first read, the online test changes only in its widths. The save register
is ``W`` bits wide, the inverse write and the restore carry stored codewords, and a functional write
to the held word is encoded before it merges lane by lane. The second read compares stored bits, and
the signatures run over stored bits as on a collar without ECC.

The decoder and its register replace the path from the macro output through the steering to the
functional read port, which release 1.0 left with 30% of the period for logic outside the block.
The path that matters is now the one from the macro's read data through the steering, the
held-word select and the whole decoder to the new register. ``make synth`` checks it at the slow
corner against the 450 MHz clock, for a 64-bit lane in the default build and for the 128-bit lane
of the ECC sweep build's collar 2, which is synthesized alone for this path. The figures are in the
README's measured results.

Budgets
-------

==============================  ==========================================  ======================================================
Budget                          Figure                                      How it is met
==============================  ==========================================  ======================================================
Clock                           450 MHz, ASAP7 slow corner                  compare over two stages, registered hub fan-out and arbiter levels
Operation rate                  one access per cycle per collar             no stall in production mode, generator queue, next descriptor held
Element turnaround              at most 6 idle cycles                       generator loaded during the current element, at most 4 measured by ``make test``
Key-on length                   within 2% of the model                      deterministic first fit that the model repeats
Functional wait, online test    at most 2 cycles                            two-consecutive-steal limit, joint over both 1R1W ports, also in scrub mode
Scrub pass                      ``depth x (read_lat + 2 + rate)`` cycles    fixed write-back slot per word, demand words at most every other word
Power-up repair                 at most 4,096 cycles                        701-bit chain moved with valid bits, four fuse reads in flight
Redundancy                      97% of allocator-repairable maps            stored fault vectors, must-repair during the test, coverage check
ECC read path                   macro to decoder register in one cycle      decoder in front of one new register, ``make synth`` path check at the slow corner
TAP path hop                    flop, multiplexer, flop within 20 ns        SIB bit on the TDO side of its segment, on-path flags latched at Capture-DR
Access network flops            24 per collar, 1,661 on 64 collars          table below, ``make synth`` of the hub on builds 0 and 4
==============================  ==========================================  ======================================================

Access network flops on TCK, as written in the RTL. Every SIB and every TDR has its own on-path
flag. The TAP controller and the TCK side of the bridge come on top of these and do not change
with the collar count.

=====================================  =========  =======  =======
Flops                                  Each       Build 0  Build 4
=====================================  =========  =======  =======
Collar SIB                             2          32       128
Result TDR                             4          64       256
Result synchronizer, two stages        8          128      512
Result agreement, previous and taken   8          128      512
Root and bank SIBs                     2          10       22
On-path flags, SIBs and TDRs           1          39       141
REG_ACCESS and STATUS shift flops      58 + 32    90       90
Total                                             491      1,661
=====================================  =========  =======  =======

Synthesis of the hub alone (``make synth SYNTH_UNIT=hub``) reports 705 registers on ``tck`` on
build 0 and 1,827 on build 4, with the TAP controller and the TCK side of the bridge included. From
build 0 to build 4 the table adds 1,170 flops and synthesis 1,122, so synthesis removes 48 more of
the network's flops on build 4 than on build 0. We have not traced which flops these are, so 705
minus 491 is not the size of the TAP controller and the bridge's TCK side.

Key-on schedule of the default build. The group widths are 152, 132, 74, 114, 97, 98, 96 and 64
bits against a budget of 512, with four slots. March C- takes ``10 x depth`` cycles per collar.

=====  =====  ==================  ===============  =================
Group  Width  Longest collar      Start (cycles)   End (cycles)
=====  =====  ==================  ===============  =================
0      152    4096 words          0                40,960
1      132    3072 words          0                30,720
2      74     2048 words          0                20,480
3      114    1024 words          0                10,240
4      97     640 words           10,240           16,640
5      98     256 words           16,640           19,200
6      96     128 words           19,200           20,480
7      64     64 words            20,480           21,120
=====  =====  ==================  ===============  =================

Groups 0 to 3 fill the four slots and use 472 of the 512 bits, and each later group waits for a slot.
Group 0 sets the length at 40,960 cycles plus the element turnarounds and the start and end overhead,
under 100 cycles in all. The reference model applies the same rules, and the measured KEYON_CYCLES
must land within 2% of its figure.
