Algedi-MBIST interface specification
====================================

Algedi-MBIST tests and repairs up to 64 embedded SRAM instances. The block is one hub and one
collar per SRAM. The hub carries the tester's IEEE 1149.1 TAP, a 32-bit APB4 slave for safety
software, an interrupt, the fuse interface, the key-on strap and its result pins. Each collar sits
between the functional logic and its macro, keeps the macro's own single-port (SP) or one-read
one-write (1R1W) interface on the functional side, and drives the main macro and a small spare-row
macro on the other side.

This document states what is seen at those ports and through the registers. It is written so that
a reference model and its tests can be built from it alone. Where this document and the RTL
disagree, the RTL is changed.

Conventions used throughout:

* A cycle is one period of ``clk`` unless TCK is named. A pulse is high for exactly one cycle.
* ``W`` is a collar's data width as stored in the macro, ``C`` its spare column count, ``R`` its
  spare row count, ``mux`` its column mux factor and ``depth`` its word count. The macro is ``W + C``
  bits wide and the spare IOs are its top ``C`` bits.
* ``F`` is the data width at a collar's functional port. It equals ``W`` except on a collar with
  ECC, where the check bits are stored but not seen (see `ECC-protected collars`_).
* ``N`` is the number of words a test visits: ``depth`` in repaired mode and
  ``depth + R x mux`` in raw mode.
* Bits of a port or field above a collar's own width are ignored on input and driven to 0 on
  output.

Top-level ports
---------------

The top module is ``amb_top``. It takes a build number and a configuration struct, and the
functional and macro port structs are type parameters with the package's structs as defaults.

Clocks, resets and the TAP:

==============  =====  =====  ===============================================================
Port            Dir    Width  Description
==============  =====  =====  ===============================================================
``clk``         in     1      Core clock, 450 MHz. Hub, collars, APB, fuse port, functional side.
``rst_n``       in     1      Core reset, active low, asynchronous assert, synchronized release.
``tck``         in     1      TAP clock, 50 MHz. Runs the TAP controller, the access network and the TAP half of the bridge.
``trst_n``      in     1      TAP reset, active low, asynchronous, not synchronized (see `Resets`_).
``tms``         in     1      TAP mode select, sampled on the rising edge of ``tck``.
``tdi``         in     1      TAP data in, sampled on the rising edge of ``tck``.
``tdo``         out    1      TAP data out, changes on the falling edge of ``tck``, meaningful with ``tdo_en``.
``tdo_en``      out    1      High while in Shift-IR or Shift-DR, changes on the falling edge.
==============  =====  =====  ===============================================================

APB4 slave, interrupt, fuse array and key-on:

==================  =====  =====  ===========================================================
Port                Dir    Width  Description
==================  =====  =====  ===========================================================
``psel``            in     1      APB select.
``penable``         in     1      APB enable (access phase).
``pwrite``          in     1      APB write.
``paddr``           in     16     Byte address. Bits 1:0 are ignored.
``pwdata``          in     32     Write data.
``pstrb``           in     4      Write strobes. Only strobed bytes are written.
``pprot``           in     3      Accepted and ignored.
``prdata``          out    32     Read data, valid with ``pready`` in the access phase.
``pready``          out    1      Low in reset and for wait states (see `APB slave`_).
``pslverr``         out    1      Error response, valid with ``pready``.
``irq``             out    1      Level interrupt, registered (see `Interrupt`_).
``fuse_req_valid``  out    1      Fuse request valid.
``fuse_req_ready``  in     1      Fuse array accepts the request.
``fuse_req_write``  out    1      1 programs a word, 0 reads it.
``fuse_req_addr``   out    10     Fuse word address (1,024 words of 32 bits).
``fuse_req_wdata``  out    32     Bits to program. Programming only sets bits.
``fuse_rsp_valid``  in     1      One response per request, in request order.
``fuse_rsp_rdata``  in     32     Read data of a read request.
``keyon_req``       in     1      Key-on strap. Sampled once per core reset (see `Key-on test`_).
``keyon_done``      out    1      Level. A key-on test has ended since the core reset. Cleared when the next key-on test is accepted.
``keyon_pass``      out    1      Level. Result of the last key-on test, meaningful with ``keyon_done``. Cleared when the next key-on test is accepted.
==================  =====  =====  ===========================================================

Per collar (arrays indexed by collar number ``c``):

================  =====  =================  =================================================
Port              Dir    Type               Description
================  =====  =================  =================================================
``func_req[c]``   in     ``func_req_t``     Functional request, see `Functional port`_.
``func_rsp[c]``   out    ``func_rsp_t``     Ready signals and read data.
``mem_req[c]``    out    ``mem_req_t``      Main macro access, see `Macro ports`_.
``mem_rsp[c]``    in     ``mem_rsp_t``      Main macro read data.
``spare_req[c]``  out    ``mem_req_t``      Spare-row macro access. Idle when ``R`` is 0.
``spare_rsp[c]``  in     ``mem_rsp_t``      Spare-row macro read data.
================  =====  =================  =================================================

Fields of the default structs:

================  ======================  ======  ===============================================
Struct            Field                   Width   Meaning
================  ======================  ======  ===============================================
``func_req_t``    ``rd_valid``            1       Read request.
``func_req_t``    ``rd_addr``             16      Read word address.
``func_req_t``    ``wr_valid``            1       Write request.
``func_req_t``    ``wr_addr``             16      Write word address.
``func_req_t``    ``wr_data``             144     Write data, ``F`` bits used.
``func_req_t``    ``wr_be``               18      Byte enables, bit k covers data bits 8k+7:8k.
``func_rsp_t``    ``rd_ready``            1       Read accepted when ``rd_valid`` is also high.
``func_rsp_t``    ``wr_ready``            1       Write accepted when ``wr_valid`` is also high.
``func_rsp_t``    ``rd_valid``            1       ``rd_data`` carries read data this cycle.
``func_rsp_t``    ``rd_corrected``        1       Some lane had a single-bit error, corrected in ``rd_data``. Comes with ``rd_valid``.
``func_rsp_t``    ``rd_uncorrectable``    1       Some lane is uncorrectable and returns its data bits as stored. Comes with ``rd_valid``.
``func_rsp_t``    ``rd_data``             144     Read data, ``F`` bits used.
``mem_req_t``     ``rd_en``               1       Read.
``mem_req_t``     ``rd_addr``             16      Physical read word address.
``mem_req_t``     ``wr_en``               1       Write.
``mem_req_t``     ``wr_addr``             16      Physical write word address.
``mem_req_t``     ``wr_data``             148     Write data, ``W + C`` bits used.
``mem_req_t``     ``wr_mask``             148     Per-bit write enable.
``mem_rsp_t``     ``rd_data``             148     Read data, ``read_lat`` cycles after the read.
================  ======================  ======  ===============================================

Builds and shapes
-----------------

A build is one configuration: number of collars, sequencer slots (up to 8), groups (up to 8), link
stages (1 to 4), failure FIFO depth and the reset toggle budget, plus one shape per collar. A shape
gives ``depth`` (64 to 65,536 words), ``W`` (8 to 144), port kind, ``mux`` (1, 2, 4 or 8), read
latency (1 or 2), ``R`` (0 to 4, with ``R x mux`` at most 32), ``C`` (0 to 4), spare words (0 or 8),
the redundancy scheme, a row scramble, the default group, the whole-word flag and the ECC field (no
ECC, or SECDED lanes of 16, 32, 64 or 128 data bits, see `ECC-protected collars`_). Every build's
values are readable in BUILD_INFO and the SHAPE registers, so a test never needs the RTL to know the
shape it runs on. The whole-word flag is not in SHAPE1, and a test takes it from the build table.

The whole-word flag marks a collar whose SP macros have no write mask. Such a collar writes every
bit of the macro word on every write (see `Functional port`_ and `Macro ports`_).

The shipped builds are: 0 default (16 collars), 1 minimum (one 64x8 collar, no spares), 2 maximum
shape (one 65,536x144 collar, four spare rows and columns, two link stages), 3 spare sweep (8
collars), 4 wide (64 collars), 5 layout (4 collars on the ASAP7 platform macros) and 6 ECC sweep (4
collars). All builds have 4 slots except builds 1, 2 and 5 (one slot) and build 6 (two slots), and
all have a 64-entry FIFO and IDCODE 0x1A3B_1001. ECC is on collars 0, 1, 4, 6 and 7 of the default
build, on every collar of build 6 and on collar 3 of build 5. The other builds have no ECC.

In the tables below the ECC column gives the lanes and their data bits, so ``2 x 64`` is two
64-bit lanes.

Layout build (5), one group, toggle budget 128:

======  =============  ======  ===  =======  ============  =====  ==========  =======  ===============================
Collar  Words x bits   Port    Mux  Latency  R / C / CAM   BIRA   Whole word  ECC      Macros
======  =============  ======  ===  =======  ============  =====  ==========  =======  ===============================
0       256 x 32       SP      4    1        2 / 2 / 0     ESP    yes         none     fakeram7_256x34, fakeram_32x46
1       64 x 64        1R1W    1    1        0 / 0 / 8     WORD   no          none     fakeregfile_64x64
2       512 x 8        SP      4    2        0 / 0 / 8     WORD   yes         none     fakeram_512x8
3       64 x 22        SP      1    1        0 / 0 / 0     NONE   yes         1 x 16   fakeram_64x22
======  =============  ======  ===  =======  ============  =====  ==========  =======  ===============================

In the layout build the top module is ``amb_pnr_top``, which has the ports of ``amb_top`` without
``mem_req``, ``mem_rsp``, ``spare_req`` and ``spare_rsp`` and places the macros at each collar's
macro ports. A spare column is the top bits of a wider macro (collar 0 uses 32 of the 34 bits of
its main macro as data and 2 as spare IOs), and the spare rows are a small macro of its own (the
low 34 bits of the first ``R x mux`` words of a 32x46 macro). Collar 2 registers the macro's read
data once more for read latency 2. The 22 bits of collar 3's macro are one 16-bit ECC lane with its
6 check bits.

Default build:

======  =============  ======  ===  =======  ============  =====  ==========  =====  =======  =====================
Collar  Words x bits   Port    Mux  Latency  R / C / CAM   BIRA   Whole word  Group  ECC      Row scramble
======  =============  ======  ===  =======  ============  =====  ==========  =====  =======  =====================
0       4096 x 72      SP      8    2        4 / 4 / 0     RM     no          0      1 x 64   none
1       4096 x 72      SP      8    2        4 / 4 / 0     ESP    no          0      1 x 64   none
2       3072 x 64      SP      8    2        2 / 2 / 0     ESP    no          1      none     none
3       2048 x 64      1R1W    4    1        2 / 2 / 0     ESP    no          1      none     none
4       2048 x 39      SP      4    1        2 / 1 / 0     RM     no          2      1 x 32   none
5       1536 x 32      SP      4    1        2 / 2 / 0     ESP    no          2      none     none
6       1024 x 72      SP      4    2        2 / 2 / 0     RM     no          3      1 x 64   4 bits, swap 0 and 1, invert 2
7       1024 x 39      1R1W    4    1        1 / 1 / 0     ESP    no          3      1 x 32   none
8       512 x 64       SP      4    1        1 / 1 / 0     ESP    no          4      none     none
9       640 x 32       SP      2    1        0 / 0 / 8     WORD   no          4      none     none
10      256 x 32       SP      2    1        0 / 2 / 0     ESP    no          5      none     3 bits, swap 0 and 1, invert 0
11      256 x 64       1R1W    2    1        0 / 0 / 8     WORD   no          5      none     none
12      128 x 64       1R1W    1    1        0 / 0 / 8     WORD   no          6      none     none
13      128 x 32       SP      1    1        0 / 0 / 8     WORD   no          6      none     none
14      64 x 32        SP      1    1        0 / 0 / 0     NONE   no          7      none     none
15      64 x 32        1R1W    1    2        0 / 0 / 8     WORD   no          7      none     none
======  =============  ======  ===  =======  ============  =====  ==========  =====  =======  =====================

The default toggle budget is 512. The scramble of a shape maps the logical row (word address
divided by ``mux``) to the physical row: physical row bit ``i`` is logical row bit ``perm[i]``,
inverted where ``invert[i]`` is set, for the low ``scramble_bits`` bits, and the remaining bits pass
straight. Collar 6 has ``perm = (1, 0, 2, 3)`` and ``invert = 0b0100``, collar 10 has
``perm = (1, 0, 2)`` and ``invert = 0b001``.

ECC sweep build (6), two slots, four groups (collar ``c`` in group ``c``), toggle budget 512, no row
scramble:

======  =============  ======  ===  =======  ============  =====  ==========  =======
Collar  Words x bits   Port    Mux  Latency  R / C / CAM   BIRA   Whole word  ECC
======  =============  ======  ===  =======  ============  =====  ==========  =======
0       256 x 144      SP      4    2        1 / 1 / 0     ESP    no          2 x 64
1       128 x 22       1R1W    1    1        0 / 0 / 8     WORD   no          1 x 16
2       512 x 137      SP      4    1        1 / 2 / 0     RM     no          1 x 128
3       64 x 44        SP      1    2        0 / 0 / 0     NONE   yes         2 x 16
======  =============  ======  ===  =======  ============  =====  ==========  =======

Resets
------

There are two reset domains. Each can be asserted alone, at any time, in mid-traffic.

``rst_n`` resets the core domain: hub, collars, APB slave, fuse controller and the core half of the
TAP bridge. Assertion is asynchronous. Release is synchronized, and the core leaves reset on the
third rising edge of ``clk`` after ``rst_n`` rises at the latest. While the core is in reset and
after a core reset alone:

* ``pready`` is low, so no APB transfer completes. A transfer presented during reset waits and
  completes after the core leaves reset, against reset values.
* Every functional ``rd_ready`` and ``wr_ready`` is low, ``mem_req`` and ``spare_req`` are idle
  (``rd_en`` and ``wr_en`` low), and ``fuse_req_valid`` is low. Reads accepted before the reset and not yet returned never return.
  The fuse array shares ``rst_n`` with the core, so no response to a fuse read or write accepted
  before the reset returns after it. The fuse controller counts its outstanding responses from 0
  after the reset, and an array that still answered a read or a write accepted before it would
  leave the power-up load waiting.
  Macro contents are not reset. A test cut by the reset leaves its partial pattern in the macro,
  and an online hold window cut by it can leave its word inverted (see `Port sharing`_). On an ECC
  collar every lane of that word then reads uncorrectable.
* Every register, the FIFO and its overflow count, the interrupt state, the scheduler, the program
  store and every collar return to their reset values. ``irq``, ``keyon_done`` and ``keyon_pass``
  are low. Any run, key-on test or diagnostic stall ends without a result.
* On every ECC collar the live error records, counts and snapshots of both sources are cleared, an
  armed injection is disarmed and ECC_STATE taken is cleared.
* The TAP controller, its IR, the access network with its configuration and any scan in
  progress are not affected. A TAP register access whose request was at the core is answered as
  lost when the core leaves reset, and the capture then shows ready 1, lost 1, error 0 and rdata 0.
  This includes an access whose answer was on its way to the TAP side when the reset came, unless
  the TAP side took it by the first rising edge of TCK that comes at least half a TCK period after
  ``rst_n`` falls. From the next rising edge on, the TAP side takes no answer before the fourth
  rising edge of TCK after the core leaves reset. An answer taken by that first edge, like an
  answer that the TAP side already holds, is kept and captured as usual: the result of a performed
  access with lost 0, or the lost answer of an earlier core reset with lost 1. ``rst_n`` must stay
  low for at least one TCK period. After a shorter core reset the core can answer the request as
  lost while the TAP side takes the performed answer, and that capture can mix the two. The bit that the STATUS TDR captures in bit 31 and every collar's result
  go to 0 when ``rst_n`` falls, and captures show them as any other change (see `STATUS and collar
  results`_).
* After the core leaves reset the fuse load runs (see `Power-up load`_), and the key-on strap is
  sampled (see `Key-on test`_). When ``keyon_req`` is low, functional ``ready`` rises when the load
  ends. With a blank fuse array answering reads with a latency of 4 cycles, that is no later than 16
  cycles after the core leaves reset.

``trst_n`` resets the TAP domain. The TAP controller goes to Test-Logic-Reset, the IR loads
IDCODE, every SIB of the access network closes with every on-path flag cleared, and the TAP half
of the bridge is cleared. Entering Test-Logic-Reset through TMS does the same, except that it
clears the TAP half of the bridge only from a known state. Both are called a TAP reset. While
``trst_n`` is low the TAP ignores TMS and TDI and holds ``tdo_en`` low. A TAP reset alone never
changes core state. What it does to a TAP register access, and when the core still performs that
access, is stated in `Register access protocol`_.

``trst_n`` must be low at power-up, at the latest until ``rst_n`` is first released. A system
without a TRST pin ties ``trst_n`` to its power-on reset. Without ``trst_n`` the first capture of
REG_ACCESS and the first request to the core are undefined, because Test-Logic-Reset through TMS
does not clear the TAP half of the bridge from an unknown state.

The TAP controller leaves reset directly on the release of ``trst_n``, without a synchronizer,
because IEEE 1149.1 requires it to follow TMS from the first rising edge of TCK after the release.
A synchronized release would make it miss its first TMS values. The release must therefore either
come at least half a TCK period before the next rising edge of TCK (at or before the falling edge),
or TMS must be high at that rising edge. With TMS high the first next-state is Test-Logic-Reset
whether or not a late release has reached every flop. The release of ``trst_n`` against ``tck`` is
a recovery-timing exception for this reason.

When both domains are reset, the outcome for the TAP register access depends on how far apart the
two resets are. We count the rising edges of TCK at which ``trst_n`` and ``rst_n`` are both high,
between the release of the first reset and the assertion of the second. A release is counted from
the first rising edge of TCK that comes at least half a TCK period after it. A release closer to an
edge than that may or may not count that edge.

* The resets are one after the other when at least 3 such edges separate them. The lost report of
  REG_ACCESS then survives both, and it survives any number of resets of either domain, in any
  order, that follow each other this way. Two resets of the same domain keep the report however
  close they are, so the count applies only between a TAP reset and a core reset.
* The resets are together when ``trst_n`` and ``rst_n`` are low at the same moment (in either order
  and with any overlap), or when one is asserted after fewer than 3 such edges. The bridge then
  starts as at power-up. No access is outstanding, no report is kept, and the next capture of
  REG_ACCESS shows ready, error, rejected and lost all 0. The core starts no TAP access after the
  later reset, and an access it started before that is performed at most once with its result
  discarded. A report that outlived both resets at once would need a flop that neither reset
  clears, and all control state is reset.
* A Test-Logic-Reset through TMS is never together with a core reset. Inside a core reset it
  follows the start of that reset, so it keeps the report. An access outstanding at a core reset
  and dropped by Test-Logic-Reset before the core answers it is reported lost.

Every NETWORK scan after a reset of either domain, the first one included, follows the rules of
`Access network`_, and a REG_ACCESS start in the first scan that has REG_ACCESS on its path after a
core reset is performed as `Register access protocol`_ states.

Functional port
---------------

A request is accepted in a cycle in which its valid and the matching ready are both high. The
functional logic holds valid and the payload stable until the request is accepted. A read accepted
in cycle ``t`` returns ``rd_data`` with ``rd_valid`` high in cycle ``t + read_lat`` exactly on a
collar without ECC, and in cycle ``t + read_lat + 1`` exactly on an ECC collar. Reads return in
acceptance order. A write accepted in cycle ``t`` updates the bytes whose enables are set, and a
write with no byte enable set is accepted and changes nothing. An ECC collar writes whole lanes (see
`Functional access on an ECC collar`_). A collar with the whole-word flag ignores ``wr_be``: every
write it accepts updates all ``F`` data bits (every lane on an ECC collar), also in the held word
of an online test.

* SP collars have one ready (``rd_ready`` equals ``wr_ready``). The functional logic never raises
  ``rd_valid`` and ``wr_valid`` together on an SP collar. The collar asserts on it, and the outcome
  is undefined.
* 1R1W collars accept a read and a write in the same cycle. When they address the same word, the
  read returns the value before the write (read first). The testbench macro model behaves the same.
* A read accepted after a write returns the written data, with no gap needed between them.
* Addresses must be below ``depth``. The collar asserts on a larger address, and the outcome is
  undefined. Bits of ``rd_addr`` and ``wr_addr`` above the collar's address width are ignored.
* Bits of ``wr_data`` at and above ``F`` are ignored. Bits of ``rd_data`` at and above ``F`` are 0.
  ``rd_data`` and the two ECC flags are meaningful only with ``rd_valid``, and the flags are 0 on a
  collar without ECC.

``ready`` is low in reset, until the power-up fuse load has ended, while a key-on test is pending
or running, whenever the collar is in a test mode, and while the last test accesses drain after a
test mode ends. A collar enters test mode when its group starts and leaves it when its group ends,
so collars outside the running groups keep serving functional traffic during a run. Functional and
test accesses never share a macro cycle. A functional read accepted before a collar enters test
mode returns its data normally, and test accesses begin only after it. A test overwrites the
contents of every word it visits.

When no online test is running, a collar in functional mode holds both readies high.

Macro ports
-----------

The collar drives ``mem_req`` every cycle. An access in cycle ``t`` returns ``mem_rsp.rd_data`` in
cycle ``t + read_lat``. An SP macro uses ``rd_addr`` when ``rd_en`` is high and ``wr_addr`` when
``wr_en`` is high, and the collar never raises both on an SP collar. A 1R1W macro takes one read
and one write per cycle, read first on the same word.

A functional read or write reaches the main or spare-row macro in the cycle in which it is accepted,
unless the word CAM serves it or it is a write merged into the held word of the online test.

Addresses on the macro ports are physical. For a logical word address ``a`` below ``depth`` the
collar sends ``{scramble(a / mux), a mod mux}`` to the main macro, for functional and test
accesses alike, so the functional logic sees a plain memory. Bit ``i`` of the word at mux select
``m`` sits in physical column ``i x mux + m``. In raw test mode, logical addresses from ``depth`` to
``depth + R x mux - 1`` go to the spare-row macro at word ``a - depth``, whose physical row is
``(a - depth) / mux``, counted after the main rows (row ``depth / mux + (a - depth) / mux`` of the
raw space).

Write masks:

* Functional writes set the mask bits of the enabled bytes of the ``W`` data bits. On an ECC
  collar they set the mask bits of the ``d + k`` stored bits of every enabled lane, and
  ``wr_data`` carries the codeword. Spare IO bits are not written while no spare column is in use.
* Raw-mode test writes set all ``W + C`` mask bits.
* Repaired-mode test writes set the ``W`` data bits and leave the spare IOs unwritten.

The mask bit of an IO that a column entry lists is free.

A macro of a whole-word collar has no write mask, so ``wr_mask`` is not used there and every write
stores all ``W + C`` bits of ``wr_data``. The IOs outside the data path (unused spare IOs and the
IOs that a spare column replaces) then take undefined values on every functional, online and
repaired-mode write. Nothing reads them outside raw mode, and a raw-mode test writes every IO before
it reads it.

ECC-protected collars
---------------------

A collar whose shape has an ECC field protects each word with a single-error-correcting,
double-error-detecting (SECDED) Hsiao code. The code sits only in the collar's functional path.
Functional writes are encoded after acceptance, functional reads are decoded as the last step before
the port, and raw and repaired tests read and write the stored bits as they are. The hub adds a
threshold for corrected errors, a capture command, an injection command and a valid bit per collar
for the error records.

Shapes and lanes
~~~~~~~~~~~~~~~~

A word of an ECC collar is one or more lanes. A lane holds ``d`` data bits and ``k`` check bits:

==============  ======  =====  =====  ====================
SHAPE1 [24:22]  Code    ``d``  ``k``  Stored bits per lane
==============  ======  =====  =====  ====================
0               none
1               SECDED  16     6      22
2               SECDED  32     7      39
3               SECDED  64     8      72
4               SECDED  128    9      137
==============  ======  =====  =====  ====================

* ``W`` (the data width of the build tables and SHAPE0 bits 31:24) is the stored width. It must
  equal ``lanes x (d + k)`` exactly, with at least one lane. A build whose shape does not fit, or
  whose ECC field is 5 to 7, fails elaboration with a message.
* The functional port sees ``F = lanes x d`` bits. A 72-bit macro holds one 64-bit lane, a 144-bit
  macro two 64-bit lanes, a 39-bit macro one 32-bit lane and a 44-bit macro two 16-bit lanes.
* Lane ``l`` occupies stored bits ``l(d + k)`` to ``l(d + k) + d + k - 1``, data bits low and check
  bits high (``{check[k-1:0], data[d-1:0]}``). Its data are functional data bits ``l d`` to
  ``l d + d - 1``. Stored-bit positions within a lane run from 0 to ``d + k - 1``, and positions
  ``d`` and up are the check bits.
* Spare IOs, spare rows, the word CAM and the IO shift carry stored bits, so a check bit is repaired
  like a data bit.

The code
~~~~~~~~

The parity-check matrix has one column of ``k`` bits per stored bit of a lane. The column of data
bit ``i`` is the value for ``i`` in the table of the lane width below, with syndrome bit ``j`` in
bit ``j`` of the value. Check bit ``j`` has the unit column ``1 << j``. Every column has odd weight,
and no two columns are equal.

* Encoding sets check bit ``j`` to the XOR of the lane's data bits whose column has bit ``j`` set.
* The syndrome is the XOR of the columns of the stored bits that are 1. This equals the check bits
  recomputed from the stored data XOR the stored check bits.

.. include:: ecc_matrix.rst

The RTL's constant table (``rtl/pkg/amb_ecc_pkg.sv``) and the tables above are written by the same
generator (``rtl/pkg/gen_ecc_pkg.py``). The decoder takes each lane alone:

===============================  =============  ===========================================================
Syndrome                         Lane outcome   Data bits returned for the lane
===============================  =============  ===========================================================
0                                no error       As stored.
the column of stored bit ``i``   corrected      Stored bit ``i`` inverted when it is a data bit, else as stored.
any other value                  uncorrectable  As stored.
===============================  =============  ===========================================================

Every single-bit error in a lane is therefore corrected, also in a check bit, and every double-bit
error is uncorrectable. Three or more errors in a lane can give any of the three outcomes, and the
decoder follows the table in every case. Each table is chosen so that a lane with all ``d + k``
stored bits inverted decodes uncorrectable, because the XOR of all its columns is nonzero and
matches no column. The generator checks this rule for every width. No 8-bit Hsiao code meets it,
which is why there are no 8-bit lanes. A read never writes a corrected word back.

Functional access on an ECC collar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The write granule is the lane. The byte enables of lane ``l`` are bits ``l d / 8`` to
  ``(l + 1) d / 8 - 1`` of ``wr_be``, and they must be all set or all clear. The collar asserts
  this on every accepted write, and the outcome of a write that breaks it is undefined. A lane with
  its enables set is written whole, a lane with its enables clear keeps its stored bits, and the
  collar never reads a word to merge a write into it. A write with no lane enabled is accepted and
  changes nothing. A whole-word collar ignores ``wr_be`` and writes every lane.
* Encoding sits on the write path after acceptance and before the repair steering, so every store
  that a functional write reaches holds a codeword. These stores are the macro, a spare row, a word
  CAM entry and the online test's save register.
* A read accepted in cycle ``t`` returns ``rd_data``, ``rd_corrected`` and ``rd_uncorrectable``
  with ``rd_valid`` in cycle ``t + read_lat + 1``. Reads return in acceptance order. A 1R1W read and
  write of one word in one cycle still return the old data, and a read accepted after a write
  returns the written data with no gap. Ready timing and the two-cycle wait bound of the online
  test are those of a collar without ECC.
* Decoding is the last step of the read path, after the word CAM, the spare-row and IO-shift
  steering and the held-word select of the online test. Data and flags are registered, and this
  register is the extra cycle.
* ``rd_corrected`` is 1 when some lane was corrected, and ``rd_uncorrectable`` is 1 when some lane
  is uncorrectable. Both are 1 when two lanes differ in this way. An uncorrectable lane returns its
  data bits as stored, and every other lane returns its decoded data.

The contents that a read meets:

* After March C- or March C+, which use the solid background, every stored bit of each tested word
  is 0. That is the codeword of data 0, so functional reads after a key-on test see no error.
* The other programs leave patterns that are in general not codewords. Software must write a word
  before it reads it after such a test, or the read reports whatever the pattern decodes to.
* A word CAM entry's data is undefined until the word is first written after the apply (see
  `Repair state`_), so a read of it before then can report an error.

Test modes
~~~~~~~~~~

Both test modes bypass the code. Raw and repaired tests, the key-on test included, write and read
all ``W`` stored bits, and raw tests also the spare IOs. Check-bit cells are therefore tested,
recorded, counted, analysed and repaired exactly like data-bit cells, and the toggle budget still
counts ``W + C``. A raw or repaired test read is never decoded and makes no ECC error, and a test
write never takes an injection. The online test is the one test that decodes (see
`Online test on an ECC collar`_).

Error records and counts
~~~~~~~~~~~~~~~~~~~~~~~~

Each ECC collar keeps the errors of two sources apart:

* functional, which is every accepted functional read, word CAM hits and reads of the online test's
  held word included
* online, which is the first read of each online word test (see `Online test on an ECC collar`_).

Each source has a live record, a live corrected count and a live uncorrectable count, and a snapshot
of the three. The counts are 16 bits wide and saturate at 0xFFFF.

A read with an error counts once, as uncorrectable when any lane is uncorrectable and as corrected
otherwise. Its entry holds that class, the logical word address, the lowest lane of that class and
that lane's syndrome (``k`` bits, zero-extended to 9). The read adds one to the count of its class,
and a read without an error changes nothing. The record follows these rules, so that it shows the
first uncorrectable error when there was one, and the first corrected error otherwise:

=====================  ==============  ==================================================================
Record                 Arriving error  Record after it
=====================  ==============  ==================================================================
empty (valid 0)        either class    The entry, with valid 1 and overflow 0.
valid, corrected       uncorrectable   Class, address, lane and syndrome of the entry, overflow as it was.
valid, corrected       corrected       Unchanged, and overflow set.
valid, uncorrectable   either class    Unchanged, and overflow set.
=====================  ==============  ==================================================================

Software never clears a live record directly. An ECC_CAPTURE write for a collar copies, in one
cycle, the live records and counts of both sources into the snapshots and clears the live ones. An
error in that same cycle goes into the new live record and counts as its first. A snapshot holds
until the next capture of its collar. A window read that starts after the ECC_CAPTURE transfer has
completed sees the new snapshot.

Two other events clear records:

* ONLINE_START clears, in each collar that it enables, the live online record and the online counts.
  The online snapshot is kept.
* A core reset clears the live records, the counts and the snapshots of both sources.

Interrupts and valid bits
~~~~~~~~~~~~~~~~~~~~~~~~~

* INT_ECC_UE (bit 6) is set by every uncorrectable functional read of any collar.
* INT_ECC_CE (bit 7) is set when a corrected functional read increments a collar's live corrected
  count to a value equal to ECC_CE_THRESHOLD. A threshold of 0 never sets it. A count that already
  stands at or above the threshold sets nothing until a capture has cleared it and it climbs to the
  threshold again, and then the bit is set again.
* First reads of the online test never set either bit. They count as online errors instead.
* ECC_VALID_LO and ECC_VALID_HI show, per collar, the valid bit of the live functional record.

Injection
~~~~~~~~~

Injection lets software test the decoder and the reporting path in the field.

* An accepted ECC_INJECT write arms one injection in its collar, a lane and up to two stored-bit
  positions in that lane. It replaces an injection that is already armed. A write with neither
  position valid disarms. Two equal valid positions invert that bit once. Every accepted
  ECC_INJECT write, a disarming one included, clears ECC_STATE taken.
* The next functional write accepted by the collar that writes the armed lane (its lane enables
  set, or any write on a whole-word collar) stores its codeword with the valid positions of that
  lane inverted, in whichever store the write reaches: the macro, a spare row, a word CAM entry or
  the save register of the online test's held word. The collar then disarms and sets ECC_STATE
  taken.
* Online writes (the inverse write and the restore), test-mode writes and reads neither take nor
  disarm an injection.
* A core reset disarms the injection and clears taken.

One position gives a single-bit error, which every later read of the word corrects, and two
different positions give a double-bit error, which reads uncorrectable. The word keeps the
injected error until it is written again.

ECC registers
~~~~~~~~~~~~~

======  ================  ======  =====  ====================================================================
Offset  Name              Access  Reset  Fields
======  ================  ======  =====  ====================================================================
0xF00   ECC_CE_THRESHOLD  RW      0      [15:0] live corrected count that sets INT_ECC_CE, 0 never. Not shadowed.
0xF04   ECC_CAPTURE       WO      0      [5:0] collar whose records and counts are captured.
0xF08   ECC_INJECT        WO      0      [5:0] collar, [8:6] lane, [9] position 0 valid, [10] position 1 valid, [23:16] position 0, [31:24] position 1.
0xF0C   ECC_VALID_LO      RO      0      Bit ``c``: collar ``c`` (0 to 31) has a valid live functional record.
0xF10   ECC_VALID_HI      RO      0      Bit ``c - 32``: the same for collars 32 to 63.
======  ================  ======  =====  ====================================================================

* ECC_CAPTURE and ECC_INJECT act only on a write with all four strobes set. They answer
  ``pslverr``, set ERR_ILLEGAL_WRITE and change nothing for a write with other strobes, for a collar
  at or above the build's collar count and for a collar without ECC. ECC_INJECT also answers
  ``pslverr`` for a lane at or above the collar's lane count, whether or not a position is valid,
  and for a valid position at or above ``d + k``.
* ECC_CE_THRESHOLD follows the general rules, so a write with partial strobes writes only the
  strobed bytes. It is not shadowed, and a write takes effect in the collars within the bound
  below, also during a run.
* The TAP reaches all of them through REG_ACCESS, like every other register.
* A capture, an injection and a threshold change reach the collar within 8 cycles of the access
  phase of the APB write, or of the cycle in which the core performs a TAP write. ECC_VALID follows
  the collar with at most 8 cycles of delay, and INT_ECC_UE and INT_ECC_CE are set at most 8 cycles
  after ``rd_valid`` of the read that causes them.

APB slave
---------

The APB4 slave inserts wait states, and the master must follow ``pready`` in every case:

* a register transfer completes within 8 cycles of its setup phase (today every local register
  answers after exactly one wait state), except a read of GROUP_STATUS while the group widths are
  summed after a RUN, which waits for the sum (up to 24 cycles in a 64-collar build)
* a collar window read waits for the collar's answer over the link and completes within 40 cycles
* a transfer that finds a TAP access in progress waits for it to finish first
* every transfer waits while the core is in reset.

``pslverr`` is raised with ``pready`` for:

* an address with no register (read data 0)
* a write to a read-only register, or to a register of a collar or group that the build does not
  have
* a write with a value the register does not accept (listed per register)
* a rejected command (see `Commands and errors`_)
* a write to the program store or program table while a run is active
* a FIFO_POP write when the FIFO is empty.

A write answered with ``pslverr`` changes nothing. Every such write sets ERR_ILLEGAL_WRITE, except a
rejected command, which sets ERR_APB_CMD_REJECTED or ERR_TAP_CMD_REJECTED instead. Reads never
have side effects. Reads of write-only registers return 0 without error. Partial strobes write only
the strobed bytes, which also holds for W1C registers, and a value check applies to the register
value after the strobed bytes are merged.

Shadowed registers (RWS in the map) are read back from the shadow. Software writes them at any
time, including during a run, and an accepted RUN copies every shadow into the active
configuration in its accept cycle, so writes during a run never change the running test.

Register map
------------

Offsets are byte offsets. Index ``g`` is a group (0 to 7), ``c`` a collar (0 to 63), ``e`` a
program store entry (0 to 63), ``k`` as noted. A register of a group at or above the build's group
count, or of a collar at or above its collar count, reads 0 and answers a write with ``pslverr``.
Unlisted bits read 0 and ignore writes.

=============================  ==================  ======  ==============================  ===================================================
Offset                         Name                Access  Reset                           Fields
=============================  ==================  ======  ==============================  ===================================================
0x000                          ID                  RO      0x414D_4201                     constant
0x004                          BUILD_INFO          RO      build                           [6:0] collars, [11:8] slots, [15:12] groups, [23:16] FIFO depth, [26:24] link stages
0x008                          CMD                 WO      0                               [3:0] command code
0x00C                          STATUS              RO      see bits                        see `STATUS`_
0x010                          INT_STATUS          W1C     0                               [7:0] interrupt bits, see `Interrupt`_
0x014                          INT_ENABLE          RW      0                               [7:0] enables
0x018                          ERR_STATUS          W1C     0                               [3:0] error bits, see `Commands and errors`_
0x020                          TOGGLE_BUDGET       RWS     build (512 default)             [15:0] budget in data bits
0x024                          HAMMER_COUNT        RWS     16                              [15:0] repeats of a hammer operation, 0 counts as 1
0x028                          PAUSE_CYCLES        RWS     1024                            [23:0] length of a pause operation in cycles
0x02C                          WALK_BASE           RWS     0                               [16:0] base address of walking elements
0x030                          KEYON_CYCLES        RO      0                               cycles of the last key-on test
0x034                          RUN_CYCLES          RO      0                               cycles of the last RUN
0x100 + 8g                     GROUP_CFG           RWS     see text                        [0] enable, [7:4] program, [9:8] mode, [10] diagnostic
0x104 + 8g                     GROUP_TIMEOUT       RWS     0                               timeout in cycles, 0 disables
0x140 + 4g                     GROUP_STATUS        RO      0 / width                       [2:0] group state, [31:16] group width
0x160 + 4g                     GROUP_CYCLES        RO      0                               cycles of the group's last run
0x200 + 4c                     COLLAR_GROUP        RWS     default group                   [2:0] group of the collar
0x300 + 4c                     COLLAR_STATUS       RO      0                               [0] done, [1] fail, last run, [2] repair needed, [3] not repairable
0x400 + 8c                     SHAPE0              RO      shape                           [16:0] words, [31:24] data bits
0x404 + 8c                     SHAPE1              RO      shape                           [0] port, [4:1] mux, [6:5] latency, [9:7] R, [12:10] C, [16:13] spare words, [18:17] BIRA, [21:19] default group, [24:22] ECC
0x800                          FIFO_STATUS         RO      0x100                           [7:0] count, [8] empty, [9] full
0x804                          FIFO_OVERFLOW       RO      0                               dropped records, saturating at 0xFFFF_FFFF
0x808                          FIFO_HEAD_INFO      RO      0                               [5:0] collar, [12:8] element, [18:16] operation, [31] valid
0x80C                          FIFO_HEAD_ADDR      RO      0                               [16:0] logical address
0x810 + 4k                     FIFO_HEAD_BITS      RO      0                               k = 0 to 4, fail bits 32k+31:32k
0x824                          FIFO_HEAD_REPEAT    RO      0                               [15:0] first failing repeat
0x830                          FIFO_POP            WO      0                               any write removes the head
0xA00 + 8e                     PROG_DESC_LO        RW      0                               operations 7 to 0, see `Element descriptor`_
0xA04 + 8e                     PROG_DESC_HI        RW      0                               order, mode, background, operation count
0xC00 + 4k                     PROG_TABLE          RW      0                               k = 0 to 3: [5:0] first entry, [12:8] element count minus one
0xD00 to 0xD0C                 ONLINE_*            see     see text                        see `Online transparent test`_
0xE00 to 0xE08                 FUSE_*              RO      0                               see `Repair steering, chain and fuses`_
0xF00                          ECC_CE_THRESHOLD    RW      0                               [15:0] corrected count that sets INT_ECC_CE, see `ECC registers`_
0xF04                          ECC_CAPTURE         WO      0                               [5:0] collar to capture
0xF08                          ECC_INJECT          WO      0                               collar, lane and up to two positions to inject
0xF0C                          ECC_VALID_LO        RO      0                               collars 0 to 31 with a valid live functional record
0xF10                          ECC_VALID_HI        RO      0                               collars 32 to 63 with a valid live functional record
0x4000 + 0x100 x c + 4 x r     collar window       RO      0                               r = 0 to 63, see `Collar window`_
0x8000 + 0x200 x c + 4 x r     collar counts       RO      0                               r = 0 to 127, see `Fail counters`_
=============================  ==================  ======  ==============================  ===================================================

GROUP_CFG resets to enable 1 for ``g`` below the group count and 0 above it, program 0 (March C-),
mode 2 (repaired) and diagnostic 0. A GROUP_CFG write with a mode other than 1 (raw) or 2 (repaired),
or a program other than 0, 1, 2 or 8 to 11, is answered with ``pslverr``. A COLLAR_GROUP write with
a group at or above the build's group count is answered with ``pslverr``.

GROUP_STATUS bits 31:16 give the group's width, the sum of ``W + C`` over the collars assigned to
the group by the last run: the active configuration after a RUN, and the default groups after reset
and after a key-on test. The sum is formed over a few cycles after the start, and a read of
GROUP_STATUS in that time waits for it.

SHAPE1 encodes the port as 0 SP and 1 1R1W, BIRA as 0 NONE, 1 ESP, 2 RM, 3 WORD, and ECC as 0 none
and 1 to 4 for lanes of 16, 32, 64 and 128 data bits. SHAPE0 bits 31:24 give the stored width ``W``.

FIFO_HEAD_* show the oldest FIFO entry. When the FIFO is empty they read 0, including the valid
bit. FIFO_HEAD_BITS bits above the collar's width read 0.

STATUS
~~~~~~

===  ==================  ===============================================================
Bit  Name                Meaning
===  ==================  ===============================================================
0    BUSY                A RUN or key-on test is pending or running.
1    DONE                A RUN or key-on test has ended since reset. Cleared when the next one is accepted.
2    PASS                Result of the last RUN or key-on test, meaningful with DONE.
3    KEYON_ACTIVE        A key-on test is running. Reads 1 while BUSY does.
4    KEYON_DONE          A key-on test has ended since reset (the ``keyon_done`` pin, see `Key-on test`_). Cleared when the next key-on test is accepted.
5    KEYON_PASS          Result of the last key-on test (the ``keyon_pass`` pin, see `Key-on test`_). Cleared when the next key-on test is accepted.
6    ONLINE_ACTIVE       Online test enabled, from ONLINE_START until every collar has released after ONLINE_STOP.
9:8  FUSE_STATE          0 loading, 1 applied, 2 blank, 3 corrupt.
10   FUSE_BUSY           A fuse load, a programming or a repair apply in progress.
===  ==================  ===============================================================

A run passes when every group enabled in it ends in PASS or, having no collars, in IDLE. A run with
no enabled group passes. A group that is skipped, times out, fails or is aborted makes the run
fail.

Interrupt
~~~~~~~~~

===  ==============  ===============================================================
Bit  Name            Set by
===  ==============  ===============================================================
0    DONE            The end of every RUN and key-on test, aborted ones included.
1    FAIL            The end of every RUN and key-on test that did not pass.
2    TIMEOUT         Every group timeout.
3    ONLINE_ERR      The first online test error of each collar, in scrub mode its first uncorrectable scrub read.
4    FUSE_ERR        A fuse load that ends corrupt, and a failed programming.
5    OVERFLOW        Every dropped fail record.
6    ECC_UE          Every uncorrectable functional read of an ECC collar.
7    ECC_CE          A collar's live corrected count reaching ECC_CE_THRESHOLD (see `Interrupts and valid bits`_).
===  ==============  ===============================================================

INT_STATUS bits are sticky until software writes 1 to them. When an event and a clearing write hit
the same bit in the same cycle, the bit stays set. ``irq`` is a flop that holds the OR of
``INT_STATUS & INT_ENABLE``. It rises in the first cycle in which a read of INT_STATUS can show an
enabled event (``E + 1`` for INT_DONE).

Collar window
~~~~~~~~~~~~~

Collar ``c``'s window word ``r`` is read at ``0x4000 + 0x100 x c + 4 x r`` with wait states for the
round trip over the link. The counters are cleared when the collar starts a program.

====  ================  =============================================================================
r     Name              Meaning
====  ================  =============================================================================
0     STATE             [0] busy, [1] done, [2] fail, [3] stalled, [5:4] mode (0 functional, 1 raw, 2 repaired, 3 online)
1     FAIL_COUNT        Failing compared read operations since start (hammer reads count once).
2     DROP_COUNT        Records dropped at the collar's local queue since start.
3     OP_COUNT          Accesses issued since start, diagnostic reruns included.
4     ELEM_COUNT        Elements finished with capture enabled since start.
5     REPAIR_RESULT     [0] result valid, [1] repairable, [2] table overflow, [6:4] spare rows used, [10:8] column entries used, [15:12] words used.
6     REPAIR_ACTIVE     Valid bits of the active state: [3:0] rows, [7:4] column entries, [15:8] words.
8+k   RESULT_ROW        k = 0 to 3: [31] valid, [15:0] main physical row of analysis result row entry k.
12+k  RESULT_COL        k = 0 to 3: [31] valid, [7:0] IO of analysis result column entry k.
16+k  RESULT_WORD       k = 0 to 7: [31] valid, [15:0] logical word of analysis result word entry k.
24+k  ACTIVE_ROW        k = 0 to 3: active row entry k, as RESULT_ROW.
28+k  ACTIVE_COL        k = 0 to 3: active column entry k, as RESULT_COL.
32+k  ACTIVE_WORD       k = 0 to 7: active word entry k, as RESULT_WORD.
40    ONLINE_STATE      [0] busy, [1] error, [2] online ECC error since ONLINE_START (in scrub mode an uncorrectable one), [3] scrub mode, [31:16] completed passes since ONLINE_START, saturating.
41    ONLINE_ERROR      [31] valid, [16:0] address of the first online error (``depth`` for a signature mismatch).
42    ONLINE_EXP        Expected signature of the last completed pass.
43    ONLINE_OBS        Observed signature of the last completed pass.
48    ECC_STATE         [0] live functional record valid, [1] live online record valid, [2] injection armed, [3] injection taken, [6:4] ECC field of the shape.
49    ECC_FUNC_REC      Functional snapshot: [31] valid, [30] uncorrectable (0 corrected), [29] overflow, [18:16] lane, [8:0] syndrome.
50    ECC_FUNC_ADDR     Functional snapshot: [15:0] logical word address.
51    ECC_FUNC_COUNT    Functional snapshot: [31:16] uncorrectable count, [15:0] corrected count.
52    ECC_ONLINE_REC    Online snapshot, as ECC_FUNC_REC.
53    ECC_ONLINE_ADDR   Online snapshot, as ECC_FUNC_ADDR.
54    ECC_ONLINE_COUNT  Online snapshot, as ECC_FUNC_COUNT.
55    SCRUB_WRITEBACKS  Write-backs since ONLINE_START (see `In-field scrubbing`_).
56    SCRUB_DEMANDS     Demand word scrubs since ONLINE_START.
57    SCRUB_DROPS       Demand addresses dropped since ONLINE_START.
====  ================  =============================================================================

Words 48 to 54 are described in `ECC-protected collars`_ and words 55 to 57 in `In-field
scrubbing`_. They are not cleared when the collar starts a program, and a collar without ECC reads
0 in all of them. Other words read 0. A window of a
collar that the build does not have reads 0 without wait states. Writes to the window are answered
with ``pslverr``.

Fail counters
~~~~~~~~~~~~~

Every collar, with or without spares, counts its failing compared read operations per IO and per
physical row. Collar ``c``'s count word ``r`` is read at ``0x8000 + 0x200 x c + 4 x r``, with the
same wait states and rules as the window above.

=======  ==============  ========================================================================
r        Name            Meaning
=======  ==============  ========================================================================
0        COUNT_STATUS    [3:0] rows tracked (0 to 8), [4] row table overflow, [31:16] failing reads in untracked rows, saturating at 0xFFFF.
8+k      COUNT_ROW       k = 0 to 7: [16:0] physical row of tracked row ``k``, [31:24] its failing reads, saturating at 255. 0 when the entry is unused.
16+j     COUNT_IO        j = 0 to 36: IO ``4j + b`` in bits ``8b + 7`` to ``8b``, its failing reads, saturating at 255.
=======  ==============  ========================================================================

* One failing compared read operation counts once, in its row and in every IO of its failing IO
  vector. A hammer read counts once for the whole operation, like its fail record. Reads that a
  diagnostic rerun suppresses are not counted again, and a record dropped at a full queue or FIFO
  is still counted.
* In raw mode rows are the physical rows of the raw space (main rows after scrambling, spare row
  ``k`` is row ``depth / mux + k``) and IOs run over ``W + C``. In repaired mode rows are the main
  physical rows of the logical addresses, whatever the steering does with them, and IOs run over
  the ``W`` data bits. Online test is not counted.
* Rows are tracked in the order in which they first fail, up to eight. A failing read in a row
  that is not tracked when all eight entries are in use sets the overflow bit and counts in bits
  31:16 of COUNT_STATUS, and is never tracked later in the run.
* Every count is cleared when the collar starts a program, and holds after the program, an aborted
  one included, until the next start. IO counts at and above the compared width read 0.
* Counts read during a run may lag FAIL_COUNT by one cycle. They are final once the collar shows
  done.

Commands and errors
-------------------

A write to CMD with bits 3:0 nonzero issues a command. A write of code 0, or one whose byte 0 is not
strobed, does nothing and answers OKAY.

====  ==============  =======================================================================
Code  Command         Effect
====  ==============  =======================================================================
1     RUN             Copy every shadow into the active configuration and start a run.
2     ABORT           Stop everything running. Accepted always, and with no effect when idle.
3     KEYON           Start a key-on test (see `Key-on test`_).
4     FIFO_CLEAR      Drop every FIFO entry and clear FIFO_OVERFLOW.
5     REPAIR_APPLY    Apply every repairable analysis result (see `Fuse registers and commands`_).
6     FUSE_PROGRAM    Program the fuse image from the chain (see `Programming`_).
7     FUSE_LOAD       Load the fuse image again (see `Power-up load`_).
8     ONLINE_START    Start the online test or scrubbing (see `Online transparent test`_ and `In-field scrubbing`_).
9     ONLINE_STOP     Stop the online test.
10+   undefined       Answered with ``pslverr``, sets ERR_ILLEGAL_WRITE.
====  ==============  =======================================================================

The command path is busy from the cycle a RUN or KEYON is accepted, and from the cycle a key-on
test becomes pending after reset, until the cycle in which that run ends, inclusive. A command
other than ABORT that arrives while the command path is busy is rejected. A rejected command has no
effect, is answered with ``pslverr`` on the APB or with the error bit on the TAP, and sets
ERR_APB_CMD_REJECTED or ERR_TAP_CMD_REJECTED after its source. The TAP and the APB share one
command path, which takes one command per cycle. When commands from both masters arrive in the same
cycle, the TAP's is taken and the APB's is rejected, whatever the two codes are.

ERR_STATUS (W1C, sticky):

===  =====================  ======================================================================
Bit  Name                   Set by
===  =====================  ======================================================================
0    APB_CMD_REJECTED       An APB command rejected (busy, or lost to a TAP command).
1    TAP_CMD_REJECTED       A TAP command rejected (busy).
2    OVER_BUDGET            A group skipped because it is wider than the whole toggle budget.
3    ILLEGAL_WRITE          Every other write answered with an error, from either master.
===  =====================  ======================================================================

TAP
---

The TAP follows IEEE 1149.1. The IR is 4 bits, captures ``0001`` and resets to IDCODE. Data
registers shift LSB first: scan bit 0 is the first bit shifted in at TDI and the first bit out at
TDO.

===========  ======  ==========  ===================================================================
Instruction  Code    Bits        Data register
===========  ======  ==========  ===================================================================
IDCODE       0010    32          Captures the build's IDCODE (0x1A3B_1001).
NETWORK      1010    3 or more   The access network, see `Access network`_.
BYPASS       1111    1           Captures 0. Every other code selects BYPASS too, 1000 and 1001 included.
===========  ======  ==========  ===================================================================

The network captures, shifts and updates only while NETWORK is the instruction: capture at the
rising edge of TCK that leaves Capture-DR, shift at each rising edge in Shift-DR and update at the
falling edge in Update-DR. Under any other instruction it holds its state, and ``tdo`` still
changes on the falling edge.

Access network
--------------

The tester reaches the core through a network of segment insertion bits (SIBs) and test data
registers (TDRs) behind the NETWORK instruction. A SIB is one bit on the scan path, and when it is
open its segment is inserted into the path next to it. The host opens only the segments it needs,
so it reads every collar's result in one scan instead of one register access per collar, and a
short path costs few TCK cycles. The whole network runs on TCK in the hub.

The root path has three SIBs, each with one segment:

==========  ===============  ======================================================================
SIB         Segment          Contents
==========  ===============  ======================================================================
collar      collar segment   One bank SIB per eight collars, each hosting its collars' SIBs and result TDRs.
status      STATUS TDR       32 bits, see `STATUS and collar results`_.
access      REG_ACCESS TDR   58 bits, see `REG_ACCESS`_.
==========  ===============  ======================================================================

With every SIB closed, as after a TAP reset, the path is 3 bits. Scan bit 0 is the collar SIB, bit
1 the status SIB and bit 2 the access SIB.

SIB
~~~

A SIB has a shift flop, which is its bit on the path, and an update flop, which is 1 while the SIB
is open. Its bit sits on the TDO side of its segment, so from TDI the path runs through the segment
first and then through the SIB's shift flop.

=========  =====================================================================================
Event      Effect, only while the SIB is on the path (see `Path rules`_)
=========  =====================================================================================
Capture    The shift flop loads the update flop, so a scan reads the configuration back.
Shift      The shift flop takes the TDO-side bit of its segment when the SIB is open, and the bit from its own TDI side when it is closed. The TDI-side bit of the segment takes the bit from the SIB's TDI side.
Update     The update flop loads the shift flop.
TAP reset  Both flops clear, on or off the path.
=========  =====================================================================================

Order of the path
~~~~~~~~~~~~~~~~~

The path is listed here from the TDO side, which is the order of scan bits. An element's scan bit
is the number of path bits on its TDO side.

1. The collar SIB, then, while it is open, the collar segment. The collar segment holds banks 0 to
   ``B - 1`` in order, with ``B = ceil(NUM_COLLARS / 8)``. Bank ``b`` is its bank SIB, then, while
   that is open, the entries of collars ``8b`` to ``min(8b + 7, NUM_COLLARS - 1)`` in ascending
   order. Every bank has eight collars except the last, which has the rest. Collar ``c``'s entry
   is its collar SIB, then, while that is open, its result TDR, bits 0 to 3.
2. The status SIB, then, while it is open, STATUS TDR bits 0 to 31.
3. The access SIB, then, while it is open, REG_ACCESS bits 0 to 57.

The path is ``3 + Lc + 32 s + 58 a`` bits long, where ``s`` and ``a`` are the update flops of the
status and access SIBs. ``Lc`` is 0 while the collar SIB is closed, and otherwise ``B`` plus, for
each open bank, its collar count and 4 bits per open collar SIB in it. Lengths of the shipped
builds (build 0 has 16 collars in 2 banks, build 1 one collar in one bank of one, build 4 64
collars in 8 banks):

=======================================  =======  =======  =======
Open SIBs                                Build 0  Build 1  Build 4
=======================================  =======  =======  =======
none                                     3        3        3
access                                   61       61       61
status                                   35       35       35
collar                                   5        4        11
collar and every bank                    21       5        75
collar, every bank and every collar      85       9        331
every SIB                                175      99       421
=======================================  =======  =======  =======

Scan bits with every collar result on the path and the status and access SIBs closed, where
collar ``c`` sits in bank ``b = c div 8`` at place ``i = c mod 8``:

=========================  ==========================  =======  =======  ========
Element                    Scan bit                    Build 0  Build 1  Build 4
=========================  ==========================  =======  =======  ========
collar SIB                 0                           0        0        0
bank SIB ``b``             ``1 + 41 b``                1, 42    1        1 to 288
collar SIB ``c``           ``2 + 41 b + 5 i``          2 to 78  2        2 to 324
result bit ``k`` of ``c``  ``3 + 41 b + 5 i + k``      3 to 82  3 to 6   3 to 328
status SIB                 ``1 + B + 5 NUM_COLLARS``   83       7        329
access SIB                 status SIB plus 1           84       8        330
=========================  ==========================  =======  =======  ========

With the status SIB open, STATUS bit ``k`` is at the status SIB's scan bit plus ``1 + k`` and the
access SIB moves up by 32. REG_ACCESS bit ``k`` is at the access SIB's scan bit plus ``1 + k``, so
with only the access SIB open it is at scan bit ``3 + k``.

Path rules
~~~~~~~~~~

* The path of a scan is fixed at Capture-DR by the update flops as they stand there. It cannot
  change before Update-DR, because update flops change only at Update-DR and at a TAP reset.
* Every SIB and TDR latches an on-path flag at the rising edge that leaves Capture-DR. The flag is
  1 when NETWORK is the instruction and every SIB between the element and the root is open.
* An element captures and shifts only while it is on the path of the scan, and it updates only
  when its flag is set. Off the path an element holds its bits.
* Opening a SIB adds its segment from the next scan on. The scan that opens the access SIB
  therefore neither captures nor updates REG_ACCESS.
* A scan that closes a SIB still updates the segment that was on its path. A scan that closes the
  access SIB with REG_ACCESS on its path performs that scan's REG_ACCESS update, start included,
  because the flag and never the SIB's update flop gates the start, the key check and the payload.
* A SIB inside a closed segment keeps its update flop, so reopening the parent brings the inner
  configuration back as it was left.
* The next NETWORK scan after scans under other instructions has the path that the last NETWORK
  scan left, and latches its flags anew.

A scan of ``S`` shifts on a path of ``L`` bits leaves scan bit ``p`` with the bit shifted in at
shift ``p - L + S`` (shifts counted from 0) when ``p >= L - S``, and with the bit captured at scan
bit ``p + S`` otherwise. A Pause-DR in between changes nothing. Update-DR then acts on these bits
as in any scan. A host that shifts a wrong number of bits thus leaves SIBs and TDRs with whatever
it shifted in, and the next path follows from the SIB bits it left. The key of REG_ACCESS keeps
such a scan from starting an access when it is 1 to 7 bits short or long (see `REG_ACCESS`_).
Recovery is a TAP reset, which closes every SIB and has its usual effect on a register access (see
`Register access protocol`_).

REG_ACCESS
~~~~~~~~~~

REG_ACCESS is the access segment and carries the register access into the core.

Shifted in:

=======  ======  ===================================================================
Bits     Name    Meaning
=======  ======  ===================================================================
0        start   1 starts an access at Update-DR. 0 makes the scan a capture only.
8:1      key     Must hold 0x4B for a start (bits 1 to 8 are 1, 1, 0, 1, 0, 0, 1, 0). Ignored when start is 0.
9        write   1 writes, 0 reads.
25:10    addr    APB byte address.
57:26    wdata   Write data. All four bytes are written.
=======  ======  ===================================================================

Captured:

=======  ========  ===================================================================
Bits     Name      Meaning
=======  ========  ===================================================================
0        ready     A result is held and this capture returns it.
1        error     The held access got an error response (``pslverr`` or a rejected command), or a start was rejected.
2        rejected  A start was rejected since the last capture, because an access was outstanding or its key was wrong.
3        lost      An access was dropped by a reset of either domain, since the last capture.
25:4     zero
57:26    rdata     Read data of the held result. 0 for a write or when ready is 0.
=======  ========  ===================================================================

* An update with start 1 and the key starts an access as `Register access protocol`_ states, and
  is rejected when an access is outstanding.
* An update with start 1 and any other value in bits 8:1 performs nothing and is a rejected start
  (see `Register access protocol`_).
* The key has no period shorter than 8 bits, so a scan 1 to 7 bits short or long of its path puts
  a wrong value into bits 8:1, whatever bits lie next to it, and starts nothing. A scan one bit
  short with only the access SIB open, for example, lands the SIB's 1 on the start bit and is a
  rejected start. A scan wrong by 8 bits or more can present the key from captured read data or
  from the host's own bits, and then starts an access with the bits that the register holds.
* A captured word never holds the key, because captured bits 4 and 7 are 0. A scan with no shift
  (Capture-DR, Exit1-DR, Update-DR) after a capture with ready 1 is therefore a rejected start.

STATUS and collar results
~~~~~~~~~~~~~~~~~~~~~~~~~

The STATUS TDR captures bits 15:0 of STATUS, bits 23:16 of INT_STATUS, and in bit 31 a 1 when the
core is out of reset. Its other bits are 0.

Collar ``c``'s result TDR captures that collar's COLLAR_STATUS bits 3:0:

===  ===============  ==================================================
Bit  Name             Meaning
===  ===============  ==================================================
0    done             COLLAR_STATUS bit 0.
1    fail             COLLAR_STATUS bit 1, last run.
2    repair needed    COLLAR_STATUS bit 2.
3    not repairable   COLLAR_STATUS bit 3.
===  ===============  ==================================================

Both TDRs only capture. What is shifted into them is discarded, and their update does nothing.

Every STATUS bit and every result bit crosses into the TCK domain through the synchronizer
wrapper. The STATUS word, and each collar's four bits on their own, are taken only when two
consecutive TCK samples agree. A capture therefore shows a STATUS word that the core held and, for
each collar, four bits that the core held together, provided they did not change twice within two
TCK periods. Different collars can show values of different moments. A capture at the fifth rising
edge of TCK after a change, or later, shows the new value, and an earlier one shows the old or the
new value (for a collar, all four bits of one of them). Edges are counted from the first rising
edge that comes at least half a TCK period after the change, and a change closer to an edge than
that may or may not count that edge.

Register access protocol
~~~~~~~~~~~~~~~~~~~~~~~~

In this section a scan is a NETWORK scan with REG_ACCESS on its path, and a capture is the capture
of REG_ACCESS in such a scan. Scans that leave REG_ACCESS off the path, however many, and
instruction changes do not count, so a result, a rejected flag or a lost report waits across them.
TCK edges are counted from the Update-DR of a scan with REG_ACCESS on its path. An access is
outstanding from the Update-DR that started it until a capture reads its result with ready set.

1. The host scans with start set and the key in bits 8:1. At Update-DR, if no access is
   outstanding, the TAP raises a four-phase request into the core. The core performs the access once, on the same
   register file as the APB, with all strobes set, and answers with the read data and the error
   status.
2. The host polls by scanning with start clear. A capture before the result is there shows ready
   0 and leaves the access outstanding. The first capture after the result arrives shows ready 1
   with error and rdata, and clears the held result. A capture takes the held result, the rejected
   flag and the lost report at the rising edge of TCK that leaves Capture-DR.
3. The scan whose capture returned the result may start the next access at its own Update-DR, so
   a host reads a sequence of registers with one scan each once the core keeps pace.

Reject and lost:

* A start while an access is outstanding is rejected, and so is a start with a wrong key at any
  time. The outstanding access is not affected, and the next capture shows rejected 1 and error 1.
  A TAP reset clears the rejected flag and the error bit it set, and a core reset alone leaves
  both.
* A TAP reset (``trst_n`` low at any moment, or Test-Logic-Reset) drops the outstanding access,
  including a result that was held and not yet captured, and the next capture shows lost 1 and
  ready 0. A report that was pending at the TAP reset stays pending. A TAP reset with no access
  outstanding and no report pending leaves lost at 0.
* A TAP reset before the rising edge that leaves Capture-DR, also one between the falling and the
  rising edge in Capture-DR, means that no capture happened. A held result is dropped, a pending
  report stays pending, and the next capture after the reset shows ready 0, with lost 1 when an
  access was outstanding or a report was pending.
* The lost report stays until a capture takes it. Resets of either domain that come one after the
  other keep it, and resets that come together clear it (see `Resets`_).
* A start after a TAP reset is accepted and performed once, even while the core is still finishing
  the handshake of the dropped access.
* When the core leaves reset with a request already raised, it answers that request as lost, as
  `Resets`_ states, and does not perform it. The core acts only on a request that it sees rise
  after its own reset ended, so it never performs an access twice and never performs one nobody
  issued. A request raised in the synchronizer window around the core's reset release is either
  performed or reported lost, never both.

An access starts at the falling edge of TCK in Update-DR, and the core starts it when it takes the
request. The core performs an access dropped by a TAP reset exactly once if it had started it
before the reset, and never if it had not. Either way it discards the result, and the next capture
shows lost 1 and ready 0. The timing below holds while the core is out of reset from the Update-DR
on and no earlier TAP access is still at the core:

* A TAP reset asserted before the second rising edge of TCK after the Update-DR falling edge comes
  before the start, and the access is never performed.
* A TAP reset asserted more than 2 clk cycles after that rising edge comes after the start, and the
  access is performed once. Test-Logic-Reset through TMS is entered at the third rising edge after
  the Update-DR falling edge at the earliest, so it always comes after the start.
  Test-Logic-Reset through TMS from the middle of Shift-DR passes Update-DR on its way, and that
  update acts on the bits shifted so far, as for a scan cut short (see `REG_ACCESS`_). Cut 1 to 7
  bits short, it starts nothing, and the rejected flag that its start bit may set is cleared by the
  reset.
* A TAP reset between these two bounds has one of the two outcomes, never both, and the access is
  never performed twice.

The core takes the request whatever the register file is doing, so an APB transfer already in
progress delays the TAP access but not its start, and these bounds hold with it. The start is
visible on the APB. The core takes the request no later than 4 clk cycles after that rising edge,
and an APB transfer presented after that and before the TAP access ends waits for it. An APB
transfer never waits for a TAP access that the core has not started.
The TAP access has the wait states that the same transfer would have from the APB. The waiting APB
transfer then completes at most 2 cycles plus those wait states later than it would alone, which is
3 cycles behind a POP or a write of a local register.

A capture takes the result at the rising edge that leaves Capture-DR, so a TAP reset later in that
scan (in Shift-DR, for example) loses the shifted result without a report. The same holds for an
access dropped by resets together. REG_ACCESS has no busy bit, so after either a capture showing
ready 0 and lost 0 cannot tell an access in progress from none. A host therefore never polls for an
access across such a reset:

* After a TAP reset during its own scan, a capture with ready 0 and lost 0 (and no start since)
  means that the scan's capture took the result. The access was performed and only its result is
  lost. The host repeats a read, but does not repeat an access with an effect (FIFO_POP, a
  write-one-to-clear, a command), whose effect it reads back instead (FIFO_STATUS and FIFO_HEAD_*,
  the status registers). A capture with lost 1 follows the rules above.
* After resets of both domains together, the core state is reset and the host starts the access
  again.

A host that never starts while an access is outstanding and always shifts the key never sees
rejected, and its access succeeded exactly when the capture shows ready 1, error 0 and lost 0.
Collar window reads through the TAP wait for the collar's answer like APB reads.

Scan time
~~~~~~~~~

We compare the TCK cycles needed to read every collar's result by one network scan with those of
one REG_ACCESS read of COLLAR_STATUS per collar. Both start in Run-Test/Idle with NETWORK loaded
and every SIB closed, so the IR scan is common to both and left out. A DR scan of ``N`` bits from
Run-Test/Idle passes Select-DR-Scan, Capture-DR, ``N`` cycles in Shift-DR with TMS high in the
last, Exit1-DR, Update-DR and Run-Test/Idle, which is ``N + 5`` TCK cycles.

* Network. Three scans open the segments, each one level deeper: 3 bits (collar SIB), ``3 + B``
  bits (every bank SIB) and ``3 + B + NUM_COLLARS`` bits (every collar SIB). The reading scan is
  ``3 + B + 5 NUM_COLLARS`` bits, and it shifts the same configuration back in, so every later
  read is that one scan.
* REG_ACCESS. One scan of 3 bits opens the access SIB. A start scan of 61 bits starts the read of
  collar 0. Each of ``NUM_COLLARS`` polling scans of 61 bits returns one collar's COLLAR_STATUS and
  starts the read of the next collar (the last starts nothing). The protocol does not bound the
  time until the core's answer is held at the TAP side. We assume that it is held when the host
  spends 3 more cycles in Run-Test/Idle before each polling scan, so that its capture comes at the
  seventh rising edge of TCK after the Update-DR falling edge, with TCK at 50 MHz, ``clk`` at 450
  MHz and no APB transfer in progress. A polling scan that comes earlier shows ready 0 and is
  repeated. A polling scan then costs 69 cycles.

========================================  ========  ========
TCK cycles                                Build 0   Build 4
========================================  ========  ========
Network, opening scans                    44        104
Network, reading scan                     90        336
REG_ACCESS, opening scan                  8         8
REG_ACCESS, start and polling scans       1,170     4,482
========================================  ========  ========

Once the segments are open, a network read takes about a thirteenth of the TCK cycles of the reads
through REG_ACCESS, on both builds.

Both masters on the register file
---------------------------------

Every access from either master is performed exactly once and is atomic. Accesses from the TAP and
the APB are performed one after the other. When both arrive in the same cycle the order between
them is free, and a model must accept either order. This covers a read by one master and a write
by the other to the same register, two writes to the same register (either value may remain), a
POP from each master (each removes one entry, the two masters get the two oldest entries in either
order, and when one entry is left one POP removes it and the other is answered with an error), and
a shadow write by one master next to a RUN by the other (the RUN latches the shadow either with or
without that write). The one exception is two commands in one cycle, for which the TAP's is taken
as stated above.

Element descriptor
------------------

A program is 1 to 32 elements. An element carries its address order, address mode, a row-fast or
column-fast flag, its data background and 1 to 8 operations, performed in order at each address.
Each operation is a 4-bit field: kind in bits 3:1 and polarity in bit 0. The register image is two
words per store entry.

PROG_DESC_LO: operation ``k`` in bits ``4k+3:4k`` (operation 0 in bits 3:0).

PROG_DESC_HI:

=======  ==========  =====================================================================
Bits     Field       Values
=======  ==========  =====================================================================
2:0      last_op     Number of operations minus one.
6:4      amode       0 binary, 1 Gray, 2 complement, 3 LFSR, 4 walking.
7        col_fast    0 row-fast (row steps first), 1 column-fast (mux select steps first).
10:8     bg          0 solid, 1 checkerboard, 2 row stripe, 3 column stripe, 4 55/AA pairs.
13:12    order       0 up, 1 down, 2 either (runs up).
=======  ==========  =====================================================================

Operation kinds:

====  ============  ===================================================================
Kind  Name          Action at one address
====  ============  ===================================================================
0     READ          Read and compare with the background, inverted when polarity is 1.
1     WRITE         Write the background, inverted when polarity is 1.
2     INV_WRITE     Write the complement of what the latest read of the same visit of this address expected.
3     HAMMER_READ   ``H`` reads in consecutive cycles, compared, one record at most.
4     HAMMER_WRITE  ``H`` writes of the background (with polarity) in consecutive cycles.
5     PAUSE         Wait PAUSE_CYCLES cycles. Only as operation 0, see below.
====  ============  ===================================================================

A PROG_DESC_LO write with kind 6 or 7 in any field, or a PROG_DESC_HI write with amode 5 to 7, bg 5
to 7 or order 3, is answered with ``pslverr``. An element whose operation 0 is PAUSE is a pause
element: it makes no access, waits PAUSE_CYCLES cycles, and its other fields are ignored. A PAUSE
kind at operation 1 to 7 within ``last_op`` is a programming error, and the engine's behaviour for it
is not specified.

Programs 0 to 2 are built in. Programs 8 to 11 are user programs: PROG_TABLE ``k`` describes program
``8 + k`` as entries ``base`` to ``base + count - 1`` of the store. A PROG_TABLE write with
``base + count`` above 64 is answered with ``pslverr``. Store entries and table words reset to 0, so
an unwritten user program is one element ``up (r0)`` at entry 0.

Built-in programs (⇕ is order either, which runs up):

=======  ===================  ================================================================
Program  Name                 Elements
=======  ===================  ================================================================
0        March C- (10N)       ⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)
1        March C+ (14N)       ⇕(w0); ⇑(r0,w1,r1); ⇑(r1,w0,r0); ⇓(r0,w1,r1); ⇓(r1,w0,r0); ⇕(r0)
2        Checkerboard (4N)    ⇕(w0); ⇕(r0); ⇕(w1); ⇕(r1), all with the checkerboard background
=======  ===================  ================================================================

*Innovative Design and Application of a High-Reliability SRAM Built-In Self-Test Circuit* prints the
14N sequence under the March C- name in section 3.1.2, as well as for March C+ in section 3.2.1.
We take the 10N form for March C- and the 14N
form for March C+. Every built-in element uses binary row-fast addressing, and March C- and C+ use
the solid background.

Their register images (LO, HI per element, in hex):

=======  ================================================================================
Program  Elements 0 to 5
=======  ================================================================================
0        (2, 2000) (30, 1) (21, 1) (30, 1001) (21, 1001) (0, 2000)
1        (2, 2000) (130, 2) (21, 2) (130, 1002) (21, 1002) (0, 2000)
2        (2, 2100) (0, 2100) (3, 2100) (1, 2100)
=======  ================================================================================

Operation semantics
-------------------

At each address of a non-pause element, the collar performs operations 0 to ``last_op`` in order,
one access per cycle. A hammer operation takes ``H`` consecutive cycles, where ``H`` is HAMMER_COUNT
with 0 counted as 1. There is no idle cycle inside an element, including between addresses. Between
the last access of one element and the first access of the next, a collar spends at most 6 idle
cycles.

Data:

* The background ``B(a)`` of address ``a`` is a ``W + C``-bit word (see `Data backgrounds`_).
* READ and HAMMER_READ expect ``B(a)``, inverted when the polarity is 1. WRITE and HAMMER_WRITE write
  the same value.
* INV_WRITE writes the complement of the value expected by the latest READ or HAMMER_READ of the
  same visit of the address. With no earlier read in that visit it writes the complement of
  ``B(a)``. Its own polarity bit is ignored.
* In raw mode all ``W + C`` bits are written and compared. In repaired mode the test sees ``W`` bits:
  the spare IOs are not written and the compare ignores them.
* A compared read fails when any compared bit differs. The failing IO vector is read data XOR
  expected data over the compared bits. A hammer read ORs the vectors of its repeats and notes the
  first failing repeat, counting from 0.

Pause: a pause element waits exactly PAUSE_CYCLES cycles with no access (0 counts as 1). The idle
time between the last access before it and the first access after it is PAUSE_CYCLES plus 0 to 12
cycles.

Address orders and modes
~~~~~~~~~~~~~~~~~~~~~~~~

The address mode and ``col_fast`` give the up sequence ``s(0)`` to ``s(L-1)``. In every mode but
walking it visits every address below ``N`` exactly once, so ``L = N``. Up runs it from ``s(0)``,
down runs the exact reverse, and either runs up. Consecutive addresses follow each other with no
idle cycle in every mode. Let ``rows = N / mux`` (spare rows included in raw mode) and
``n = clog2(N)``. The logical address is ``{row, mux select}`` with the mux select in the low bits,
and ``col_fast`` chooses which field steps first through the map ``M``:

* ``col_fast`` 0 (row-fast, the built-in programs' setting): ``M(k) = (k mod rows) x mux + k / rows``.
  The row steps first, so consecutive accesses move down one column and change row every time.
* ``col_fast`` 1 (column-fast): ``M(k) = k``. The mux select steps first, so a row is finished
  before the next.

With ``mux`` 1 both maps are the identity. The modes:

* Binary: ``s(i) = M(i)``.
* Gray: for ``i = 0, 1, ..., 2^n - 1`` the code ``g = i XOR (i >> 1)`` is kept when ``g < N``, and
  the kept codes in that order are the addresses, so ``s`` is the sequence of kept codes. Gray
  ignores ``col_fast``, because mapping the codes would break their one-bit steps. Codes at or above
  ``N`` are skipped without an idle cycle.
* Complement: ``k(2j) = j`` and ``k(2j+1) = N - 1 - j`` for ``j < N / 2``, then ``(N - 1) / 2`` last
  when ``N`` is odd, and ``s(i) = M(k(i))``.
* LFSR: see `LFSR order`_.
* Walking: see `Walking order`_.

LFSR order
''''''''''

The LFSR mode uses a Fibonacci register of width ``n`` (6 to 17, because ``N`` runs from 64 to
65,568) with one tap mask per width, taken from the table below. A state ``x`` steps to

``next(x) = ((2x) mod 2^n) OR f(x)``, with ``f(x) = parity(x AND mask) XOR z(x)``,

where ``z(x)`` is 1 when bits ``n-2`` to 0 of ``x`` are all 0. Without ``z`` the register runs
through the ``2^n - 1`` nonzero states. The ``z`` term splices the all-zero state in after
``2^(n-1)``, so ``next`` steps through all ``2^n`` values, from 0 to 1, 2, 4 and on, and the last
value before 0 comes round again is ``2^(n-1)``. The up sequence runs these ``2^n`` values from 0
and keeps those below ``N``, in that order. Down is the exact reverse, from ``2^(n-1)`` back to 0.
LFSR addresses are logical addresses as they stand: ``M`` is not applied and ``col_fast`` is
ignored.

======  ===================  ==========  ==============================
Width   Taps                 Mask        Feedback polynomial
======  ===================  ==========  ==============================
6       6, 5                 0x30        x^6 + x^5 + 1
7       7, 6                 0x60        x^7 + x^6 + 1
8       8, 6, 5, 4           0xB8        x^8 + x^6 + x^5 + x^4 + 1
9       9, 5                 0x110       x^9 + x^5 + 1
10      10, 7                0x240       x^10 + x^7 + 1
11      11, 9                0x500       x^11 + x^9 + 1
12      12, 6, 4, 1          0x829       x^12 + x^6 + x^4 + x + 1
13      13, 4, 3, 1          0x100D      x^13 + x^4 + x^3 + x + 1
14      14, 5, 3, 1          0x2015      x^14 + x^5 + x^3 + x + 1
15      15, 14               0x6000      x^15 + x^14 + 1
16      16, 15, 13, 4        0xD008      x^16 + x^15 + x^13 + x^4 + 1
17      17, 14               0x12000     x^17 + x^14 + 1
======  ===================  ==========  ==============================

Tap ``t`` is bit ``t - 1`` of the state, so the mask has bit ``t - 1`` set for each tap. Every
polynomial of the table is primitive: without ``z`` each register returns to a nonzero start
state after exactly ``2^n - 1`` steps.

Out-of-range states are skipped without an idle cycle. The generator steps four states per cycle
and queues the in-range ones in a 16-entry prefetch queue, from which one address per cycle is
taken, and it writes a new batch of four only while at most 12 entries are queued. For the queue,
what matters is the shortfall of a window: the number of cycles in it minus the in-range states
among the window's four states per cycle. The worst shortfall over every window of the exact up
and down sequences, for every ``N`` from 64 to 65,568, is 4 addresses, at ``N`` from 65,537 to
65,568. Because the shortfall can only fall as ``N`` grows within one width, the smallest ``N`` of
each width sets that width's worst case, and the reference model computes it there
(``march_model_check`` in ``make test``). Once the generator has paused with more than 12 entries
queued, the queue can fall by at most 4 before the next pause, so it never runs dry. The queue is
therefore 16 entries for every shape, and it is not sized per shape.

An element that starts on a nearly empty queue, after a program start or after an element of one
access per address, is bounded by the shortfall of the windows that begin with it. That shortfall
is 0 in every width except 15, where the down sequence opens with ``2^14`` and a run of out-of-range
states. An LFSR element of width 15 therefore takes its first address only once three of its
addresses are queued. This adds up to 4 idle cycles before the element in that case, within the
element turnaround limit, and none elsewhere.

Walking order
'''''''''''''

Walking tests decoder delay faults by pairing a base address with the addresses one address line
away. The base ``b`` is WALK_BASE when that is below ``N``, and 0 otherwise. With ``P`` the number of
address lines ``j = 1, 2, ...`` for which ``b + 2^(j-1) < N`` (the bit length of ``N - 1 - b``), the up
sequence is

``b, b + 1, b, b + 2, b, b + 4, ..., b, b + 2^(P-1)``

of length ``L = 2P``. When ``b`` is ``N - 1``, ``P`` is 0 and the sequence is the single address
``b``. Down is the exact reverse, so it starts on the last partner and ends on the base. ``M`` is not
applied and ``col_fast`` is ignored. Walking is the one mode that does not visit every address once:
it visits the base once per pair and each partner once, and each visit runs every operation of the
element.

Data backgrounds
~~~~~~~~~~~~~~~~

For bit ``i`` of address ``a``, with physical row ``r`` and mux select ``m``, the physical column is
``col = i x mux + m``. The physical row of a main word is the scrambled row, and that of a spare-row
word is ``depth / mux + (a - depth) / mux``, counted after the main rows.

=============  ======================================================================
Background     Bit ``i`` of ``B(a)``
=============  ======================================================================
solid          0
checkerboard   ``r[0] XOR col[0]``
row stripe     ``r[0]``
column stripe  ``col[0]``
55/AA pairs    ``NOT i[0]`` (0x55) when the visit is at an even position ``p``, ``i[0]`` (0xAA) when odd
=============  ======================================================================

For 55/AA, ``p`` is the position of the visit in the element's up sequence, ``s(p) = a``, whatever
the element's order and address mode. The ``k``-th address of an up element (counting from 0) has
``p = k``, and the ``k``-th address of a down element has ``p = L - 1 - k``. In walking order the base
takes the even positions and every partner an odd one. The logical address itself plays no part,
so with row-fast order and ``mux`` above 1, where consecutive addresses share the mux select,
the data still alternates. Consecutive accesses to different addresses therefore always carry
complementary data, in every order and mode, which is what write-recovery and read-recovery faults
need. An
element that reads what another element wrote with this background must use the same address mode
and ``col_fast``.

Runs and the scheduler
----------------------

A RUN takes the active configuration. It holds each group's enable, program, mode (raw or
repaired), diagnostic flag and timeout, each collar's group and the toggle budget, and HAMMER_COUNT,
PAUSE_CYCLES and WALK_BASE, which apply to every group of the run. When the run starts:

* every enabled group goes to PENDING and every disabled group to IDLE, GROUP_CYCLES and
  COLLAR_STATUS bits 1:0 are cleared, and the group widths are summed for the run. COLLAR_STATUS
  bits 3:2 follow the collar's analysis result, which changes only when that collar starts a raw
  run.
* once the widths are known, a pending group with no collars goes back to IDLE, and a pending group
  wider than the whole budget goes to SKIPPED and sets ERR_OVER_BUDGET.

Scheduling rules:

* First fit: in each cycle with a free sequencer slot, the scheduler starts the lowest-numbered
  PENDING group whose width fits in the unused budget, skipping wider groups. At most one group
  starts per cycle, in the lowest-numbered free slot.
* Budget: the widths of the RUNNING groups never sum to more than the budget. A group's width and
  slot return when its last collar has ended, and another group can start in the next cycle.
* A group is RUNNING from its start until every collar of it has ended its program, then PASS if
  none of its compared reads failed and FAIL otherwise.
* Timeout: a group with a nonzero timeout ``T`` counts the cycles in which it is RUNNING and none of
  its collars is stalled in diagnostic mode (stall and suppressed rerun, see below). When the count
  reaches ``T``, INT_TIMEOUT is set and the group's collars are aborted, and the group ends in
  TIMEOUT once they have stopped. Other groups continue.
* Abort: an ABORT moves every PENDING group to ABORTED at once and every RUNNING group to ABORTED
  when its collars have stopped. Each collar finishes the operation in progress (every repeat of a
  hammer), cuts a pause short, lets its reads in flight resolve and ends. The run ends within
  ``H + 64`` cycles of the ABORT.
* The run ends in one cycle, the end cycle ``E``, a fixed number of cycles after its last group
  retires (see the table below). A command whose APB transfer completes in ``E`` is rejected, and
  one that completes in ``E + 1`` is accepted. ``irq`` rises in ``E + 1``, INT_STATUS reads
  INT_DONE (and INT_FAIL when the run did not pass) from ``E + 1``, and STATUS reads BUSY up to
  ``E + 1`` and DONE, PASS and BUSY 0 from ``E + 2``. A read's cycle is the one in which its
  transfer completes.
* GROUP_CYCLES is the number of cycles a group spent RUNNING. RUN_CYCLES is ``E - A - 1`` for the
  last RUN, whose transfer completed in cycle ``A``. That is the number of cycles in which STATUS
  reads BUSY for it.

Collars of one group run independently: each collar runs the whole program back to back on its own
address range and never waits for a deeper collar of its group. The group joins only at its end.
Records produced by a collar keep their order (see `Fail records and the failure FIFO`_).

Key-on test
~~~~~~~~~~~

A key-on test starts when ``keyon_req`` is high in the first cycle after reset in which the fuse
load has ended, or on an accepted KEYON. From a high strap at reset to the end of the key-on test
every functional port is not ready, because the test overwrites memory contents.

It ignores the shadows and the active configuration: every collar is in its default group, every
group of the build is enabled with March C-, repaired mode and production mode, no timeout, and the
budget is the build's reset budget (512 in the default build). It is then scheduled like a run.
KEYON_ACTIVE reads 1 while BUSY does, and KEYON_CYCLES is ``E - K - 1`` for a key-on test that
starts in cycle ``K`` (for a KEYON, the cycle in which its transfer completes). For a KEYON and for
the strap alike, that is the number of cycles in which STATUS reads BUSY for the test, and after a
strap start the first STATUS read that shows the power-up load ended also shows BUSY and
KEYON_ACTIVE. The pins show the result from ``E``, and STATUS shows KEYON_DONE and KEYON_PASS from ``E + 2``. DONE, PASS, INT_DONE
(and INT_FAIL) and ``irq`` follow as for a run. An ABORT ends a key-on test with KEYON_DONE 1 and
KEYON_PASS 0.

Cycle-count target: the reference model computes the key-on length from the same schedule. Each
collar takes ``10 x depth`` access cycles for March C- plus at most 6 cycles per element boundary,
a group lasts as long as its longest collar plus its start and end overhead, and groups are placed by
first fit in the budget. The measured KEYON_CYCLES must be within 2% of the model's figure.

The schedule's own steps take a fixed number of cycles, counted from the start cycle ``K`` of a RUN
or key-on test, with ``S`` link stages and ``n`` collars in the build:

=====================================================  ==================================================
Step                                                   Cycles
=====================================================  ==================================================
Group widths summed and checked                        ``ceil(n / 4) + 5`` from ``K`` to the first start
Further group starts in the same cycle window          2 apart
Start pulse at the scheduler to element 0 sent         5 (plus up to ``slots - 1`` for fetch arbitration)
Credit returned to the next element at the collar      ``2 S + 1`` when the sequencer holds the descriptor
Last collar's done to the group's retirement           ``S + 1``
Retirement to the next pending group's start           3
Last retirement to the end of the run                  3
=====================================================  ==================================================

A collar adds its own start latency, its element turnaround (0 to 6 idle cycles, normally 0) and the
time from its last access until its last read has resolved (read latency plus the compare and capture
pipeline). These are bounded by the throughput rules in `Operation semantics`_ rather than fixed here, and the
2% tolerance covers them.

Fail records and the failure FIFO
---------------------------------

Each failing compared read operation yields one record:

==============  ======  ====================================================================
Field           Width   Meaning
==============  ======  ====================================================================
collar          6       Collar number.
elem            5       Element index in the program, from 0.
op              3       Operation index in the element.
addr            17      Logical address, in the raw space in raw mode.
first_repeat    16      First failing repeat of a hammer read, 0 otherwise.
fail_bits       148     Failing IO vector, bit ``i`` is IO ``i``. Bits at and above the compared width are 0.
==============  ======  ====================================================================

Records of one collar reach the FIFO in the order of its read operations. Records of different
collars are merged round-robin, one per cycle, and their order relative to each other is free.
The end of a run does not wait for records still on their way. Every record of a run enters the
FIFO or is counted as dropped within 1,024 cycles after the end cycle, provided the FIFO has room.

The FIFO is read without side effects through FIFO_HEAD_* from either master. A write to FIFO_POP
removes the head. A POP and an arriving record in the same cycle both take effect. When the FIFO is
full at the start of a cycle, whether a POP in that cycle makes room for a record arriving in the
same cycle is free, but every record is either stored or counted, never both and never neither.

Production mode (GROUP_CFG diagnostic 0) never stalls. A record that finds its collar's local
queue full, or that reaches a full FIFO, is dropped. Each drop increments FIFO_OVERFLOW and sets
INT_OVERFLOW. The test and the fail status of the collar go on unchanged.

Diagnostic mode (GROUP_CFG diagnostic 1) never drops a record and never repeats one:

* A collar starts the operations of an address only when its local queue has a free entry for each
  compared read of that address plus every read still in flight. Otherwise it stops at the address
  boundary, and its window STATE shows stalled. All operations of an address are therefore always
  performed back to back. The local queue holds every read that can be in flight at one access per
  cycle plus the reads of one address, so a collar whose queue is empty never stalls.
* When the FIFO is full, records from diagnostic collars wait, while records from production collars
  of other groups are still dropped and counted. The records of all collars merge through one
  round-robin tree, and a diagnostic record waiting at its root holds the tree. A production
  record is then dropped at its collar's local queue (DROP_COUNT) once that queue fills, instead of
  at the FIFO. Either way FIFO_OVERFLOW counts it once, and the collar's test goes on.
* When room returns, the collar reruns its program at speed from element 0 with capture suppressed.
  Suppressed reads are not compared and make no record. When it reaches the first operation that it
  had not performed before the stall, capture turns on again and the run continues.
* The records of a run with stalls are the records of the same run without stalls, in the same
  order, for any fault whose effect depends only on the sequence of accesses. The overflow count
  does not change.

A lone replay of the access before the stall would not do. Take a dynamic fault in which a write
fails only right after a particular access, such as a write of the opposite data to the
neighbouring address. When the collar stops after that write and replays it alone on resume, the
replay is not preceded by the same access, so it succeeds and repairs the cell, and the read of
that cell in the next element passes. The fault is hidden, and whether it is found would depend on
how fast the host pops. The rerun from element 0 rebuilds the
memory state and the access history at speed, so the accesses around the stop point are the same as
in a run that never stalls.

FIFO_CLEAR is rejected while the command path is busy. It removes every entry and clears
FIFO_OVERFLOW. Records that trail the last run (see above) can still arrive after it.

After an ABORT or a timeout, the records of each affected collar are a prefix of the records that the
same run would produce without it.

Hub-to-collar link
------------------

Each collar has a command link from the hub and a response link back, each ``LINK_STAGES`` register
stages deep (BUILD_INFO bits 26:24). The fail stream has its own valid and ready with a two-entry
skid buffer per stage, so no record is lost on the link. Visible consequences:

* The hub sends a collar a program as element descriptors, one ahead of the element it runs. The
  collar holds the current and the next descriptor. The hub holds one credit after start and every
  freed descriptor register returns one, so descriptors never overrun the collar.
* Start, abort and the mode reach every collar of a group after the same link delay. The element
  turnaround, the abort bound and the window wait states above include the link stages.
* On a diagnostic rerun the collar discards its descriptors and signals the hub, which resends the
  program from element 0 to that collar alone.
* Collar window reads go out and back over the links, one at a time.

Where requests meet
-------------------

==============================================================  ===========================================================
Case                                                            Outcome
==============================================================  ===========================================================
TAP and APB access in one cycle                                 Both performed, one after the other, order free.
TAP and APB commands in one cycle                               TAP's taken, APB's rejected.
Command while busy                                              Rejected, except ABORT.
Command in the cycle a run ends                                 Rejected (the command path is busy through the end cycle).
POP from both masters in one cycle                              Two oldest entries removed in either order, or one removed and an error for the other.
POP and arriving record in one cycle                            Both take effect.
FIFO_CLEAR and arriving record in one cycle                     Record cleared or kept (free), never counted as dropped.
Record arriving at a FIFO full at the start of the cycle        Production: stored if a POP makes room in that cycle, else dropped and counted (free). Diagnostic: waits.
Event and W1C clear of the same INT_STATUS or ERR_STATUS bit    Bit stays set.
Shadow write during a run                                       Shadow changes, running test does not.
RUN and shadow write in one cycle (two masters)                 RUN latches the shadow with or without the write (order free).
TAP start while an access is outstanding                        Rejected, outstanding access unaffected.
TAP start with a wrong key                                      Nothing performed. Next capture shows rejected 1 and error 1.
TAP start with a wrong key while an access is outstanding       Nothing performed, outstanding access unaffected. Next capture shows rejected 1 and error 1, with the result if it has arrived.
TAP start in the scan that closes the access SIB                Performed. The result waits, and the first capture after reopening returns it once it has arrived (ready 1, lost 0).
Scan that opens the access SIB                                  REG_ACCESS neither captured nor updated. A result, rejected flag or lost report waits.
Scans with the access SIB closed, instruction changes           REG_ACCESS holds its bits and starts nothing. A result, rejected flag or lost report waits.
Scan 1 to 7 bits short or long with REG_ACCESS on the path      Starts nothing (rejected start if the start bit is 1). SIBs and TDRs keep the shifted bits, recovery is a TAP reset.
Scan with no shift (Capture-DR to Exit1-DR)                     Every element on the path updates with its captured bits, SIBs stay as they were, REG_ACCESS makes a rejected start if ready was 1.
Test-Logic-Reset through TMS from mid Shift-DR                  Update-DR acts on the bits shifted so far, then every SIB closes and the rejected flag clears. Cut 1 to 7 bits short, nothing is performed.
TAP reset in Shift-DR with segments open                        Every SIB closed, every flag cleared, no update by ``trst_n``. The next NETWORK scan is 3 bits (NETWORK loaded again).
Core reset with the collar segment open                         Network and configuration unchanged. Results captured 0 from the fifth TCK edge, old or 0 before.
Collar result changing at a capture                             That collar shows all four bits old or all four new. Collars can differ.
Instruction change with segments open                           Network holds its state. The next NETWORK scan has the same path.
TAP reset during an access                                      Performed once if the core had started it, else never, result discarded, lost bit set (see `Register access protocol`_).
TAP reset in Capture-DR before its rising edge                  No capture, held result dropped, next capture shows lost if an access was outstanding or a report pending.
Core reset during a TAP access                                  Reported lost, also when its answer was on the way, and core state is reset either way. A result already held is kept.
TAP reset and core reset together                               Bridge as at power-up, no report kept, no access after the resets (see `Resets`_).
Functional request while the collar is in test mode             Not accepted until the test has ended.
Functional read just before the collar enters test mode         Completes normally, before any test access.
1R1W functional read and write of one word in one cycle         Read returns the old value.
SP functional read and write in one cycle                       Not allowed (assertion), undefined.
Two groups wanting the same slot or budget                      Lowest-numbered pending group that fits first, one start per cycle.
Timeout and normal end of a group in one cycle                  Normal end wins (PASS or FAIL).
ABORT and normal end of a run in one cycle                      Normal end wins, the ABORT finds the block idle.
ABORT after the last running collar ends, before the run ends   Normal end or ABORTED (free). STATUS, INT_STATUS and GROUP_STATUS agree.
ABORT during a diagnostic stall                                 Collar ends without a rerun, its queued records still reach the FIFO.
Functional access and online test on one collar                 See `Online transparent test`_.
ECC error in the cycle of a capture                             Goes into the new live record and counts as its first, so a corrected read then sets INT_ECC_CE only with a threshold of 1.
ECC error while software reads the snapshot                     Goes into the live record by the record rules. The snapshot holds until the next capture.
Window read started after an ECC_CAPTURE write                  Sees the new snapshot.
Uncorrectable and corrected lanes in one read                   Both flags set. Counts once, as uncorrectable, with the lowest uncorrectable lane.
Corrected read and a threshold change within 8 cycles           The increment is compared with the old or the new threshold (free).
Functional write to the armed lane within 8 cycles of the arm   Takes the injection, or leaves it armed for the next such write (free).
ECC_INJECT within 8 cycles of a write taking the armed one      The write takes the old injection and the new one is armed, or the new one replaces the old and the write takes it (free).
Online or test write with an injection armed                    Not taken, the injection stays armed.
Capture or injection while the collar is in a test mode         Taken as at any time. The injection waits for the next functional write.
Functional write to the held word on an ECC collar              Encoded, then merged into the save register lane by lane. Takes an injection armed for its lane, and the restore stores it.
Functional read of a held word, lane corrected by first read    Reports the corrected error before the first read's data reaches the save register, none after (see `Online test on an ECC collar`_).
Functional write to the word being scrubbed                     Written to the macro in its cycle, its lanes taken out of the write-back, so the word ends with the functional data (see `Word scrub`_).
1R1W functional write in the cycle of the scrub read            As above. The scrub read returns the value before the write.
Functional write with a write-back pending, last lane           Write-back dropped, the word scrub ends in the write's cycle.
Functional read of the word being scrubbed                      Reads the macro and is decoded as usual.
Corrected read returning before the collar sees its enable      Not queued.
Corrected read returning as the collar sees its enable rise     Queued into the queue that the start empties. At rate 0 the first word choice falls in that cycle and takes it as a demand scrub, and the patrol then begins at word 0.
Corrected read returning while its word is being scrubbed       Not queued.
Corrected read returning after its word's scrub ended           Queued, and the word is scrubbed again.
Corrected read of an address already queued                     Not queued again, not counted as dropped.
Corrected read with four addresses queued                       Dropped and counted in SCRUB_DROPS.
Demand and patrol words both pending                            Alternate, one word each (see `Demand scrub`_).
Capture command and a scrub ECC event in one cycle              As any online ECC event: goes into the new live record.
ONLINE_STOP with a write-back pending                           Write-back made (or dropped by a functional write), then the port is released and the queue emptied.
Core reset during a word scrub                                  No functional write lost, queue and counts cleared (see `Resets and ordering`_).
Scrub write-back with an injection armed                        Not taken, the injection stays armed.
ONLINE_START in scrub mode, a collar without ECC selected       Rejected, nothing started.
==============================================================  ===========================================================

Redundancy analysis
-------------------

Each collar analyses the fails of its raw-mode runs. A collar's scheme is fixed by the build
(SHAPE1 BIRA field): ESP or RM for collars with spare rows or columns, WORD for collars with spare
words, NONE for collars without spares. A collar without spares reports a valid, repairable result
with no spare after a raw-mode run without a failing read, and a valid result that is not
repairable after one with a failing read. Repaired-mode runs are not analysed and leave the last
result alone.

Fault table
~~~~~~~~~~~

The analysis sees every failing compared read of a raw-mode run with capture enabled, one per
cycle, whether or not its fail record reaches the FIFO. Reads suppressed by a diagnostic rerun are
not seen again. A read is placed by its physical row and its failing IO vector over ``W + C`` IOs.
Physical rows are as in `Macro ports`_, and spare row ``k`` is row ``depth / mux + k`` of the raw
space.

* The table keeps, for each tracked main row, its physical row and the OR of its failing IO vectors,
  a fail count per row, and a count of distinct faulty main rows per IO. Each spare row has its own
  entry for its failing IO vector, which is always kept.
* Must-repair is counted during the run over main rows and over every IO, spare IOs included. A
  main row with more faulty IOs than ``C`` reserves a spare row, and an IO with more faulty main rows
  than ``R`` reserves a column entry. A reservation counts a spare and names the line, but does not
  bind a spare. Later fails on a reserved line are not stored.
* Must-repair is decided as each fail arrives, before it is stored. A bit on an IO that already has
  ``R`` faulty stored main rows reserves that IO and is not stored, and a fail takes a new table row
  only for the bits that are left. A stored row keeps its entry.
* A fault of a main row in a spare IO stays an ordinary cell fault. It does not mark that spare IO
  unusable, so one bad main row does not disable every spare column.
* The table holds ``R + R x C + R + 1`` main rows (at least one). A fail that needs a new row when
  the table is full sets overflow, and a run with overflow is not repairable.

Allocation
~~~~~~~~~~

When a raw-mode program ends normally (not aborted, not timed out), the collar allocates spares and
only then reports program done. Spare IOs are lines like the main IOs: a column entry can take any
IO out of the data path, and the shift then uses the IOs that are left. The allocation takes the
reserved lines first and then repeats two steps until every stored fault of a main row is covered:

1. Must-repair with what is left. A row with more uncovered faulty IOs than column entries left
   takes a spare row, and an IO with more uncovered faulty rows than spare rows left takes a column
   entry, the lowest row first, then the lowest IO.
2. One line by the collar's scheme:

   * RM (repair-most) takes the line with the most uncovered faults, a row before an IO on a tie and
     the lower index first, from the kinds that have spares left.
   * ESP (essential spare pivoting) takes the lowest row with two or more uncovered faults, else the
     lowest IO with two or more uncovered faults. When every remaining fault stands alone in its
     row and its IO, it covers the lowest one with a spare row when at least as many spare rows as
     column entries are left, and with a column entry otherwise.

A fault that is left when no spare of either kind remains makes the map not repairable. WORD gives
each distinct failing logical word one CAM entry, in the order in which the words first failed, and
more distinct words than entries is not repairable and sets the table overflow bit.

The replaced main rows, in ascending order, are then bound to spare rows. Spare rows are taken in
order of the fewest faulty IOs that are not already taken out, the lower index first on a tie. A
spare row's faulty IOs are taken out too when the column entries allow it, and otherwise that spare
row is passed over. Fewer usable spare rows than replaced rows is not repairable.

The result claims a repair only after a check over every stored fault: with the result applied, no
data bit of any word reaches a faulty cell, either in a main row that is still in use or in a spare
row that stands in for one, through the IO that carries the bit. A fault in an IO that carries no
data, such as a top spare IO that the shift does not reach, does not matter. A table overflow, a must-repair
that needs more spares than are usable, or an allocation that fails the check is reported not
repairable. A result is never a repair that the check rejects. ESP and RM must each repair at
least 97% of the fault maps that an exhaustive allocator finds repairable (see the verification
plan), and never a map it rejects.

The result stays in the collar until the next raw-mode run of that collar starts. It is read
through the collar window and taken into the active repair state by REPAIR_APPLY or FUSE_PROGRAM.
COLLAR_STATUS bit 2 (repair needed) is set by a repairable result that allocated at least one
spare, and bit 3 (not repairable) by a result that is not repairable.

Repair steering, chain and fuses
--------------------------------

Repair state
~~~~~~~~~~~~

Each collar holds an active repair state of ``R`` row entries, ``C`` column entries and ``S`` word
entries, each a valid bit and a value:

* Row entry ``k`` valid: spare row ``k`` stands in for main physical row ``value``. Every access,
  functional or repaired-mode test, whose physical row is ``value`` goes to the spare-row macro at
  word ``k x mux + (a mod mux)``.
* Column entries list the IOs taken out of the data path, in ascending IO order from entry 0, valid
  entries first. Data bit ``i`` is carried by the ``i``-th IO that is not listed. The value written
  to a listed IO is not specified, and its read value is ignored.
* Word entry ``k`` valid: CAM entry ``k`` holds logical word address ``value``. A functional or
  repaired-mode access to that word is served from the entry's flops and never reaches the macros.
  The entry's data is undefined until the word is first written after the apply.

Steering order on an access is the CAM, then the spare row, then the IO shift. Raw-mode test
accesses bypass all three. The state resets to empty (no spare in use) on a core reset, and changes
only by an apply. Functional ``ready`` is low in the cycle of an apply and the two cycles after it.

The steering adds no cycle to the functional path. A repaired address never reaches a failed row,
column or word.

Repair chain
~~~~~~~~~~~~

Every collar's repair register (its segment) is part of one serial chain. A segment holds the
collar's entries in the order rows 0 to ``R - 1``, columns 0 to ``C - 1``, words 0 to ``S - 1``,
each sent as its valid bit and then its value from bit 0 up. Value widths are ``clog2(depth /
mux)`` bits for rows, ``clog2(W + C)`` for columns and ``clog2(depth)`` for words. A collar without
spares has an empty segment.

The chain's stream order is the order in which bits leave it: collar ``N - 1``'s segment first,
then collar ``N - 2``'s, down to collar 0's, each in the entry order above. A load pushes the bits in
the same order. Chain entries are numbered from 0 in stream order, and that number is the entry
index of a fuse record.

The hub moves the chain with valid bits over the links, one bit per cycle into collar 0, and each
collar forwards the bit that leaves its segment to the next. A capture copies, in every collar, the
analysis result into the segment when the last raw-mode run of that collar was repairable and
allocated at least one spare, and the active state otherwise. An apply copies every segment into
the active state in the same cycle, after the last bit has settled.

Fuse image
~~~~~~~~~~

The fuse array holds 1,024 words of 32 bits. Programming only sets bits.

==========  ====================================================================================
Word        Contents
==========  ====================================================================================
0           Header: [31:16] magic 0x4D42, [15:0] record count ``n``. Programmed last.
1 to n      Records in strictly increasing entry index: [25:16] entry index, [15:0] value, other bits 0.
n + 1       CRC-32 over words 0 to n, each word least significant byte first.
==========  ====================================================================================

The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB8_8320, initial value and final XOR
0xFFFF_FFFF). Only entries with their valid bit set have a record, so a repair of ``k`` spares
takes ``k + 2`` words.

Power-up load
~~~~~~~~~~~~~

The load starts when the core leaves reset, and again on a FUSE_LOAD command. Functional ``ready``
stays low until it ends, whatever its outcome, and the key-on test waits for it.

1. The header is read. A header of 0 means a blank array: nothing is applied, FUSE_STATE becomes
   blank and the load ends.
2. A header without the magic, or with a count above the build's chain entries or above 1,022, is
   corrupt.
3. Records are read in order and expanded into the chain stream, with zeros for every entry that
   has no record. A record makes the image corrupt when its other bits are set (error 5), else
   when its entry index is not above the previous one's (error 4), else when it is past the last
   entry or its value is too wide for its entry (error 5). Entries up to the last one are pushed.
4. The CRC word is read and compared. When it matches and every record was good, the chain is
   applied and FUSE_STATE becomes applied.

A corrupt image applies nothing, leaves the active state as it was (empty after a reset), sets
FUSE_STATE to corrupt, records the error code in FUSE_STATUS and sets INT_FUSE_ERR. A core reset in
the middle of a load clears every repair state, and the load starts again after the reset. The
default build's load, from the core leaving reset to its end, takes at most 4,096 cycles with every
spare in use and the fuse array answering reads with a latency of 4 cycles.

Programming
~~~~~~~~~~~

FUSE_PROGRAM captures the chain and moves it once round, with its output fed back to its input, so
that every segment holds what it held after the capture. On the way it writes one record for every
valid entry. Before writing any word of the image it reads that word, and a word that is not 0
stops the programming with FUSE_ERR_NOT_BLANK. Every word written (each record, the CRC word and the
header) is read back and compared with the word written, bit for bit. The first word that differs
stops the programming with FUSE_ERR_VERIFY, and FUSE_VERIFY names its fuse word address. A chain
with more valid entries than the 1,022 records an image holds stops the programming with error 3
(bad count) once the entry past the last record is reached, and no header is written. The
header is written last, and only when every record and the CRC word have been written and read
back correctly. The header word is checked before the first record is written. Programming does
not apply the chain and leaves FUSE_STATE as it was. An error sets INT_FUSE_ERR, and FUSE_STATUS
shows how the programming ended (see `Fuse registers and commands`_). A programming cut short by a
core reset or by a verify error before the header leaves a header of 0, so the next load finds the
array blank. A header that reads back wrong is reported like any other word, and the next load
finds it bad (corrupt) or blank. Either load releases the functional ports as described above.

Fuse registers and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===========  ======  =======  ==============================================================
Offset   Name         Access  Reset    Fields
=======  ===========  ======  =======  ==============================================================
0xE00    FUSE_STATUS  RO      0        [1:0] fuse state, [2] busy, [3] programmed since reset, [7:4] error code of the last load or programming, [25:16] records of the last load or programming
0xE04    FUSE_CYCLES  RO      0        cycles of the last load, from its start to its end
0xE08    FUSE_VERIFY  RO      0        [31] valid, [9:0] fuse word address of the first word that read back wrong in the last programming, cleared when a programming starts
=======  ===========  ======  =======  ==============================================================

Error codes: 0 none, 1 CRC mismatch, 2 bad header, 3 bad count, 4 record order, 5 bad record, 6
programming found a set word, 7 programming verify.

* REPAIR_APPLY captures and applies the chain without moving it: every collar with a repairable
  result that allocated a spare takes it as its active state, and the others keep theirs.
* FUSE_PROGRAM and FUSE_LOAD run as described above.
* All three are rejected while the command path is busy, while online test is enabled, or while a
  load or a programming runs. A RUN, KEYON or ONLINE_START is rejected while a load or a
  programming runs. The command path is busy from an accepted REPAIR_APPLY, FUSE_PROGRAM or
  FUSE_LOAD until it ends.

While a programming runs, FUSE_STATUS busy is 1 and its other fields hold their earlier values.
FUSE_VERIFY is cleared when the programming starts and set when a word reads back wrong. The end of
the programming sets both registers as in the table below, where ``n`` is the number of valid chain
entries and record ``k`` is fuse word ``k`` (1 to ``n``). In every row busy is 0 and FUSE_STATE is
unchanged. The record count is the number of record words written, the failing one included, so
after a verify error on a record it equals the FUSE_VERIFY address.

=================================  =====  ===============  ===============  ==================
End of the programming             Error  Programmed [3]   Records [25:16]  FUSE_VERIFY
=================================  =====  ===============  ===============  ==================
Every word written and read back   0      1                ``n``            0
Record ``k`` reads back wrong      7      unchanged        ``k``            valid, ``k``
CRC word reads back wrong          7      unchanged        ``n``            valid, ``n + 1``
Header reads back wrong            7      unchanged        ``n``            valid, 0
Header word found set              6      unchanged        0                0
Record word ``k`` found set        6      unchanged        ``k - 1``        0
CRC word found set                 6      unchanged        ``n``            0
More than 1,022 valid entries      3      unchanged        1,022            0
=================================  =====  ===============  ===============  ==================

A rejected FUSE_PROGRAM changes neither register. A core reset during a programming returns both
to 0, and FUSE_STATUS then shows the power-up load, which finds the array blank (error 0, records 0)
unless the header had already been written.

Online transparent test
-----------------------

The online test checks the memories in mission mode without disturbing the functional logic. It
runs on the collars selected by ONLINE_MASK, in repaired mode (through the repair steering), while
the functional ports stay open.

Online registers and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===============  ======  ===========  ==========================================================
Offset   Name             Access  Reset        Fields
=======  ===============  ======  ===========  ==========================================================
0xD00    ONLINE_CTRL      RWS     0x0004_0010  [15:0] rate (idle cycles between word tests of a collar), [23:16] steal threshold in cycles, [24] mode (0 transparent test, 1 scrub, see `In-field scrubbing`_)
0xD04    ONLINE_MASK_LO   RWS     0            collars 0 to 31
0xD08    ONLINE_MASK_HI   RWS     0            collars 32 to 63
0xD0C    ONLINE_STATUS    RO      0            [0] active, [1] error, [7:2] first failing collar, [31:16] completed passes, summed over collars, saturating
=======  ===============  ======  ===========  ==========================================================

ONLINE_START latches the shadows and enables the test on the masked collars that the build has.
It is rejected while the command path is busy, while a fuse load or programming runs, and while
online test is already enabled. ONLINE_STOP ends it: each collar finishes the word it holds, restore
included, and then releases the port. ONLINE_STOP while the test is not running has no effect.
While online test is enabled (from ONLINE_START until every collar has released after ONLINE_STOP),
RUN, KEYON, REPAIR_APPLY, FUSE_PROGRAM and FUSE_LOAD are rejected, and FIFO_CLEAR, ABORT and
ONLINE_STOP are taken. STATUS bit 6 shows it enabled. ONLINE_START clears the error, the first
failing collar and the pass count, and each enabled collar clears its own window figures, which
stay readable after ONLINE_STOP.

The collar window (see `Collar window`_) shows per collar its passes, the address of its first
error and its last signatures.

Word test
~~~~~~~~~

Each enabled collar walks its logical words in binary order, 0 to ``depth - 1``, and starts again.
Every ONLINE_START begins the walk at word 0. One word test is four accesses through the repair
steering: read the word into the save register, write its inverse, read it and compare with the
inverse that was written, write the save register back. The inverse write waits for the first
read's data, so a word test takes at least ``read_lat + 4`` cycles. Between word tests the collar
waits ``rate`` idle cycles, counted from the restore to the next first read. An error is a second
read that differs from what the inverse write wrote, with every functional write merged since.
The first error sets the collar's error flag, INT_ONLINE_ERR and ONLINE_STATUS, and the collar goes
on testing.

At the end of each pass the collar also compares two MISRs (32 bits, polynomial
``x^32 + x^22 + x^2 + x + 1``, folded over the word in 32-bit slices) that it accumulates over the
pass, one over the values it expected from each second read and one over the values it read. Each
starts at 0 at word 0 of the pass and takes one step per word: ``m' = (m << 1) ^ (m[31] ?
0x0040_0007 : 0) ^ f``, where ``f`` is the XOR of the word's 32-bit slices (the last one padded with
zeros). A mismatch is an error at address ``depth``. ``online_pass`` and the pass count advance at
the end of every pass, with or without an error.

Holding a word
~~~~~~~~~~~~~~

The word is held from the cycle its first read reaches the macro through the cycle its restore write
reaches the macro, both included. The inverse write and the restore take their data from the save
register in the cycle they reach the macro.

* A functional write to the held word anywhere in the window, including the cycle of the first read,
  the cycles that read is in flight and the restore cycle, is merged into the save register in order
  with its byte enables (its lane enables on an ECC collar) and does not reach the macro. A write in
  the restore cycle is merged into the restore data.
* A functional read of the held word returns what a plain macro would return in that cycle: the
  original value with every earlier functional write applied and no later one, with the collar's
  read latency, also in the restore cycle. On an ECC collar that value is then decoded (see
  `Online test on an ECC collar`_).
* The second read is compared with the inverse that was actually written, so a write merged after
  the inverse write raises no error.

Port sharing
~~~~~~~~~~~~

The engine takes idle cycles first. When an access of the engine has been blocked by functional
traffic for the steal threshold in cycles, it takes the port while a functional request waits. The
blocked count belongs to one access and starts at 0 in the first cycle in which that access is
wanted, so a write-back that a functional write drops passes none of its blocked cycles to the
next scrub read. A steal closes the port to functional traffic for one cycle, a run of steals lasts at most two
cycles, and a new run starts only when no functional access is left waiting from the last one, so a
functional access presented in cycle ``t`` is accepted no later than cycle ``t + 2``. No functional
access is accepted in a cycle in which the engine uses that port. No functional data is corrupted.

On a 1R1W collar the engine takes one port at a time. A functional read and write of the same
address presented in one cycle are accepted together, in the same cycle. A read and a write of the
same address presented in consecutive cycles are accepted in presented order, never the later one
first. Steals are counted over both ports jointly: once an access waits because of a steal, no
further steal is made on either port until every waiting functional access is accepted. Accesses to
different addresses may be accepted in either order.

A core reset during a held window can leave that one word inverted. This is allowed because the
functional logic is reset by the same ``rst_n``. A system that keeps memory contents over a core
reset must first stop the online test (ONLINE_STOP, then wait for STATUS ONLINE_ACTIVE low) and then
assert ``rst_n``.

A RUN or KEYON is rejected while online test is enabled.

Online test on an ECC collar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The online test works on stored codewords. The save register is ``W`` bits wide, the inverse write
inverts all ``W`` stored bits, and the signatures run over stored bits as on any collar.

* The first read of each word is decoded. The save register takes it with its correctable lanes
  corrected, so the inverse write, the second read's compare and the restore all use the corrected
  codeword. A lane that a functional write has merged since the window opened keeps the merged
  codeword, as on any collar.
* An uncorrectable lane is saved as read. A first read that misreads two bits of a lane therefore
  has them written back by the restore (a listed known issue).
* The second read is compared on stored bits with the inverse that was written. It is not decoded.
* A functional write to the held word is encoded first and merged into the save register lane by
  lane, with its lane enables (every lane on a whole-word collar). An armed injection is taken by
  such a write as by any other.
* A functional read of the held word is decoded like any read and counts in the functional record.
  It decodes what the held-word select returns (see `Holding a word`_). Until the first read's data
  has reached the save register, the lanes that no functional write has merged come from the macro
  with their stored bits. After that every lane comes from the save register, where the first read
  has already corrected its correctable lanes. A lane that the first read corrects therefore reports
  a corrected error to a functional read of the first kind and none to one of the second.

A first read that has a corrected or uncorrectable lane is an online ECC error. The first read is
decoded as the macro returned it, whatever functional writes merge into the save register.

* It goes into the collar's online record and online counts by the rules of
  `Error records and counts`_, never into the functional ones, and it never sets INT_ECC_UE or
  INT_ECC_CE.
* It is an online error of the collar. It sets the collar's error flag (window ONLINE_STATE bit 1)
  and ONLINE_STATE bit 2, and ONLINE_STATUS error and first failing collar include it.
  INT_ONLINE_ERR is set once per collar per ONLINE_START, at the collar's first online error of any
  kind.
* ONLINE_ERROR keeps the address of the first compare or signature error and is not set by an
  online ECC error.

The memory of an ECC collar must be written, by the key-on test or by software, before online test
starts on it. Words that were never written hold arbitrary bits, and their first reads can report
online ECC errors. A core reset inside a hold window can leave the word inverted in all ``W`` stored
bits, and every lane of it then reads uncorrectable (see `The code`_).

In-field scrubbing
------------------

Scrubbing removes correctable errors from the memories of ECC collars while the functional logic
runs, before a second error in the same lane makes the word uncorrectable. It is the second mode of
the online engine. It uses the same collar engine, save register, mask, rate, steal threshold and
port sharing as the transparent test (see `Port sharing`_), and no other path to the macro.

Mode and start
~~~~~~~~~~~~~~

ONLINE_CTRL bit 24 selects the mode: 0 for the transparent test, 1 for scrubbing. ONLINE_START
latches it with the rate, the threshold and the mask, and one mode runs at a time. To change mode,
software issues ONLINE_STOP, waits for STATUS ONLINE_ACTIVE low, writes ONLINE_CTRL and issues
ONLINE_START again.

Scrubbing runs only on ECC collars. An ONLINE_START in scrub mode whose mask selects a collar of
the build without ECC is rejected as a command (``pslverr`` on the APB, the error bit on the TAP,
ERR_APB_CMD_REJECTED or ERR_TAP_CMD_REJECTED) and starts nothing. Mask bits of collars that the
build does not have are dropped when written, as in the transparent test. Every other rule of
`Online registers and commands`_ holds in both modes. In particular ONLINE_STOP lets each collar
finish the word it is scrubbing, its write-back included, and then release the port.

Word scrub
~~~~~~~~~~

The patrol walks each enabled collar's logical words in binary order, 0 to ``depth - 1``, and
starts again, through the repair steering. Every ONLINE_START begins the patrol at word 0, and the first scrub read is wanted ``rate + 1``
cycles after the collar sees its enable rise. One word scrub goes as follows.

1. The scrub read reaches the macro in cycle ``t``, by the rules of `Port sharing`_.
2. Its data reaches the save register in cycle ``t + read_lat``, decoded like the first read of a
   word test: correctable lanes are saved corrected and uncorrectable lanes as read.
3. The cycle after that is the word's write-back slot. If the word has lanes to write back (below),
   the collar writes them in that cycle, or as soon after it as port sharing lets it. No functional
   write is accepted on that port in the cycle of the write-back.
4. The collar then waits ``rate`` cycles, counted after the slot, or after the write-back or its
   drop when that came later, and the next scrub read is wanted in the cycle after.

Without functional traffic a word scrub therefore takes ``read_lat + 2 + rate`` cycles, whether or
not it writes back. A word scrub uses the port for one cycle, or two with a write-back.

Scrub mode never diverts a functional write. A functional write to the word being scrubbed is
written to the macro (or to the spare row or word CAM that serves the word) in the cycle it is
accepted, and a functional read of it reads the macro and is decoded as usual, with no held-word
select. The macro therefore always holds the latest functional data, and no functional write is
ever kept only in flops.

The write-back lanes are the lanes that the scrub read corrected, less every lane written by a
functional write to the word that was accepted from cycle ``t`` on. The write-back writes those
lanes' stored bits from the save register, with lane enables for exactly those lanes, and through
the repair steering like any other write. A lane that decoded clean or uncorrectable is never
written, so a misread is never made permanent and an uncorrectable lane stays as stored for
software to read.

A whole-word collar writes every lane. It writes a word back only when the scrub read corrected at
least one lane, found no uncorrectable lane, and no functional write to the word has been accepted
from cycle ``t`` on. A word with both a corrected and an uncorrectable lane is left as stored and
reported.

A word is being scrubbed from cycle ``t`` through the cycle in which its scrub ends. A scrub ends
in cycle ``t + read_lat`` when there is nothing to write back, in the cycle of its write-back, or
in the cycle in which a functional write takes its last lane out of a pending write-back. A
write-back never takes an armed injection.

A pass ends when the scrub of patrol word ``depth - 1`` ends. ``online_pass`` and the pass counts
advance as in the transparent test. Scrubbing keeps no signatures, so ONLINE_EXP and ONLINE_OBS read
0 and ONLINE_ERROR stays invalid after a start in scrub mode.

Demand scrub
~~~~~~~~~~~~

Each ECC collar has a demand queue of four logical word addresses. In the cycle in which a
functional read's response with the corrected flag is presented on ``func_rsp``, on a collar whose
online engine is enabled in scrub mode (from the cycle in which the collar sees its enable rise
until its enable falls), the read's address is handled as follows.

* It is ignored if it equals an address in the queue at the start of that cycle, or the word being
  scrubbed in that cycle.
* Otherwise, if the queue holds four addresses at the start of that cycle, it is dropped and the
  drop is counted.
* Otherwise it is added at the tail.

A read whose response has the corrected flag counts here whatever its other lanes returned, so a
response with both flags is also handled.

The engine chooses the next word in the cycle before the one in which it starts wanting a scrub
read, on the queue as it stands at the end of that cycle (an address added in that cycle counts).
It takes the queue's head when the queue holds an address and the previous word scrub since
ONLINE_START was a patrol word (or there was none), and otherwise the next patrol word. So when demand and patrol words
are both pending they alternate, one word each. The head stays in the queue until its scrub read
reaches the macro, and leaves it in that cycle. A demand scrub does not move the patrol on.

Without functional traffic, a pass with a demand word chosen after every patrol word takes twice
the pass time of `Pass time`_, because both kinds of word scrub take the same cycles. A stuck cell
that every functional read finds again can therefore at most halve the patrol's pace. Functional
traffic adds at most one cycle for each cycle in which the collar accepts a functional access on
the port that the engine is waiting for.

The queue is emptied by ONLINE_START, by ONLINE_STOP once the collar has released the port, and by
the core reset.

Reporting
~~~~~~~~~

A scrub read with a corrected or uncorrectable lane is an online ECC error. It goes into the
collar's online record and online counts by the rules of `Error records and counts`_, as a first
read of a word test does, and never sets INT_ECC_UE or INT_ECC_CE.

In scrub mode a corrected lane is expected, so it is only counted and recorded. The first scrub read
with an uncorrectable lane after ONLINE_START sets the collar's error flag (ONLINE_STATE bits 1 and
2), ONLINE_STATUS error and first failing collar, and INT_ONLINE_ERR. Corrected events before it do
not use up that interrupt, and later uncorrectable events do not raise it again until the next
ONLINE_START.

Each ECC collar counts in its window, saturating at 65,535:

==  ==================  ======================================================================
r   Name                Meaning
==  ==================  ======================================================================
55  SCRUB_WRITEBACKS    [15:0] write-backs made since ONLINE_START, patrol and demand.
56  SCRUB_DEMANDS       [15:0] demand word scrubs ended since ONLINE_START.
57  SCRUB_DROPS         [15:0] demand addresses dropped at a full queue since ONLINE_START.
==  ==================  ======================================================================

ONLINE_START clears the three counts together with the other online figures, and they stay
readable after ONLINE_STOP. ONLINE_STATE bit 3 shows the mode latched by the last ONLINE_START (1
scrub). A collar without ECC reads 0 in words 55 to 57 and in bit 3.

Pass time
~~~~~~~~~

A pass takes ``depth x (read_lat + 2 + rate)`` cycles without functional traffic and without
demand words, counted from one scrub read of patrol word 0 to the next. It does not depend on how
many words are written back. (The end of a pass moves by one cycle with the last word's
write-back, so the pass time is counted between its starts.) At the highest rate (``rate`` 0) the ECC collars of the default build
take:

======  =============  =======  ==========
Collar  Words x bits   Latency  Pass time
======  =============  =======  ==========
0       4096 x 72      2        16,384
1       4096 x 72      2        16,384
4       2048 x 39      1        6,144
6       1024 x 72      2        4,096
7       1024 x 39      1        3,072
======  =============  =======  ==========

The first pass after ONLINE_START also takes the cycles that the enable needs to reach the collar.

Resets and ordering
~~~~~~~~~~~~~~~~~~~

A core reset at any point of a word scrub loses no functional write and leaves every stored
codeword as the functional writes and any write-back made before the reset left it, because scrub
mode holds nothing functional only in flops. A corrected lane whose write-back had not been made
keeps its error until a later scrub. The queue, the counts and the engine state are cleared by the
reset.

On a 1R1W collar the scrub read uses the read port and the write-back the write port, never both in
one cycle. A functional write accepted in the cycle of the scrub read takes its lanes out of the
write-back, and the scrub read returns the old value (read first). A functional read accepted in
the cycle of a write-back returns the value before it.
