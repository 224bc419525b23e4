Design review
=============

The architecture went through two independent reviews, and each later extension through one more.
Each worked concrete cases through it, such as operations meeting on the same state, full queues,
and errors and resets in mid-operation, and recomputed its budgets. Each finding below is a failing
case shown step by step. Every fix of the first review (DR-01 to DR-12) is in the architecture and
in the interface specification. The five cases of the second review (DR-13 to DR-17) are settled in
the interface specification, and each has its test.

Tests are named as in the test lists (``dv/tests/cases/*.list``, run by ``make test``) or by their
unit testbench under ``dv/unit``, and the formal proofs by their task in ``dv/formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - DR-01
     - A fuse image with a flipped bit, or one whose programming was cut short, applies no repair.
       The functional ports waited for an applied or blank image, so they stayed not ready for ever.
       A corrupt record count also ran the load past its cycle budget.
     - high
     - Ready is released on every load outcome. Records are bounded by the build's spares and must
       come in increasing chain order. The valid word is programmed last. A corrupt image sets the
       fuse error interrupt.
     - ``fuse_corrupt_image`` (CRC bit, bad header, bad count, repeated and out-of-range entries,
       wide value, reserved bit, cut programming), ``fuse_reset_mid_load``, ``tb_amb_repair`` unit
       bench
   * - DR-02
     - With the key-on strap high, ready rose after the fuse load, a functional write was accepted,
       and the key-on March then overwrote it.
     - high
     - With the strap high, every functional port stays not ready until the key-on test ends, and any
       collar in a test mode holds ready low.
     - ``keyon_func``
   * - DR-03
     - A toggle handshake between TCK and the core replayed the last TAP access after a core reset,
       and performed an access nobody issued after a TAP reset, popping a FIFO entry that was never
       read.
     - high
     - Four-phase request and acknowledge. The core acts only on a request rise seen after its own
       reset. A TAP reset drops the request and reports it lost.
     - ``reset_domains``, ``reset_first_cycle``, ``tap_reset_outstanding``, ``tap_reset_twice``,
       ``tap_capture_reset``, ``tap_reset_sequence``, ``tap_reset_both``, ``tap_reset_started``,
       ``tb_access`` unit bench
   * - DR-04
     - A 65,536-word collar with spare rows has 65,568 raw words. A 16-bit generator wrapped onto the
       main rows and never tested the spare rows.
     - high
     - The raw address is ``clog2(depth + R x mux)`` bits, up to 17, in the generator, the fail record
       and the fault table, and LFSR polynomials go to 17 bits.
     - ``march_dr04_spare_row`` (build 2), and ``repair_spare_row_fault`` and
       ``march_dr05_spare_fault`` for the faulty spare that is never allocated
   * - DR-05
     - Must-repair bound spare row 0 during element 1, and the fault in spare row 0 itself showed up
       later in the same test, so the signature mapped a row onto a faulty spare.
     - high
     - Must-repair only reserves spares by count. Spares are bound after the program ends, from the
       usable ones, and the result is not repairable when more are reserved than are usable.
     - ``march_dr05_spare_fault`` on collars 2 and 7, and the ``tb_amb_bira`` unit bench
   * - DR-06
     - In diagnostic mode a 256-repeat hammer read made 256 records, and a stall between the write
       at A and the read at A+1 of a 55/AA element hid the recovery fault, so detection depended on
       how fast the host popped.
     - medium
     - One record per hammer operation. A collar stops only at an address boundary, with room for
       every record of the address. Resume is the rerun of DR-16.
     - ``march_dr06_hammer``, ``march_dr06_recovery``
   * - DR-07
     - Gray order over 640 words visited codes 768 to 895, which are out of range, and never visited
       512 to 639.
     - high
     - Gray order keeps only the codes below the depth and skips the others without a bubble.
     - ``amb_engine_tb`` (every order, up and down, raw and repaired, each address once, no bubble)
   * - DR-08
     - A functional write to the held word in the restore cycle was lost, a 1R1W read in the restore
       cycle returned the inverse, a functional read saw a later write, and a write merged after the
       inverse write raised a false online error.
     - high
     - The hold includes the restore cycle. Inverse and restore data come from the save register
       when they reach the macro. Writes in the restore cycle merge into the restore data, reads
       return the value as of their cycle, and the second read is compared with what was written.
     - ``online_window_writes``, the ``tb_amb_online`` unit bench (a write and a read at every
       offset of the window, SP and 1R1W, latency 1 and 2), and the ``restore`` and ``read`` proofs
   * - DR-09
     - The LFSR prefetch queue, sized from the longest out-of-range run and fed two states per
       cycle, ran dry. Depth 33 needs 21 cycles for 16 addresses in one stretch, so one-operation
       elements got bubbles.
     - medium
     - Four states per cycle, and a queue sized from the worst shortfall over any window, which the
       reference model computes per shape.
     - ``amb_engine_tb`` (LFSR up and down, one-operation elements, on the unit bench's shapes and
       a width-15 raw space, no bubble) and ``march_model_check`` (the model's worst window
       shortfall for every width, at most 4 against a 16-entry queue).
   * - DR-10
     - A TAP poll that captured ready low had to scan again, which started a new access. A read of
       the FIFO's last word popped it, so the rescan tore entry k and lost entry k+1, and an APB read
       in the middle of a TAP read did the same.
     - medium
     - Start bit in the access register, so a scan with start low only captures. The result is held
       until captured with ready high, a start while busy is rejected, FIFO reads have no side
       effect, and POP is an explicit write.
     - ``tap_poll``, ``fifo_drain_mixed``, ``openocd_march``
   * - DR-11
     - Lockstep element broadcast made shallow collars wait for the deepest collar of their group.
       Collar 3 idled about 1,030 and 2,050 cycles between March C- elements in the key-on test.
     - medium
     - The slot keeps an element index per collar and sends each collar its next element as soon as
       it has room. One fetch serves every collar that needs the element, and the group joins at the
       end.
     - ``march_keyon_throughput``, ``sched_dr11``
   * - DR-12
     - A fault table of row and column counters cannot tell map P, cells (10,3) and (20,5), from map
       Q, cells (10,5) and (20,3), on a collar with one spare row and one spare IO, so any allocation
       fails one of them while claiming repair.
     - medium
     - The table stores each tracked row's failing IO vector. The coverage check runs over the stored
       vectors, and overflow means not repairable.
     - ``tb_amb_bira`` unit bench (maps P and Q) and ``tb_bira_mc`` (2,000 maps per configuration
       and scheme, every claim checked cell by cell)
   * - DR-13
     - In online test on a 1R1W collar the engine stole the read port in cycle t. A functional read
       of A waited to t+1 while a functional write of A presented in t was accepted at once, so the
       read returned the new value, against the order presented.
     - high
     - Settled in the specification: a same-address read and write presented in one cycle are
       accepted together, ones in consecutive cycles in presented order, steals are counted over
       both ports jointly, and no further steal is made until both waiting accesses are accepted.
       Each wait stays within two cycles.
     - ``online_1r1w_order``, the ``tb_amb_online`` unit bench, and the ``wait`` proofs (SP and 1R1W)
   * - DR-14
     - One main row with a word-line fault fails every IO, spare IOs included. Marking every spare
       IO with a fault as unusable then disabled all spare columns, so a map that needs that row's
       spare row and one spare column was reported not repairable.
     - medium
     - Settled in the specification: a fault of a main row in a spare IO stays an ordinary cell
       fault. A spare IO is usable when it has no fault in any row that is not replaced, decided
       during allocation.
     - ``bira_spare_io_row_fault`` and the ``tb_amb_bira`` unit bench
   * - DR-15
     - A core reset while a TAP access was outstanding left the TAP's request high with nothing to
       answer it, because the core ignored requests that were already high when it left reset. Every
       later start was rejected as busy until a TAP reset.
     - high
     - Settled in the specification: the core acknowledges a request that is high when it leaves
       reset with a lost status and does not perform it.
     - ``reset_domains`` (core reset with a TAP access outstanding), ``reset_first_cycle``
   * - DR-16
     - On resume after a diagnostic stall the collar replayed the write before the stop point. A
       write that had failed through a recovery fault succeeded on the replay, the following read
       passed, and the fault was hidden.
     - high
     - Settled in the specification: resume reruns the program at speed from element 0 with capture
       suppressed up to the stop point, never a lone replayed write.
     - ``march_dr06_recovery``, ``amb_engine_tb`` (stall and rerun cases)
   * - DR-17
     - A synchronizer on the release of ``trst_n`` kept the TAP controller in reset for two more TCK
       edges, so it missed the first TMS values and a host that moved on at once landed in the wrong
       state.
     - medium
     - Settled in the specification: the controller resets directly from ``trst_n``. The release
       must meet half a TCK period of recovery or come with TMS high, and the release is a
       recovery-timing exception with that reason.
     - ``reset_first_cycle`` (TMS sequence from the first TCK edge after the release),
       ``idcode_bypass``

Review of the ECC extension
---------------------------

ECC-protected memories with syndrome capture change the architecture, so the extension was reviewed
in the same way. Its five findings are fixed in the architecture and in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - DR-18
     - Software read the error record over the collar window, tens of cycles per word. A double-bit
       error overwrote the record meanwhile, and the clear that followed erased the uncorrectable
       record and its count, so the handler saw nothing.
     - high
     - No direct clear. ECC_CAPTURE copies the live records and counts into a snapshot and clears
       the live ones in the same cycle, and software reads the snapshot. An error in the capture
       cycle goes into the new live record.
     - ``ecc_capture_race`` (a corrected error, an uncorrectable one while the snapshot is read, then
       a capture, and an error in the capture cycle)
   * - DR-19
     - The online test found the same uncorrectable word, unused or never written, on every pass. It
       refilled the shared record within one pass of each clear, raised ECC_UE on every pass and hid
       the address of a later functional error behind the overflow bit. One stuck bit saturated the
       corrected count in seconds.
     - medium
     - Online first reads have their own record and counts, set INT_ONLINE_ERR once per collar per
       ONLINE_START, and never touch the functional record or the ECC interrupt bits. Memory must be
       written before online test starts on an ECC collar.
     - ``ecc_online_persistent`` (an uncorrectable word under online test for several passes and a
       functional uncorrectable error elsewhere)
   * - DR-20
     - A core reset inside an online hold window left a word inverted. With a free choice of Hsiao
       matrix, the syndrome of a fully inverted lane can equal a column (in every 8-bit matrix and
       in most 32-bit ones), so the read returned nearly every data bit of the lane wrong and flagged
       it only as corrected.
     - medium
     - Every matrix is chosen so that a fully inverted lane decodes uncorrectable, which the
       generator checks, and 8-bit lanes are not offered.
     - ``ecc_reset_hold`` (core reset in the hold window, then a functional read of the word flags
       every lane uncorrectable) and the ECC proofs of ``make formal``, one per lane width, with the
       all-bits-inverted pattern
   * - DR-21
     - A read-recovery misread of one or two bits in the online test's first read was flagged by the
       decoder but kept in the save register, and the restore wrote the misread codeword over good
       cells.
     - low
     - The save register takes the first read with its correctable lanes corrected, so the inverse
       write, the compare and the restore use the corrected codeword. A two-bit misread is saved as
       read and written back, which the specification states and the known issues list.
     - ``ecc_online_misread`` (read-recovery fault on the first online read of a word, data
       unchanged afterwards, the corrected error in the online record)
   * - DR-22
     - The plan claimed that the decoder added nothing to the path from the macro to a register. With
       one added register the decoder must sit either on the path launched by the macro or after the
       register, on the path to the output port.
     - low
     - The decoder sits between the steering and the new register, and takes the place of the path
       to the output port with its 30% output budget. The path from the macro's read data through
       the steering, the held-word select and the decoder to that register is a named check at the
       slow corner, for a 64-bit and a 128-bit lane.
     - ``make synth``, the decoder path check (``BUILD=0 SYNTH_UNIT=collar0`` for a 64-bit lane,
       ``BUILD=6 SYNTH_UNIT=collar2`` for the 128-bit lane, each collar synthesized alone)

Review of in-field scrubbing
----------------------------

Scrubbing changes the online engine, the collar window and the start rules, so it was reviewed in
the same way before its RTL was written. Its six findings are fixed in the architecture and in the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - DR-23
     - A stuck cell in a word that the function reads every few cycles was queued for a demand
       scrub again after every scrub, and the queue's head always went first, so the patrol never
       moved on and the pass count froze.
     - high
     - Demand and patrol words alternate when both are pending, and every word scrub takes the same
       slot, so a pass takes at most twice its patrol time without functional traffic.
     - ``scrub_stuck_loop`` (a stuck cell read in a loop, passes still completed within twice the
       specified pass time plus the allowance for functional accesses)
   * - DR-24
     - A word scrub with nothing to write back was said to close a cycle after its read data
       arrived. A functional write to the word in that cycle was merged into the save register,
       kept off the macro, and then never written.
     - high
     - Scrub mode never diverts a functional write. Writes go to the macro and take their lanes out
       of the write-back, and a scrub without write-back ends when its read data reaches the save
       register.
     - ``scrub_write_cycles`` (a functional write in each cycle of a word scrub, single-port read
       latency 1 and 2 and 1R1W) and the scrub proofs of ``make formal`` (no functional write
       diverted)
   * - DR-25
     - With scrubbing left on for a drive, the first corrected lane raised INT_ONLINE_ERR, and an
       uncorrectable word found an hour later raised nothing, because the interrupt came once per
       collar per start.
     - high
     - In scrub mode corrected lanes are only counted and recorded. The first uncorrectable scrub
       read of a collar after a start sets the error flag and INT_ONLINE_ERR.
     - ``scrub_interrupt`` (many corrected scrub events, then an uncorrectable one on the same
       collar)
   * - DR-26
     - On a whole-word two-lane macro, a real single-bit error in lane 0 forced a write-back that
       also wrote lane 1 as misread (two bits, uncorrectable), so a transient misread became
       permanent.
     - high
     - A whole-word shape writes a word back only when it has a corrected lane, no uncorrectable
       lane and no functional write since the scrub read. Lane-masked shapes write back only the
       corrected lanes.
     - ``scrub_whole_word`` (build 6 collar 3, one corrected and one uncorrectable lane, the word
       left as stored) and the scrub proofs of ``make formal`` (a clean or uncorrectable lane never
       written)
   * - DR-27
     - A functional write merged into the save register during a scrub was lost when a core reset
       came before the write-back, and the word read back stale data with no flag.
     - high
     - Fixed with DR-24. Scrub mode keeps nothing functional only in flops.
     - ``scrub_reset`` (a core reset between a functional write to the scrubbed word and its
       write-back, then an access in the first cycle after the reset)
   * - DR-28
     - The plan both filtered a corrected read of the word being scrubbed out of the demand queue
       and queued it, so the model and the RTL could disagree on the demand count.
     - low
     - A corrected read whose response comes while its word is being scrubbed is not queued, and
       one that comes after the scrub has ended is.
     - ``scrub_demand_dups`` (corrected reads of the scrubbed word returning during and after its
       scrub, demand counts exact)

Review of the access network
----------------------------

The segmented access network replaces the TAP's flat data registers and changes where the register
access is started and checked, so it was reviewed in the same way. None of its four findings is of
high severity, and each is fixed in the interface specification and in the architecture.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - DR-29
     - With the access SIB open, a host scan one bit short landed the SIB's 1 on the start bit and
       moved every field one place, so a read of SHAPE0 at 0x418 became a write to FIFO_POP at
       0x830. A Test-Logic-Reset through TMS from the middle of Shift-DR passed Update-DR and
       committed the same. The flat register started only when a captured bit happened to be 1.
     - medium
     - REG_ACCESS carries the key 0x4B in bits 8:1 beside the start bit. The key has no period
       shorter than 8 bits, so a scan 1 to 7 bits short or long starts nothing. A start with a wrong
       key performs nothing and is reported as a rejected start.
     - ``net_wrong_length`` (scans one and two bits short and long with the access SIB open, no
       access performed and rejected reported, and Test-Logic-Reset through TMS from Shift-DR 1 to 7
       bits before the end, no access performed and rejected 0 after the reset)
   * - DR-30
     - A scan that started an access and closed the access SIB lost it. The SIB's update flop fell
       at the Update-DR falling edge, the request logic saw the segment closed at the next rising
       edge and raised nothing, and the next capture reported a lost access with no reset. With
       REG_ACCESS holding its bits off the path, the reopening scan could raise the old access.
     - medium
     - Every SIB and TDR latches its own on-path flag at Capture-DR, and that flag gates shift,
       update, the start, the key check and the payload.
     - ``net_close_on_start`` (a read and a write started in the scan that closes the access SIB,
       performed once, the poll after reopening shows ready 1 and lost 0, and the reopening scan
       starts nothing)
   * - DR-31
     - A capture of the collar results in the first TCK edges after a core reset showed the results
       from before the reset, because of the synchronizer and the agreement, where the plan said
       they capture 0. A bit-exact model failed.
     - low
     - The results follow the STATUS rule. A capture at the fifth rising edge of TCK after the reset
       or later shows 0, and an earlier one shows each collar's old value or 0, both accepted by the
       model.
     - ``net_core_reset`` (a core reset with the collar segment open and captures in the first scans
       after it)
   * - DR-32
     - The area figure of about 20 flops per collar and 1,300 on 64 collars left out the agreement
       flops, the bank and root SIBs, the on-path flags and the separate REG_ACCESS and STATUS
       shift flops.
     - low
     - Restated as 24 flops per collar and 1,661 on the 64-collar build (491 on the default
       build), itemized in the architecture's budgets.
     - ``make synth BUILD=0`` and ``BUILD=4`` with ``SYNTH_UNIT=hub``, which report 705 and 1,827
       registers on ``tck`` after synthesis, with the TAP controller and the bridge's TCK side
