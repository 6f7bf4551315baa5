==========================================
Talitha-DMC Interface Specification
==========================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

Talitha-DMC is a DDR4-3200 memory controller for one 72-bit channel of up to
two ranks of x8 devices (nine devices a rank, 16 banks in four bank groups a
rank). Four AXI4 slave ports of 256 bits share the channel. The controller and
the DFI run on one clock (``clk``, 400 MHz) at a 1:4 frequency ratio, so one
controller cycle carries exactly one BL8 burst. That burst is called a line: 64
data bytes, two 256-bit AXI beats, plus eight bytes of ECC lane.

Every AXI burst is split into line requests. Admission grants at most one line
a cycle from the ports, the patrol scrubber and the retention profiler, and its
order is the memory order. Granted lines are mapped to DRAM coordinates, looked
up in the region table and queued in a 48-entry reordering scheduler that issues
ACT, PRE, CAS and maintenance commands to the DFI. Data is coded per address
region with Hsiao SEC/DED, per-byte inversion or 64-bit inversion with SEC.

The APB4 register file runs on its own clock (``pclk``). Every register lives
in the core domain behind a clock-domain bridge.

Ports
=====

The top level is ``tdmc_top``. Its parameters are listed below. The defaults
are the product; other values exist for formal proofs only.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``ENTRIES``
     - 48
     - Scheduler queue entries
   * - ``RANKS``
     - 2
     - Ranks supported
   * - ``BANKS``
     - 16
     - Banks per rank

The ports are listed below. AXI signals are arrays indexed by port
(``s_axi_awaddr[p]`` belongs to port ``p``). Every DFI signal carries four
phases concatenated, with phase ``k`` in bits ``[k*W +: W]`` for a per-phase
width ``W``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Core clock and synchronous active-low core reset
   * - ``s_axi_aw*``
     - in/out
     - per AXI4
     - Write address: id (6), addr (36), len (8), size, burst, lock (1),
       cache, prot, qos, region, valid, ready
   * - ``s_axi_w*``
     - in/out
     - per AXI4
     - Write data: data (256), strb (32), last, valid, ready
   * - ``s_axi_b*``
     - in/out
     - per AXI4
     - Write response: id, resp, valid, ready
   * - ``s_axi_ar*``
     - in/out
     - per AXI4
     - Read address, as write address
   * - ``s_axi_r*``
     - in/out
     - per AXI4
     - Read data: id, data (256), resp, last, valid, ready
   * - ``pclk``, ``presetn``
     - in
     - 1
     - APB clock and synchronous active-low APB reset
   * - ``paddr`` ... ``pslverr``
     - in/out
     - APB4
     - Register slave: paddr (12), psel, penable, pwrite, pwdata (32),
       pstrb (4), pprot, prdata (32), pready, pslverr
   * - ``dfi_address``
     - out
     - 4 x 18
     - DDR4 address, with RAS_n, CAS_n and WE_n on bits 16, 15 and 14
   * - ``dfi_bank``, ``dfi_bg``
     - out
     - 4 x 2
     - Bank and bank group
   * - ``dfi_act_n``
     - out
     - 4 x 1
     - Activate
   * - ``dfi_cs_n``, ``dfi_cke``, ``dfi_odt``
     - out
     - 4 x 2
     - Per rank ``r`` at bit ``k*2 + r``
   * - ``dfi_reset_n``
     - out
     - 4 x 1
     - DRAM reset
   * - ``dfi_dram_clk_disable``
     - out
     - 4 x 1
     - DRAM clock stopped (self-refresh)
   * - ``dfi_wrdata_en``
     - out
     - 4 x 1
     - Write data enable
   * - ``dfi_wrdata``
     - out
     - 4 x 144
     - Two beats a phase, ``{beat_odd, beat_even}``
   * - ``dfi_wrdata_mask``
     - out
     - 4 x 18
     - Write DBI_n pin value of each beat and lane. Bits 8 to 0 of a phase
       carry lanes 8 to 0 of the even beat and bits 17 to 9 those of the odd
       beat, as for the data.
   * - ``dfi_wrdata_cs_n``, ``dfi_rddata_cs_n``
     - out
     - 4 x 2
     - Rank of the data phase
   * - ``dfi_rddata_en``
     - out
     - 4 x 1
     - Read data enable
   * - ``dfi_rddata``
     - in
     - 4 x 144
     - Read data, two beats a phase
   * - ``dfi_rddata_valid``
     - in
     - 4 x 1
     - Read data valid
   * - ``dfi_rddata_dbi``
     - in
     - 4 x 18
     - Read DBI_n pin value of each beat and lane, in the bit order of
       ``dfi_wrdata_mask``
   * - ``dfi_init_start``, ``dfi_init_complete``
     - out, in
     - 1
     - DFI initialization handshake
   * - ``dfi_phymstr_*``
     - in/out
     - DFI 4.0
     - PHY master request, cs_state (2), state_sel, type (2), ack
   * - ``dfi_phyupd_*``
     - in/out
     - DFI 4.0
     - PHY update request, type (2), ack
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - out, in
     - 1
     - Controller update handshake
   * - ``irq``
     - out
     - 1
     - Interrupt, level, core domain

Lines, beats and lanes
----------------------

A line address is the AXI address shifted right by six. Line bit ``i`` of the
512 data bits is bit ``i mod 8`` of byte ``i/8``. DRAM beat ``b`` (0 to 7)
carries line bytes ``8b`` to ``8b+7`` on byte lanes 0 to 7, and lane 8 is the
ECC lane. AXI beat 0 of a line holds bytes 0 to 31, which are DRAM beats 0 to
3. Within a 72-bit beat, lane ``i`` occupies bits ``[8i+7:8i]``. A burst is
sequential from the column aligned to eight.

Clocks and resets
=================

The core domain (``clk``) holds the AXI ports, every controller unit, every
register and the DFI. The APB domain (``pclk``) holds only the APB4 slave and
one side of the bridge. The two clocks are asynchronous. Each domain has its own
synchronous active-low reset.

A core reset alone returns every register, queue and DFI output to its reset
value (``dfi_reset_n`` low, CKE low), drops every AXI transaction in flight
without a response, and holds every AXI ready low until initialization
completes again. While the core domain is in reset, an APB access completes with
PSLVERR and no effect. A core reset of any length, even shorter than one
``pclk`` period, that overlaps an APB access whose request the APB side has
passed to the core ends that access with PSLVERR. The register it addressed
holds its reset value afterwards, because the core reset resets it.

An APB reset alone resets only the APB side. An access abandoned by an APB
reset is performed at most once. It is performed when its request had reached
the core side before ``presetn`` was asserted, and not performed otherwise, so
software that needs to know reads the register back. The first access after
either reset completes normally, and no access is replayed or invented by a
reset of either side.

Until ``presetn`` has been asserted once, the APB side can hold any state. It
shows the core side a request only while PSEL is asserted, so an unreset APB
side on an idle bus never reaches the registers. The APB reset that follows
brings both reset handshakes to a known state without a core reset.

The outcomes of an access that meets a reset are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - core reset after the APB side has passed the access's request to the
       core
     - PSLVERR. The access was either not performed, or performed and then
       undone by the reset. When the acknowledge reached the APB side before
       the reset status did, the normal response is returned, and the
       register still holds its reset value afterwards.
   * - access started while the core domain is held in reset
     - PSLVERR after eight ``pclk`` wait states, no effect
   * - access started within about three ``pclk`` cycles after a core reset
       shorter than the synchronizer delay
     - PSLVERR, no effect, because such a reset cannot be told apart from one
       in mid-access
   * - core reset before the APB side has passed the access's request to
       the core (the previous access still ending)
     - the access waits until the APB side has seen the core leave reset,
       then is performed once and completes normally
   * - access started after the APB side has seen the core leave reset
     - performed once, completes normally
   * - APB reset during an access
     - the response is lost. The access is performed once if the core side
       took the request before it saw the APB reset status, otherwise not at
       all, and it is never replayed.

Writes to a read-only register complete with OKAY and no effect. PADDR bits 1
and 0 and PPROT are ignored. A W1C or W1S write in the same cycle as a new
event keeps the new event.

The controller needs no clock relation between the domains. An APB access takes
about two ``pclk`` and four ``clk`` cycles for the synchronizers plus the APB
setup and access phases.

AXI ports
=========

Transactions
------------

Each port accepts INCR, WRAP and FIXED bursts of every size from one byte to 32
bytes, narrow and unaligned starts included. It holds up to 16 read and 16
write transactions, and accepts the next once the last R beat or the B of an
earlier one is waiting at its output, so up to 18 reads and 17 writes can be
unanswered on AXI. A burst is split into line requests: one a line for
INCR and WRAP, one a beat for FIXED. Reads and writes form two independent
streams, reads in AR order and writes in AW order. A write line enters its
stream once its W data is in the port's buffer, and reads never wait behind
writes.

A WRAP burst whose wrap returns into its first line accesses that line twice,
once for the beats before the wrap and once for those after it (a WRAP of four
32-byte beats at 0x60 makes three line accesses). A port accepts W beats only
for a burst whose AW it has accepted. A master that
presents W before AW therefore waits until the AW handshake, which AXI permits.

A write line with every strobe set is a full-line write. A line with some
strobes set is a partial write, which the controller performs as a
read-modify-write (RMW) because DDR4 write DBI excludes the data mask. A line
with no strobe set makes no access.

Responses
---------

R beats of one ID leave in AR order. Transactions with different IDs return as
soon as their data is ready and may interleave at line boundaries. A port returns
one R beat a cycle while RREADY is high. RVALID of a line's first beat rises two
cycles after the line's read result reaches the port, when the line is next in
its ID order and the port has no other R beat waiting (measured by ``make -f
dv/unit/port/unit.mk run``). B responses
of one ID leave in AW order. The response codes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Response
   * - normal access
     - OKAY
   * - legal exclusive read
     - EXOKAY on every beat
   * - exclusive write whose reservation holds
     - EXOKAY, performed
   * - exclusive write whose reservation does not hold
     - OKAY, not performed
   * - read line uncorrectable or contradicted
     - SLVERR on both beats of the line, data undefined
   * - partial write whose merge read is uncorrectable or contradicted
     - SLVERR on the burst's B, line unchanged
   * - line beyond the configured capacity
     - DECERR, no DRAM access
   * - line of a rank taken offline
     - SLVERR, no DRAM access
   * - INCR crossing 4 KB, WRAP length not 2, 4, 8 or 16, WRAP address not
       aligned to the size, AxSIZE above 5, or AxBURST 3
     - SLVERR on every beat or on B, no DRAM access
   * - exclusive access of illegal size or alignment
     - performed as a normal access, OKAY

A burst's B carries the worst response of its lines, in the order DECERR,
SLVERR, OKAY. EXOKAY is given only for a successful exclusive write.

Completion
----------

A full-line write completes when it is admitted. Its B may therefore leave
before the data reaches the DRAM, and every later access to the line is ordered
behind it by the chain. The port holds a full line's completion for eight cycles
after the line handshake, which is when a DECERR or SLVERR answer from admission
is known at the latest. A partial write completes when
its merge is done. A read line completes when its decoded data is in the port's
read buffer. B leaves when every line of its burst has completed. Admission
happens in a finite time after the request regardless of traffic on other ports,
within the quotas and rates of section 9.

Exclusive access
----------------

Each port has four reservations, each a 128-byte aligned block with an AXI ID.
An exclusive access is legal when its total size is a power of two up to 128
bytes, its address is aligned to that size and its length is at most 16. A
legal exclusive read sets its ID's reservation when its first line is admitted,
replacing an older reservation of that ID, else taking a free one, else the
oldest. Every write line admitted from any requester, scrub write-backs
excepted, clears every reservation of every port that overlaps it, in the cycle
it is admitted. An exclusive write is resolved in the cycle its first line is
admitted: it succeeds when its port holds a reservation for its ID and block.
The lines of one exclusive write are admitted back to back, so no other write
can fall between them.

Memory order and shared resources
=================================

Admission is the single ordering point, and its order is the memory order.
Every read returns, for each byte, the data of the last write admitted before
it, across all ports. A read never returns data from a write admitted after it.
Admission order between requests of different ports, and between the read and
write streams of one port, is free: it depends on arbitration, tokens and
quotas. The outcomes wherever requests meet on one line or resource are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Reads and writes from different ports to one line
     - Performed in admission order. Each read sees every write admitted before
       it and none after.
   * - Read and write of one port to one line
     - AXI orders no read against a write, so the result depends on admission
       order. A read admitted after the write's line sees the write.
   * - Two writes to one line
     - The later admitted wins for every byte it writes.
   * - Partial write racing a read of the line
     - In admission order. A read admitted before the partial write sees the
       old line. A read admitted after sees the merged line, or SLVERR when the
       merge read was uncorrectable (the line is unchanged and still reads as
       uncorrectable).
   * - Partial writes racing each other
     - Each merges into the line left by the write admitted before it.
   * - Exclusive pair with a write between
     - A write from any port admitted between the exclusive read and the
       exclusive write of an overlapping block makes the exclusive write fail.
   * - Scrub against a port write
     - A port write admitted after the scrub waits for the scrub's write-back.
       A port write admitted before the scrub is read and rewritten by it with
       the port's data. The port's data is never lost.
   * - Region changed with traffic in flight
     - A request keeps the attributes it was admitted with, for its write and
       for its read decode. Data written under the old attributes and read
       under the new ones decodes under the new ones, which is not the data
       written: firmware must copy or scrub a region whose mode it changes.
   * - Rank taken offline with traffic queued
     - Requests already admitted complete normally. New port requests get
       SLVERR, scrub requests to the rank are skipped.
   * - Two masters on the same queue entries
     - Quotas of section 9 decide. A port below its reservation always gets an
       entry within the time its requests take to drain.

The queue keeps a chain for each line. A request that finds an earlier request
to the same line still queued or in the admission pipeline waits until that
request has issued its final command: the write CAS for a write, an RMW or a
scrub write-back, the read CAS for a read, or the read result when an RMW is
cancelled or a scrub needs no write-back. Section 13 lists what the ordering
models check.

Address map and regions
=======================

Mapping
-------

Each coordinate bit of the DRAM address (rank, two bank-group bits, two bank
bits, 17 row bits and seven line-column bits) takes one line-address bit named
by its field in the MAP registers. A select value of 30 or more gives 0. With
GEOM.BANK_HASH set, the bank group is XORed with row bits 1 and 0 and the bank
with row bits 3 and 2. The line column is the DRAM column divided by eight.
Firmware must select every line-address bit below the capacity exactly once.
The reset map puts line-address bits 1 and 0 on the bank group, so consecutive
lines alternate bank groups, then 8 to 2 on the column, 10 and 9 on the bank, 27
to 11 on the row and 28 on the rank.

The capacity is ``2^(TWO_RANKS + 4 + ROW_W + COL_W - 3)`` lines. A line at or
above it gets DECERR without a DRAM access.

Regions
-------

Sixteen regions are address ranges at 4 KB granularity. Region ``n`` matches a
line when it is enabled and ``BASE <= page <= LIMIT``, where page is the AXI
address shifted right by twelve. The lowest-numbered matching region wins. A
line in no region takes REGION_DEFAULT and region index 16. A region has a cell
polarity (true or anti) and a coding mode. Mode value 3 is reserved and codes as
SEC/DED. Attributes are looked up at admission and travel with the request to
its read result.

Data coding
===========

Notation
--------

Per byte lane, D is the data byte, S the byte held in the cells, and B and R
the bytes on the bus for write and read. With write DBI on, the device stores B
when write DBI_n is 1 and the inverse of B when it is 0. With read DBI on, the
device drives R as the inverse of S with DBI_n 0 when S has more than four
zeros, otherwise S with DBI_n 1. With DBI off in a direction, B equals S or R
equals S, and a read DBI_n pin is ignored.

The weak value is 1 in true-cell regions and 0 in anti-cell regions. A coding
unit is inverted only when it holds strictly more weak values than half, so a
byte with exactly four ones is stored as it is.

Modes
-----

The three modes are listed below. F is the inversion flag.

.. list-table::
   :header-rows: 1
   :widths: 18 34 22 26

   * - Mode
     - Stored data and ECC lane
     - Write DBI_n
     - Read decode
   * - Hsiao SEC/DED (0)
     - S = D. ECC lane bit r is check bit r of the beat.
     - DDR4 rule on all nine lanes
     - Undo DBI, syndrome, correct one, detect two
   * - Per-byte inversion (1)
     - F_i is set when byte i holds more than four weak values, and
       S_i = D_i xor F_i. ECC lane bit i is F_i.
     - Data lanes from the region (true 0, anti 1), ECC lane by the DDR4 rule
     - D = R when F xor DBI_n is 1, else the inverse of R
   * - 64-bit inversion with SEC (2)
     - F is set when the beat's 64 data bits hold more than 32 weak values,
       and S = D xor F. ECC lane bit 0 is F, bits 7 to 1 are SEC check bits 0
       to 6 over F and S.
     - Data lanes from the region, ECC lane by the DDR4 rule
     - Undo DBI, SEC over 72 bits, D = S xor F

The DDR4 rule inverts a lane and drives DBI_n 0 when the byte has more than
four zeros. With write DBI off, every DBI_n is 1 and the bus carries S.

With read DBI off, the read path takes R = S, infers each data lane's DBI_n from
the region (0 for true-cell, 1 for anti-cell), applies the inversion the device
would have applied and decodes as above, which gives D = S xor F. The ECC lane is
not polarity coded in any mode.

In per-byte inversion with read DBI on, a data lane whose read DBI_n contradicts
its region is a detected error (contradiction). In a true-cell region that is
DBI_n 1 with more than four ones on the bus. A stored byte with exactly four
ones legitimately returns DBI_n 1. In an anti-cell region it is DBI_n 0.

The cells hold S whatever the write DBI setting. A line whose cells still hold
what was written therefore reads back the same data, clean, under either read
DBI setting, whichever write DBI setting it was written under. Cells that hold
no coded line, such as a line never written since power-up, have no defined
data or status, and in per-byte inversion their status can depend on the read
DBI setting. An anti-cell line of zeros, for example, reads as clean
zeros with read DBI off and as contradicted with read DBI on. A partial write
rewrites the whole line. Its bytes without a strobe take the data the merge
read decoded under the read DBI setting of that read and are coded afresh, so
the line then reads clean under either setting.

Hsiao code
----------

Check bit ``r`` is the XOR of the data bits ``j`` whose column value has bit
``r`` set. The column of data bit ``j`` is given below (hexadecimal, eight a
row, data bits 0 to 63). The column of check bit ``r`` is ``1 << r``. The 56
weight-3 columns come first in lexicographic order of their set bit positions,
lowest bit first, then the eight rotations of ``1f``, which gives every row a
weight of 26.

.. code-block:: text

   j  0- 7:  07 0b 13 23 43 83 0d 15
   j  8-15:  25 45 85 19 29 49 89 31
   j 16-23:  51 91 61 a1 c1 0e 16 26
   j 24-31:  46 86 1a 2a 4a 8a 32 52
   j 32-39:  92 62 a2 c2 1c 2c 4c 8c
   j 40-47:  34 54 94 64 a4 c4 38 58
   j 48-55:  98 68 a8 c8 70 b0 d0 e0
   j 56-63:  1f 3e 7c f8 f1 e3 c7 8f

The syndrome is the stored check byte XOR the check byte recomputed from the
stored data. A zero syndrome is clean. A syndrome equal to a data column
corrects that bit, and a syndrome of weight one names a check bit, both
reported as corrected. Every other syndrome is uncorrectable.

SEC Hamming code
----------------

The 65 information bits are F (information bit 0) and stored data bit ``j``
(information bit ``1 + j``). Check bit ``r`` is the XOR of the information bits
whose column has bit ``r`` set. The columns are below (hexadecimal, seven-bit
values, information bits 0 to 64), the 21 weight-2 values, the 35 weight-3
values and the first nine weight-4 values, each group in lexicographic order
of their set bit positions, lowest bit first.

.. code-block:: text

   i  0- 7:  03 05 09 11 21 41 06 0a
   i  8-15:  12 22 42 0c 14 24 44 18
   i 16-23:  28 48 30 50 60 07 0b 13
   i 24-31:  23 43 0d 15 25 45 19 29
   i 32-39:  49 31 51 61 0e 16 26 46
   i 40-47:  1a 2a 4a 32 52 62 1c 2c
   i 48-55:  4c 34 54 64 38 58 68 70
   i 56-64:  0f 17 27 47 1b 2b 4b 33 53

The syndrome is the stored check bits XOR the recomputed ones. Zero is clean. A
syndrome equal to an information column, or of weight one, corrects that bit
and is reported as corrected. Any other syndrome is uncorrectable. A double
error can be miscorrected in this mode, which is its known weakness.

Read status
-----------

A line's status is the worst of its eight beats, in the order contradiction,
uncorrectable, corrected, clean. The error log records the first beat with that
status and its syndrome: the Hsiao syndrome in SEC/DED mode, the SEC syndrome in
bits 6 to 0 in 64-bit inversion mode, and in per-byte inversion mode a mask of
the contradicted lanes.

Errors and interrupts
=====================

Outcomes
--------

Each error case and its outcome is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - single-bit error (SEC/DED, 64-bit SEC)
     - corrected, OKAY, logged as corrected, region counter, interrupt
   * - uncorrectable (SEC/DED double or worse, SEC syndrome matching no
       column)
     - SLVERR on the line's beats, logged, region counter, interrupt
   * - region contradiction (per-byte inversion, read DBI on)
     - SLVERR, logged, region counter, interrupt
   * - RMW merge read uncorrectable or contradicted
     - write phase cancelled, the line keeps its old and still detectable
       content, B SLVERR, logged, region counter, interrupt
   * - scrub read corrected
     - corrected line written back through the same entry, logged as
       corrected, region counter, interrupt
   * - scrub read uncorrectable
     - line unchanged, logged, region counter, interrupt
   * - address beyond capacity, offline rank, illegal burst
     - section 4.2, no DRAM access, not logged
   * - APB unmapped address, or core domain in reset
     - PSLVERR, no effect

Error log and counters
----------------------

Every corrected, uncorrectable or contradicted read result of any requester,
merge reads of partial writes and scrub reads included, is logged, counted and
raises its interrupt. Only the profiler's compare reads are left out. The error
log holds the first such result and stays until software writes 1 to
ERR_LOG.VALID. A further error while it is full sets ERR_LOG.OVERFLOW. Each
region (and the default attributes, index 16) has a counter of corrected
lines and one of uncorrectable or contradicted lines, saturating at 65535 and
cleared together by CNT_CLEAR.

Interrupts
----------

INT_STATUS has one bit a source, set on the event and cleared by writing 1.
``irq`` is high while any bit set in INT_STATUS is enabled in INT_ENABLE. The
sources are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Set when
   * - 0
     - CORR
     - a read result is corrected
   * - 1
     - UNCORR
     - a read result is uncorrectable
   * - 2
     - CONTRA
     - a read result is contradicted
   * - 3
     - PROF_DONE
     - the profiler finishes
   * - 4
     - INIT_DONE
     - initialization completes
   * - 5
     - SCRUB
     - the scrubber completes a pass
   * - 6
     - PHYMSTR
     - the PHY master interface is granted
   * - 7
     - PROF_INVALID
     - a profile run is marked invalid

Quality of service
==================

Admission grants at most one line a cycle. It has ten requesters: the read
stream and the write stream of each port, the scrubber and the profiler. The
head of a stream is the line it currently offers. Each port has two token
buckets that fill at RATE_GUAR and RATE_MAX (1/256 line a cycle) up to BURST
lines, a guaranteed bucket and a maximum-rate bucket. A grant of a port is
charged to its maximum-rate bucket, and to its guaranteed bucket when that
bucket held a line of tokens at the grant. A request costs one line and a
partial write two. Buckets start empty after reset, and a bucket counts only
once it holds a whole line of tokens.

Admission picks the requester of each cycle in the cycle before, among the
heads offered then, so every ready comes from a register and depends on no
request of its own cycle other than the valid. A line offered to an idle
admission is accepted one cycle after it is first offered at the earliest. The
head that follows an accepted line is not picked in the cycle of that
handshake, so a stream is accepted at most every other cycle, which is the
rate of one port's data channel at two beats a line. The later lines of an
exclusive write are the exception and follow their first line back to back. A
requester holds its head until it is accepted. The handshake is the
admission: the exclusive check, the reservation of an exclusive read, the
completion of a full-line write, the snoop and the memory order all count from
it. The quota, token and group tests below are made in the picking cycle, with
the quotas and buckets as that cycle's grant leaves them.

Every stream holds queue entries within its quota, a maximum and a
reservation. An entry counts against the stream that offered the request, from
the grant until the entry leaves the queue or the line is answered without one.
A partial write therefore counts against its port's write quota for its whole
life, although its first CAS is a read. The quotas and their reset values are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 36 18 18

   * - Stream
     - Maximum, reservation
     - Reset maximum
     - Reset reservation
   * - read stream of port ``n``
     - PORT_QUOTA.RD_MAX, PORT_QUOTA.RD_RES
     - 16
     - 4
   * - write stream of port ``n``
     - PORT_WQUOTA.WR_MAX, PORT_WQUOTA.WR_RES
     - 16
     - 4
   * - scrubber
     - 1, none
     - 1
     - 0
   * - profiler
     - PROF_CTRL.QUOTA, none
     - 8
     - 0

A stream below its maximum may take a free entry while it holds fewer entries
than its reservation. Any other take must leave free at least the unused
reservations of all streams, where a stream's unused reservation is its
reservation less the entries it holds, or 0. The quotas see an entry that the
scheduler frees three cycles later, and the entry of a line answered without
one in the cycle after the answer, so a stream may be refused for that long
after its count has fallen. A picked requester that is not accepted (its valid
is low or admission is held) and a discarded exclusive write line count as one
entry in the quota tests and as a charge in the token tests made in that
cycle. Because each direction has its own reservation,
the entries that one direction of a port holds never keep its other direction
from the entries reserved for it.

A port is a candidate when it has a head within its quota and a line of
maximum-rate tokens, so BURST 0 blocks the port at once, and RATE_MAX 0 once
the tokens in its maximum-rate bucket are spent. The
profiler is a candidate when it has a request within its quota. Candidates are
granted in the order of the groups below, first group first.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Group
     - Candidates
   * - 1
     - ports offering a head of class 3
   * - 2
     - ports whose guaranteed bucket is full
   * - 3, 4
     - candidates whose head belongs to the current or to the next batch,
       which take turns (section 9.1)
   * - 5
     - ports that hold a line of guaranteed tokens
   * - 6
     - every other candidate

A candidate belongs to the first group that fits it. The profiler belongs to
group 3 or 4 when its head matches a batch and to group 6 otherwise, so it
stands with the ports that hold only maximum-rate tokens. Within a group the
candidates take turns in port order, the profiler last: the first candidate
after the group's last winner goes first, and each group keeps its own turn.
The scrubber is granted only when no candidate requests and its one entry is
free. The later lines of an exclusive write follow their first line without
arbitration and without the token test, but they need a free entry within
their quota and are charged. A discarded exclusive write line costs neither
tokens nor a queue entry.

A guaranteed bucket is full when it holds BURST lines and RATE_GUAR is not 0.
A grant is charged to the buckets in the cycle after it, and a bucket is not
full in that cycle. A bucket that is full in the cycle of its grant still
keeps the refill of that cycle, so a port that is granted only while its
bucket is full is granted its whole rate. The guarantee is kept by the bucket. A bucket that is not
full loses no guaranteed tokens, so admission may serve the ports of the
current and next batch for as long as no other port's guaranteed bucket is
full. A full bucket puts its port ahead of every batch head, and a full port
with a head within its quota and a line of maximum-rate tokens is passed over
only for candidates of groups 1 and 2. When the guaranteed rates add up to at
most one line a cycle, each port that keeps a head within its quota is
therefore granted its guaranteed rate, less what class-3 heads take.

A head of a port that holds only maximum-rate tokens and matches neither
batch is in group 6. It waits while any candidate of groups 1 to 5 requests.
As its guaranteed bucket refills, the port moves to group 5 when the bucket
holds a line and to group 2 when it is full. With RATE_GUAR 0 the head waits
until its rank and direction become the current or next batch, or until no
other candidate requests. While the waiting stream holds fewer entries than
its reservation, the latter is certain under sustained load once every free
entry is held for unused reservations, because no stream above its
reservation can then take one.

A request's latency class is the larger of its port's DEF_CLASS and QOS_MAP
for its AxQOS. At admission only class 3 matters, through group 1 and the
port's choice of head. In the queue the class rises by one for every
ESCAL_TIME cycles the request waits, up to 3. An entry becomes urgent once it
has waited AGE_THRESH cycles. Neither count includes the cycles in which the
entry's rank is blocked for maintenance, so the entries that wait through a
refresh or ZQCS keep their class and urgency, and the rank's top-class
requests are served first after it. A top-class request that reaches the
queue while a REF of its rank waits for its grant can make that REF give way
(section 10.3), so that it does not pay a tRFC the rank does not yet need.
Urgent entries go first, oldest first. The age cap, the longest time an
entry may wait in the queue, is AGE_THRESH plus the margin given in section
10.5, not counting those cycles either.

Each cycle admission also gives the scheduler, for each port, the complete
full-line writes waiting in its write stream (head included), capped at
WR_MAX. The value is registered, so it is that of the previous cycle.

The guaranteed rates hold while another port floods the channel. With ports 1
to 3 at RATE_GUAR 32 (0.125 lines a cycle each), each offering 0.14 lines a
cycle of random full-line accesses over all banks at 70% reads, and port 0 at
the reset rates sending full-line row misses into one bank group of one rank as
fast as it is admitted, each of ports 1 to 3 completes at least 95% of its
guaranteed rate, with refresh running at the timing sets of both device
densities.

Batch preference
----------------

Admission prefers the requests that the scheduler can issue in its current CAS
batch or in the batch it runs next, so that batches grow longer than the eight
streams of the four ports would allow if they shared the queue evenly. The
scheduler reports the rank and direction of both batches on ``batch_hint``,
and admission matches the heads against the value of the cycle before the
grant, the cycle in which it picks the requester.

A head's rank is taken from the address map (section 6.1), in which the rank
bit is never hashed. For the batch match its direction is that of its first
CAS, so a read, a partial write and a profiler compare count as reads, and a
full-line write and a profiler fill count as writes. Each head has the level
given below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Level
     - Head
   * - 2
     - rank and direction equal those of the current batch
   * - 1
     - rank and direction equal those of the next batch but not the current
   * - 0
     - any other

Each port offers one of its two heads, chosen among those within their
stream's quota. A head of class 3 goes before one of a lower class, then the
head of higher level goes first, and heads equal in both are offered in turn
(the write stream first after reset, then the stream not granted last). The
offered head decides the port's group. A port whose head of class 3 is at its
quota offers its other head.

Heads of level 2 form group 3 and heads of level 1 group 4. The two groups
take turns: after a grant from the current batch's group a head of the next
batch goes first, and after a grant from the next batch's group a head of the
current batch. When only one of the two groups has a candidate it is granted,
and the turn stays with the other group. The current batch has the first turn
after reset.

Inside a direction phase the current and next batches are the two ranks of
the phase's direction (section 10.5.3), so the heads of level 2 and 1 are
all of that direction. Heads of the other direction are granted from groups
1, 2, 5 and 6 of section 9 within their quotas, until a batch of the other
direction is announced. With one rank the
next batch equals the current one inside a phase, and every head of the
other direction is of level 0 until the turn is announced.

The preference never admits a request without tokens and an entry, and it adds
no stage and no idle cycle to admission.

DRAM commands
=============

DFI phases
----------

Phase ``k`` of controller cycle ``n`` is DRAM clock ``4n + k``. ACT is placed in
phase 0, PRE and PREA in phase 1, RD and WR in phase 2 and every other command
(REF, MRS, ZQCS, ZQCL, SRE, SRX, power-down entry and exit) in phase 3. Command
encoding is DDR4: ``dfi_cs_n`` low selects a rank, ``dfi_act_n`` low is ACT with
the row on ``dfi_address[16:0]``, otherwise bits 16, 15 and 14 are RAS_n, CAS_n
and WE_n, bit 12 is BC_n (always 1), bit 10 is auto-precharge on RD and WR and
all-banks on PRE, and the column is on bits 9 to 0. MRS puts the MR number on
BG0, BA1 and BA0 and the value on bits 13 to 0. Phases without a command hold
every ``dfi_cs_n`` high.

Every DFI output has one register stage after the command is picked. For a
write CAS in DRAM clock ``c``, ``dfi_wrdata_en`` is high on the four
phases from ``c + TPHY_WRLAT`` and the data is on the four phases from
``c + TPHY_WRLAT + TPHY_WRDATA``. For a read CAS in clock ``c``,
``dfi_rddata_en`` is high on the four phases from ``c + TRDDATA_EN``, plus
RD_DBI_ADD while read DBI is active (section 10.7). The PHY
returns read data with ``dfi_rddata_valid`` on four consecutive phases, in
command order, starting on any phase at most 48 clocks after the first phase
of the burst's ``dfi_rddata_en`` (tphy_rdlat). The write path needs
TPHY_WRLAT + TPHY_WRDATA of at least 10 clocks. Read data that arrives with no
read outstanding is dropped. ODT is driven on the ranks selected by DFI_ODT for 6
clocks from a write CAS, and for a read from the CAS plus CL - CWL, with CL the
effective value of section 10.2.
``dfi_wrdata_cs_n`` and ``dfi_rddata_cs_n`` are low for the burst's rank on
exactly the phases on which ``dfi_wrdata_en`` or ``dfi_rddata_en`` is high.

Timing
------

Every DDR4 timing is programmed in DRAM clocks. A constraint of N clocks from a
command in phase ``a`` to one in phase ``b`` takes ``ceil((N + a - b) / 4)``
controller cycles, so no command is ever early. Write recovery and
write-to-read count from the end of the write burst, CWL + AL + 4 + tWR and
CWL + AL + 4 + tWTR. Read to precharge is AL + tRTP. Read CAS to write CAS is
T_RTW. A CAS to the other rank follows the previous burst by 4 + T_RTRS clocks
in the same direction. A read CAS to one rank followed by a write CAS to the
other takes T_RTW + T_RTRS clocks, and a write followed by a read of the other
rank takes max(0, CWL + 4 + T_RTRS - CL) clocks from the write CAS to the read
CAS. Power-down entry waits CL + AL + 5 clocks after a read and
CWL + AL + 4 + tWR after a write.
An auto-precharge takes effect at the first cycle in which an explicit PRE to
the bank would be legal. CL and T_RTW in this section are effective values:
TIM_LAT.CL and TIM_TURN.T_RTW plus TIM_LAT.RD_DBI_ADD while read DBI is active,
and the programmed values otherwise. TIM_LAT.CL holds the base CL, which is also
the CL written to MR0. The controller meets every constraint of DDR4 named in the
timing registers, the four-activate window over the last four ACTs of a rank,
and tXSDLL before the first read after self-refresh exit.

Refresh and ZQ
--------------

Each rank is refreshed with all-bank REF every T_REFI on average. A refresh due
while the rank has traffic can be postponed up to POSTPONE_MAX times, and an
idle rank pulls refreshes in up to PULLIN_MAX ahead. No rank ever goes longer
than ``(POSTPONE_MAX + 1) x T_REFI``, a POSTPONE_MAX of 0 counting as 1,
between refreshes or from the start of its interval counter to its first REF,
outside self-refresh.
Near the limit the rank is closed to new ACT and CAS, its banks are precharged
and REF is issued whatever row hits are pending. When both ranks carry traffic
their refreshes are issued in one window. The interval counter starts when
initialization completes, with the first tick ``T_REFI/4 - 1`` cycles later,
and restarts at self-refresh exit, which also clears the pulled-in credit. A
rank's forced-refresh window opens when it owes POSTPONE_MAX refreshes (a value
of 0 counts as 1), or when POSTPONE_MAX refresh ticks have passed since its last
REF, one T_REFI before the limit. The rank is then blocked for new ACT and CAS
at the first of the moments below, and REF is issued as soon as its banks are
closed.

* No top-class request waits for the rank, and no ZQCS of the rank has been
  issued in the last ZQ_LIMIT.GUARD cycles.
* A top-class read enters the queue for a bank of the rank that is open to
  another row while the rank has no refresh, ZQ or power command in progress.
  The REF then goes first, so the read pays the precharge and tRFC once
  instead of a row change followed by a block at the limit.
* The last moment, ``LEAD`` cycles before the tick that ends the window, with
  ``LEAD = floor((C + tRP + tXP + tZQCS + 2 x tRFC) / 4) + 16`` and
  ``C = max(tRAS, AL + CWL + 4 + tWR, AL + tRTP)``.

A REF started before the last moment while no top-class request waited for
the rank (by the first moment above, by joining the other rank's window, or
as a due refresh) is withdrawn when a top-class request for the rank enters
the queue before the REF is granted, in the cases below. The REF is then
requested again by the same rules.

* Every bank of the rank was closed when the REF started. Otherwise a second
  owed REF, requested during the first one's tRFC, would cost a read queued
  in that tRFC a second tRFC.
* The REF is due or joined the other rank's window, and its own PREA has not
  yet closed the rank. Otherwise a read that arrives just after the join
  pays a tRFC that the rank did not yet need. A rank whose joined REF was
  withdrawn this way does not join the same window again, so that a
  top-class stream does not find the rank blocked at each of its gaps.

A forced REF that found a row open is not withdrawn, because the first moment
above starts it at every gap of a top-class stream. A REF whose own PREA has
closed the rank is not withdrawn either, because the rows it closed are lost.
The queue state reaches the refresh unit a cycle late, so a REF can still be
withdrawn in the cycle of its PREA or the next.

A rank does not request a REF, ZQCS or SRE until tRFC less two cycles has
passed since its last REF. Such a request could not be granted earlier, and
while it waited it would hold the maintenance request slot against a REF of
the other rank that is ready to go.

The block lasts until the precharge is legal, which is the longest of tRAS
after the last ACT, AL + CWL + 4 + tWR after the last write and AL + tRTP after
the last read of the rank (C above, 13 cycles at DDR4-3200), never their sum.
The last moment leaves room for C, the precharge, a REF of the other rank and a
ZQCS or MR write already granted ahead of the REF. A busy rank that owes a
refresh and has no top-class request joins the other rank's window. While the
profiler holds a rank, its refresh ticks are dropped and one refresh is owed on
release.

While the refresh unit closes a rank (for a REF, a ZQCS, a self-refresh entry
or a power-down with clock stop) and initialization neither blocks nor closes
it, a read that is urgent or of class 3 and holds its bank, because its row
was opened for it, may still issue its CAS as long as that bank cannot yet be
precharged. The current batch stays on the rank until such a read has issued.
Its CAS delays the precharge by at most AL + tRTP, and only once per bank,
because no ACT is issued to the closing rank. Every other CAS of the rank
waits for the maintenance command. Otherwise a top-class read whose row opened
just before the block pays the block, tRP and tRFC although its CAS fits
inside the block.

ZQCS is issued per rank every ZQ_INTERVAL x 1024 cycles with the rank
precharged. The interval is counted in
units of 1024 cycles from the end of initialization, so the first ZQCS follows
initialization by at least ZQ_INTERVAL x 1024 cycles and each later one follows
the previous by at least (ZQ_INTERVAL - 1) x 1024 cycles. It is issued no
sooner than 256 cycles after a forced REF, and unless it is forced (below) it is
skipped inside a forced-refresh window.

A due ZQCS is deferred while a top-class request targets the rank, and until
no top-class request has targeted the rank for 128 cycles, because a stream of
top-class reads leaves short gaps in the queue while its data returns. It is
deferred for at most ZQ_LIMIT.LIMIT cycles counted from the cycle it became
due. It is then forced:
the rank is blocked and precharged as for a forced refresh, whatever requests
wait, and inside a forced-refresh window too. A REF that the window forces at
once still goes first. Because ZQCS has no device deadline, a forced ZQCS is kept clear of the
rank's refreshes, to avoid adding its cost to the cost of a forced REF. The
guard spans are the ZQ_LIMIT.GUARD cycles after a REF of the rank and the
ZQ_LIMIT.GUARD + LEAD cycles before a tick at which the rank's forced-refresh
window is open or opens, LEAD being the last-moment lead above. When the limit expires outside both spans the ZQCS starts at once.
When it expires inside one, the ZQCS is moved to the middle of a refresh
interval: it starts in the cycle ``floor(T_REFI/8)`` cycles before a tick, or
later in that half of the interval at the first cycle outside both spans. For
the ZQ_LIMIT.GUARD cycles after a ZQCS a forced REF of the rank waits for its
last moment, so a top-class read does not pay for a ZQCS and a REF together.

Power
-----

A rank idle for PD_IDLE cycles enters power-down and one idle for SR_IDLE x 256
cycles enters self-refresh, after any postponed refreshes have been issued. A
request to a rank in a low-power state wakes it, and the controller waits tXP,
or tXS and tXSDLL. A rank taken offline for profiling never enters
self-refresh on its idle timer. A rank that a run-time MR write targets is
woken for it. With CTRL.PD_CLK_STOP set, power-down entry
first precharges the rank, so every power-down is precharge power-down.

The DRAM clock is shared by the ranks. ``dfi_dram_clk_disable`` is driven alike
on the four phases of a cycle, and is high only while every configured rank is
in self-refresh or, with CTRL.PD_CLK_STOP set, in power-down. The rules below
use cycle numbers of the DFI pins, with SRE, SRX, PDE and PDX in phase 3.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rule
   * - clock stop
     - ``dfi_dram_clk_disable`` is first high in cycle ``n`` only if
       ``4n >= 4m + 3 + T_CKSRE``, where ``m`` is the cycle of the latest SRE
       or PDE to any rank
   * - clock restart
     - ``dfi_dram_clk_disable`` falls as soon as a rank is to leave its
       low-power state, and stays low until every configured rank is again
       in a stoppable state
   * - exit
     - SRX or PDX in cycle ``j`` only if ``4j + 3 >= 4k + T_CKSRX``, where
       ``k`` is the first cycle with ``dfi_dram_clk_disable`` low after the
       stop
   * - reset
     - ``dfi_dram_clk_disable`` is low while DRAM reset is asserted and until
       initialization completes

No command is placed on the DFI while ``dfi_dram_clk_disable`` is high.

Scheduling
----------

The scheduler issues CAS in batches. A batch is a rank and a direction, and
every CAS comes from the current batch. ACT and PRE are not bound to the
batch. They open rows for the next batch while the current one runs, so both
ranks activate at once. Rows are closed by the PRE of a bank owner that needs
another row, by PREA for maintenance, and otherwise as CTRL.PAGE_POLICY
selects (section 10.5.4).

Within the current batch the CAS pick prefers, in order: urgent entries oldest
first, a higher class, the rank and direction of the last CAS with a different
bank group, and age. An entry is ready when it waits on no predecessor and no
read result, its rank is not blocked for maintenance, and its row is open. A
pressing entry is one that is urgent, of class 3, or a write, RMW or scrub
that blocks a waiting read through the chain (an inheriting entry).

The scheduler takes every register field it reads from a copy that it loads
each cycle, so a register write reaches the rules of this section one cycle
after it reaches the register file.

Direction rules
~~~~~~~~~~~~~~~

The scheduler works in direction phases. A phase is a run of batches of one
direction, and inside a phase the batches alternate between the two ranks.
With one rank configured, a phase is a single batch on that rank. A phase
ends when a batch exit of section 10.5.2 starts a batch of the other
direction.

The counts of the direction rules take only entries that could issue in that
direction (predecessor done, a partial write counting as a read before its
read CAS and as a write once merged). Each port counts at most RD_MAX reads
and WR_MAX writes, the scrubber one entry and the profiler PROF_CTRL.QUOTA.
Toward WM_HIGH a port also counts the complete write lines waiting in its
write stream, with its queued and waiting writes together capped at WR_MAX.
Toward WM_LOW a port's queued writes count only up to WR_RES. Every other rule
counts queued entries only. A direction has work when at least one of its
entries is counted.

The table below gives the watermark rules. They are applied when the next
batch is announced (section 10.5.3), so the turn follows the batch that was
already announced. When the announced batch has no work, or RANK_BATCH is 0,
they also end the current batch directly (section 10.5.2). A pressing entry
turns the direction through the pressing exit once its row is open, whatever
the watermarks.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - From
     - To the other direction when
   * - reads
     - the counted writes reach WM_HIGH, or no read is counted while a write
       is
   * - writes
     - the writes counted toward WM_LOW fall to WM_LOW while a read is
       counted and no write is urgent or blocking, or no write has been
       counted for WR_IDLE_EXIT cycles

A phase also turns by its length. While the other direction has work, a
phase issues at most SCHED_PHASE CAS. The batch in which the phase's CAS
count reaches SCHED_PHASE ends there (the PHASE exit), and the batch that
follows it is announced in advance (section 10.5.3). For this rule the other
direction has work when it has an issuable entry on a rank that is not
blocked for maintenance. The exit sees that work one cycle late, so when the
work appears after the phase has reached SCHED_PHASE, one more CAS of the
phase can issue, and an exit ranked above PHASE in section 10.5.2 that keeps
the direction adds one more.

The CAS on the interface in a cycle was picked in the cycle before, and the
PHASE exit of the pick cycle reads the scheduler's copy of SCHED_PHASE in that
cycle. A value written at run time therefore applies from the first pick that
sees it. When it is below the CAS that the running phase has issued, the phase
ends by the PHASE exit in the first cycle in which the copy holds the value,
and the CAS picked under the old value still issues in the phase.

SCHED_PHASE 0 turns the length rule off, so a phase then turns only by the
watermark, pressing, guaranteed-rate and idle rules. That setting keeps the
age cap of section 10.5.4, because an urgent entry is pressing, but lets one
direction hold the bus until the other's oldest entry is urgent. The formal
timing and maintenance tasks leave SCHED_PHASE at 0, and the age tasks and
simulations set it to 8.

Under sustained load with complete write lines waiting at the ports, phases
of the two directions therefore alternate and hold one batch on each rank.
Writes start on the rank of the last read batch when it has writes, and reads
start on the rank written least recently when it has reads (R0, R1, W1, W0,
R1, R0 and so on).

A phase is held from its start until it issues its first CAS when a rule
chose its direction, that is, when it was opened by any exit other than an
idle exit into a batch that was not announced. The idle exit never turns a
held phase, so a phase turned for writes that wait on rows of the last read
batch is not undone while those rows change. The pressing exit is not held
off. After its first CAS a phase opened by the PHASE exit may be turned back
by a watermark exit only once its batch has issued MIN_BATCH CAS, while a
phase opened by any other rule may be turned back at once.

A port's guaranteed-rate deficit grows by RATE_GUAR/256 of a line in every
cycle in which the port has an entry in the direction opposite to the phase
that is ready except for its row (predecessor done, no read result awaited,
rank not blocked) and has no older entry of the same port in its bank. It
falls by one line with each CAS of the port and is held between 0 and 16
lines. The port is below its rate while the deficit is at least one line.
The deficit follows the queue two cycles late, and its test for an older
entry of the same port three cycles late, because that 48 x 48 compare has
a register stage of its own.

A port below its guaranteed rate turns the phase toward its work once the
phase is GUAR_FLOOR cycles old and the current batch is past its settle time
(section 10.5.2). The turn is announced as the next batch (section 10.5.3)
and taken when the current batch ends by the EMPTY, LENGTH or IDLE exit, so
the rows of the new direction open while the current batch carries the bus.
It is announced on the other rank when the port has work of the other
direction there, and on the current rank otherwise.

A port is served in a phase once one of its CAS has issued in the phase. A
port that has been served in the phase does not turn it. Its deficit keeps
growing, and it turns a later phase in which it is not served. Without this
rule every port whose guaranteed rate exceeds what its traffic can reach
(random accesses, or a flood of row misses in one bank group) stays below
its rate and turns every phase GUAR_FLOOR cycles after it starts.

Batch exits
~~~~~~~~~~~

A batch ends at its programmed length (RANK_BATCH CAS), when it has no work,
or by one of the other exits of the table below. The first exit that applies
is taken, in the order given. ``batch_end_cause`` names the exit in the cycle
that ``batch_end_valid`` is high. A batch has work while its rank has an
issuable entry of its direction. The announced batch is the one of section
10.5.3. It never counts as having work while it equals the current batch.
An EMPTY, LENGTH or IDLE exit into a batch that the guaranteed-rate rule
announced is reported as GUAR while a port is still below its rate.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Cause
     - Condition
     - Next batch
   * - PRESSING, WR_URGENT, WR_BLOCKING
     - an urgent entry of another rank and direction is ready with its row
       open and the batch has no such urgent entry, or a pressing entry of
       another rank and direction is ready with its row open and the batch
       has no such pressing entry
     - the rank and direction of that entry, preferring the batch's
       direction on the other rank, then the other direction on the batch's
       rank. The cause is WR_URGENT or WR_BLOCKING when a read batch turns
       to writes for an urgent or another pressing write.
   * - EMPTY
     - the batch has no work and the announced batch has work
     - the announced batch
   * - LENGTH
     - the batch has issued RANK_BATCH CAS and the announced batch has work
     - the announced batch
   * - PHASE
     - SCHED_PHASE is not 0, the phase has issued SCHED_PHASE CAS, and the
       other direction has work (section 10.5.1)
     - the announced batch if it is of the other direction, otherwise the
       first rank of the new direction (below)
   * - IDLE
     - past its settle time the batch has had no legal CAS for two cycles,
       and a target below has a ready entry
     - the announced batch, otherwise the batch's direction on the other
       rank, otherwise the rank and direction with the most ready entries,
       reads first from the rank written least recently. A held phase
       (section 10.5.1) takes only targets of its own direction. Whether the
       announced batch or the other rank has a ready entry follows the legal
       CAS flags with the delay of the other batch flags, and the counts
       that rank the remaining targets are one cycle later.
   * - WM_HIGH, NO_READ
     - a read batch meets a watermark rule, and the batch may fall back
       (below)
     - writes, on the first rank of the new direction
   * - WM_LOW, WR_IDLE
     - a write batch meets a watermark rule, and the batch may fall back
     - reads, on the first rank of the new direction, taken from the rank
       written least recently
   * - EMPTY, LENGTH
     - the batch may fall back, and it has no work or has issued RANK_BATCH
       CAS while the other rank has work in its direction
     - the other rank, same direction

The first rank of a new direction from rank R is R for writes when R has
issuable writes or the other rank has none, and the other rank for reads
when it has issuable reads or R has none. With one rank it is rank 0.

A batch may fall back when the announced batch has no work or RANK_BATCH is
0, and the batch has issued MIN_BATCH CAS, has no work, or belongs to a phase
opened by a rule other than the phase length (section 10.5.1). RANK_BATCH 0
turns the length exit off.
In the cycle a batch ends, the CAS pick already takes the batch that starts,
so the change itself costs no slot and a batch that ends by length holds
exactly RANK_BATCH CAS.

A pressing exit is never held off, so a batch that has issued no CAS and has
had none legal after its turnaround gives way to any pressing entry that has
its row open, whatever opened its phase. A class-3 read that holds a bank and
an inheriting write for another row of that bank, whose write batch has
started, therefore never wait on each other.

The settle time of a batch, in cycles, is ``ceil(G/4) + 2``, with ``G`` equal to
CWL + 4 + T_WTR_L after a write batch on the same rank, T_RTW after a read
batch, and T_RTRS otherwise.

Next batch and row preparation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next batch is announced, from the state of that cycle, in the cycle
that the announced batch starts, that any batch starts while the announced
batch has no work, or that a batch of the other direction from the announced
batch starts. The last case covers a phase turned by the PRESSING, PHASE or
IDLE exit, so that the rest of that phase gets its rows. While the announced
batch has no work or equals the current batch (after reset, and with one
rank while the phase is not due to turn), it is announced again in every
cycle for the current batch. A batch of the announced direction entered by
another exit leaves the announcement in place, so the rows opened for it
stay in use.

Between batch starts only two rules rename the announced batch. While it is
of the current direction, the guaranteed-rate rule of section 10.5.1 names
the other direction in the cycle after its conditions hold. When the
announced batch has no issuable pressing entry and a rank and direction
other than the current batch has one, that pair becomes the announced batch,
preferring the current direction on the other rank, then the other direction
on the current rank. The guaranteed-rate rule goes first when both apply.

The announcement for a batch of direction D on rank R is the first of the
rules below that applies. In them, N is the number of CAS that the phase has
issued before the batch (0 for the first batch of a phase), and the phase is
due when SCHED_PHASE is not 0 and N + RANK_BATCH reaches SCHED_PHASE with two
ranks, or N reaches SCHED_PHASE with one rank. D is done on the other rank
when the phase has had a batch there, when the other rank has no issuable
entry of D, or when one rank is configured.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Announced batch
   * - 1
     - A pressing entry names it: D on the other rank, otherwise the other
       direction on R, otherwise the other direction on the other rank.
   * - 2
     - Writes, when D is reads and either the phase is due while a write is
       counted or a port holds complete write lines, or reads are done on
       the other rank and the counted writes have reached WM_HIGH (with a
       write counted or waiting) or no read is counted while a write is.
       The writes go to the first rank of the new direction from R
       (section 10.5.2).
   * - 3
     - Reads, when D is writes and the phase is due, no write is counted, or
       the writes counted toward WM_LOW, less the ready writes of R, are at
       WM_LOW or below while a read is counted and no write is urgent or
       blocking. Reads waiting at the ports cannot be seen, so the phase
       turns by its length without a counted read. The reads go to the first
       rank of the new direction from R.
   * - 4
     - D on the other rank, or with one rank configured D on R, which
       continues the phase.

Each bank has at most one owner, and an ACT opens only the owner's row. While
the bank is not held, the owner is chosen again in every cycle as the bank's
first entry in the order of the groups below, and within a group the older
entry comes first. An entry that waits on a predecessor or a read result, or
that is in none of the groups, never becomes the owner. The ACT and PRE picks
take the owners in the same order, across banks.

The owner groups are listed below, highest first.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Group
     - Entries
   * - 1
     - urgent entries
   * - 2
     - class-3 entries, including a write, RMW or scrub that has inherited
       class 3 from a read waiting on it
   * - 3
     - entries of the current batch that hit the open row, while that row
       has served fewer than ROW_RUN - 1 CAS since its ACT (section 10.5.4)
   * - 4
     - other entries of the current batch
   * - 5
     - entries of the next batch
   * - 6
     - entries of a port below its guaranteed rate

The owner holds the bank from the ACT of its row until its CAS issues or it
is cancelled. An urgent or class-3 RMW holds it from its read CAS through its
write CAS, because the merge read returns within a fixed time and the write
needs the same row. It takes that hold at its read CAS also when it found its
row already open and issued no ACT. A held bank passes to the bank's first entry only in the
cases listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - First entry
     - Owner
   * - urgent or of class 3
     - neither urgent nor of class 3
   * - of the current batch
     - not urgent, not of class 3, and in neither the current nor the next
       batch

Urgent and class-3 entries therefore never take a bank from each other, and
two class-3 reads of one bank with different rows are served one after the
other. An urgent write that holds the bank of an urgent read ends the read
batch through the pressing exit once its row is open, and the read takes the
bank after the write's CAS.

A PRE closes the open row only when it is not the owner's row and the owner
is urgent or of class 3, or when it is not the owner's row, the row is not in
a protected run (section 10.5.4) and no entry of the current batch hits it.
Hits of a row that has served ROW_RUN CAS since its ACT do not count in this
rule, so the oldest entry of the current batch takes the bank whether or not
it hits. While the owner needs another row and is urgent or of class 3, or
the open row has served ROW_RUN CAS, the CASs of the other entries to the open
row wait until the owner's PRE has issued. A bank with no work of the current
batch is owned by an entry of the next batch, so rows for the next batch open
while the current batch runs, on either rank.

The owner is chosen over two pipeline stages, so it follows the queue with a
delay of up to two cycles. An ACT or PRE picked for an entry that loses its
bank in the same cycle is dropped. An entry's earliest ACT is four cycles after
it is queued.

The current and next batch are offered to admission on ``batch_hint``
(``cur_write``, ``cur_rank``, ``next_write``, ``next_rank``).

Row runs and page policy
~~~~~~~~~~~~~~~~~~~~~~~~

For each bank the scheduler counts the CAS issued to the open row since its
ACT and the cycles since the bank's last ACT or CAS. A row is in a protected
run while each of the following holds:

* its rank has the current batch,
* it has served at least two CAS since its ACT,
* its last CAS was issued fewer than SCHED_ROW.ROW_IDLE cycles ago,
* it has served fewer than SCHED_ROW.ROW_RUN CAS since its ACT.

A row in a protected run is closed by neither a PRE nor an auto-precharge
unless the bank's owner is urgent or of class 3. A row that has served one
CAS is never protected, so the rows of a flood of row misses are not kept.
The protection lapses when the rank's batch ends, so rows change while the
other rank carries the bus. Once a row has served ROW_RUN - 1 CAS, its hits
rank in group 4 of the owner order, and once it has served ROW_RUN CAS they no
longer hold off a PRE (section 10.5.3), so a stream cannot keep a bank from
another row's entries until the age cap. The owner order takes one pipeline
stage more than the PRE rule, which is why it leaves group 3 one CAS early.
While another row's entry owns the bank, the row serves at most two CAS
after its ROW_RUN-th. Two streams that share a bank with different rows are
therefore served in runs of about ROW_RUN lines.

CTRL.PAGE_POLICY selects when a row is closed besides the PRE of an owner and
PREA. The three policies are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Policy
     - Auto-precharge on a CAS
     - Idle close
   * - open (0)
     - never
     - never
   * - closed (1)
     - on every CAS, except while another entry holds the bank for that row
     - never
   * - adaptive (2)
     - when no other queued entry hits the row, the row is not in a
       protected run once the CAS has issued, and either an entry of one of
       the owner groups (section 10.5.3) waits for another row of the bank
       or PAGE_IDLE is 0
     - a PRE once the row has had no ACT or CAS for PAGE_IDLE cycles, no
       queued entry hits it, and it is not in a protected run

A queued entry is any entry in the queue, including one that waits on a
predecessor or a read result. Under the adaptive policy an RMW or scrub
never auto-precharges on its read CAS, and a row is never closed only
because no queued entry hits it at that moment, because the next lines of a
stream reach the queue a few cycles behind its last CAS.

The idle close is a PRE that belongs to no entry. It takes the PRE slot (DFI
phase 1) in a cycle in which no owner's PRE is picked, lowest flat bank index
(``{rank, bg, ba}``) first, and it passes the same checks as an owner's PRE:
the timing engine's PRE mask, no PRE to the bank of that cycle's ACT or CAS,
and maintenance commands and PREA first. The rules of this section are
decided from the state two cycles before the command is on the interface, so
an idle close is issued no earlier than PAGE_IDLE + 2 cycles after the row's
last ACT or CAS.

The value 0 of each field turns its rule off as listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field at 0
     - Effect
   * - ROW_IDLE
     - No row is protected.
   * - ROW_RUN
     - No run limit. Hits keep group 3 and hold off a PRE for as long as
       they come, so an entry for another row may wait until it is urgent.
   * - PAGE_IDLE
     - Under the adaptive policy a CAS auto-precharges whenever no other
       queued entry hits its row and the row is not protected, and an open
       row with no queued hit is closed at once.

Age cap
~~~~~~~

The age cap is the longest time an entry stays in the queue, counted from its
insert while its rank is not blocked for maintenance. It is

``cap = AGE_THRESH + 3 x ENTRIES x S + X + N x M``

in controller cycles. An nCK value ``n`` enters as ``ceil(n/4)``. The terms are
listed below with the rule that bounds each of them. The floors of 13, 11, 14
and 8 nCK are the spacing that the two pick stages give by themselves (ACT to
PRE, PRE to ACT, ACT to CAS and a change of direction), which exceeds short
programmed timings.

.. list-table::
   :header-rows: 1
   :widths: 8 44 48

   * - Term
     - Value
     - Bounding rule
   * - A
     - ``ceil((max(tRAS, AL + CWL + 4 + tWR, AL + tRTP, 13) + max(tRP, 11) +
       max(tRCD, 14) + tFAW) / 4)``
     - One row change. An urgent owner gets its PRE as soon as the open row's
       own recovery allows, because no hit of the current batch outranks it
       and row runs never hold a row against it (section 10.5.3). Its ACT
       waits at most one four-activate window.
   * - T
     - ``ceil((max(T_RTW, 8) + max(AL + CWL + 4 + tWTR_L, 8) + 2 x T_RTRS) / 4)``
     - One turn of the bus each way, each with a rank switch. The pressing
       exit ends the batch once the urgent entry is ready (section 10.5.2).
   * - R
     - merge latency, from the read CAS of an RMW or scrub to its read result
     - The read path has fixed stages after the PHY returns the data within
       its read latency limit of 48 clocks from ``dfi_rddata_en`` (section
       10.1).
   * - B
     - ``RANK_BATCH x max(ceil(tCCD_L/4), 3)``
     - The pressing exit waits while the current batch has a ready entry of
       its own that is urgent (for an urgent entry) or pressing (for a
       pressing one), until the length exit. Each CAS of the batch follows
       the one before within tCCD_L, or within three cycles before the idle
       exit ends the batch.
   * - S
     - ``2 x A + T + R + B + 4``
     - One access. The second row change is for the write CAS of an RMW,
       whose row the closed page policy precharges with the merge read and
       the idle page close may close while the result returns. The 4 cycles
       are the owner and pick stages.
   * - 3 x ENTRIES
     - number of accesses
     - Older urgent entries come first, oldest first, in the CAS pick and in
       the owner order. The entry's own access, those of the ENTRIES - 1
       entries that are older or hold a bank when it turns urgent, and for
       each of these at most two accesses of younger pressing entries. Such
       an entry can take the bank only in the cycle in which an urgent entry
       becomes ready (its predecessor's final CAS, its merge result), because
       the owner stages see that one cycle late, and pressing entries never
       take a bank from each other.
   * - X
     - ``ceil(max(tXS, tXSDLL) / 4)``
     - One self-refresh exit, for an entry queued while its rank is in
       self-refresh.
   * - M
     - ``ceil(max(tRFC, tZQCS, tZQoper, tMOD) / 4) + A``
     - One REF, ZQCS, ZQCL or MR write that closes the rank: its busy time
       after the block, which counts, and the row it closed opened again.
   * - N
     - ``2 + floor(W / floor(T_REFI/4))``, with ``W = AGE_THRESH + 3 x ENTRIES
       x S + X``, or 2 when ``floor(T_REFI/4)`` is 0
     - The closing maintenance commands within one cap: one a refresh
       interval and two more.

A partial write is therefore counted with both of its CASs, its merge read and
a second row change, whatever the page policy and PAGE_IDLE. MIN_BATCH,
SCHED_PHASE, ROW_IDLE, ROW_RUN, PAGE_IDLE, GUAR_FLOOR and the watermarks do not
enter the margin. Each of their rules ends or shortens a batch or a row run, or
holds a row against an owner that is neither urgent nor of class 3, so any
value of these fields keeps the bound.

The bound does not hold, and the cap is not defined, in the cases listed below.

* RANK_BATCH 0. The length exit is then off, and younger urgent entries of the
  current batch can hold off the pressing exit without limit.
* More than one closing maintenance command per refresh interval, such as
  postponed refreshes issued back to back or MR writes in a loop. Each extra
  command adds M.
* A PHY that returns read data later than its read latency limit.

Two examples follow. At DDR4-3200 with 8 Gb devices and read DBI (CL 26,
T_RTW 16), 48 entries, AGE_THRESH 1024, RANK_BATCH 25 and a merge latency of 14
cycles, A is 33, T 13, B 75, S 172, X 256, M 173 and N 10, and the cap is
27,778 cycles. In the proof configuration (every timing at 1 nCK but CL 6, CWL 5,
tRC 5 and tCCD and tRRD 4, AGE_THRESH 1, RANK_BATCH 4, merge latency 6,
T_REFI 1560) A is 10, T 5, B 12, S 47, X 1 and M 11, and the cap is 1,174
cycles at 8 entries (N 4) and 306 cycles at 2 entries (N 2).

An entry's earliest CAS is three cycles after it is queued. A request chained
behind another can issue its CAS three cycles after its predecessor's final
event.

Recommended configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

The settings below suit four ports sharing the channel at DDR4-3200, and the
performance tests program them. Rates and latency classes are left to the
system. The read and write reservations of the four ports, the scrubber's entry
and the profiler's reset quota take 41 of the 48 entries. Toward WM_LOW each
port counts at most WR_RES writes, so WM_LOW must stay below the sum of the
write reservations, or every write batch ends as soon as it starts. The
recommended values are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Field
     - Value
     - Reason
   * - SCHED_WM.WM_HIGH
     - 40
     - Writes waiting in the queue and at the ports fill about one batch on
       each rank before the direction turns
   * - SCHED_WM.WM_LOW
     - 4
     - Below the 16 writes that the write reservations count
   * - SCHED_WM.MIN_BATCH
     - 16
     - Reset value
   * - SCHED_WM.WR_IDLE_EXIT
     - 8
     - Reset value
   * - SCHED_BATCH.RANK_BATCH
     - 25
     - Four batches of 25 CAS lose about six slots, which leaves 86.8% at
       16 Gb after refresh
   * - SCHED_BATCH.GUAR_FLOOR
     - 32
     - Cycles of a phase before a port below its rate may turn it. Phases
       cut to 16 CAS would leave about 84%
   * - SCHED_BATCH.SCHED_PHASE
     - 64
     - Reset value. Two and a half batches of 25 CAS. Under write pressure
       the watermarks turn a phase after one batch on each rank first. Any
       value keeps the age cap, and 0 turns the length rule off (section
       10.5.1)
   * - SCHED_ROW.ROW_IDLE
     - 16
     - Reset value
   * - SCHED_ROW.ROW_RUN
     - 32
     - Reset value
   * - SCHED_ROW.PAGE_IDLE
     - 32
     - Reset value
   * - SCHED_AGE.AGE_THRESH
     - 1024
     - Reset value
   * - SCHED_AGE.ESCAL_TIME
     - 256
     - Reset value. A class-0 entry turns pressing only after 768 cycles.
   * - PORT_QUOTA.BURST
     - 32
     - A bucket at RATE_GUAR 64 fills in 128 cycles, about two batches of
       each direction, before its port is served ahead of the batch heads
   * - PORT_QUOTA.RD_RES, RD_MAX
     - 4, 16
     - Every port can always queue reads
   * - PORT_WQUOTA.WR_RES, WR_MAX
     - 4, 16
     - Two ports of one rank can fill a batch of 25 writes

Initialization
--------------

Firmware programs the timing, geometry, DFI and MR table registers and writes
INIT_CMD.START. The controller then holds ``dfi_reset_n`` low for
INIT_RESET.CYCLES, releases it, waits INIT_CKE.CYCLES, raises CKE on every
configured rank, waits tXPR, replays every valid MR table entry in order (each
to its ranks, followed by tMRD or tMOD and its own WAIT), issues ZQCL to every
rank, waits tZQinit and runs the ``dfi_init_start`` and ``dfi_init_complete``
handshake. STATUS.INIT_DONE then rises and the AXI ports open. STATUS.INIT_ERROR
is set when ``dfi_init_complete`` does not arrive within 2^20 cycles. Writing
INIT_CMD.START again reruns the sequence with the ports closed.

A run-time MR write is issued through MR_CMD once the target ranks are
precharged. STATUS.MR_BUSY is set until it has been issued. A GO written while
STATUS.MR_BUSY is 1, which includes the MR writes of a DBI switch, is ignored.

DBI switching
-------------

The write and read DBI enables are held twice. CTRL.WR_DBI_EN and
CTRL.RD_DBI_EN are the programmed values and read back as written. The active
values drive the write encoder, the read decoder and the read latency. While
STATUS.INIT_DONE is 0 and no initialization runs, the active values follow the
programmed ones at once. They are frozen while initialization runs, so the MR
table replay must match them. Once STATUS.INIT_DONE is 1, the active values
change only through the switch sequence, which starts in the cycle after the
programmed and active values differ. The target is the programmed pair at that
cycle. The sequence has five steps.

1. Admission is held. Requests from the ports, the scrubber and the profiler
   wait and none is refused. The lines of an exclusive write already started
   are still admitted back to back. Power-down and self-refresh entry are
   suspended, and a rank in either state is brought out of it (PDX, or SRX
   and tXS).
2. The queue and both data paths drain: no queue entry is left, the data bus
   is idle and every read CAS has returned its data.
3. Every configured rank is precharged, by PREA where a bank is open. ZQ and
   power commands and refreshes that are not forced wait until step 4 ends.
4. MR0 and then MR5 are written to rank 0, then to rank 1 when GEOM.TWO_RANKS
   is set, through the run-time MR path. An MRS follows the previous one by
   tMRD, and the first other command to the rank waits tMOD.
5. The active enables take the target values in one cycle. The effective CL,
   T_RTW and TRDDATA_EN switch in that cycle, and with them the read-to-write
   and rank-switch gaps, the ``dfi_rddata_en`` delay and the read ODT window.
   Admission is released four cycles later.

STATUS.DBI_BUSY reads 1 from the CTRL write until admission is released. The
values written are given below. For rank ``r`` the source entry of MR ``n`` is
the highest-numbered valid MR table entry with MR number ``n`` whose RANK_MASK
includes ``r``. Bits not listed come from the source entry, and are 0 when
there is none, so firmware keeps MR0 and MR5 entries in the table.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - MR
     - Bits
     - Value
   * - MR0
     - A12, A6:A4, A2
     - CL code of TIM_LAT.CL, code bit 4 on A12, bits 3 to 1 on A6:A4 and bit
       0 on A2. A CL without a code leaves the source entry's bits.
   * - MR0
     - A8
     - 0, so the DLL is not reset and keeps its lock
   * - MR5
     - A11
     - Target write DBI enable
   * - MR5
     - A12
     - Target read DBI enable

The CL codes are those of DDR4 MR0, listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - CL
     - Code
   * - 9 to 16
     - 0 to 7
   * - 18, 20, 22, 24
     - 8, 9, 10, 11
   * - 23, 17, 19, 21
     - 12, 13, 14, 15
   * - 25 to 32
     - 16 to 23

MR0 carries the base CL in every case. The device adds its read DBI latency
while MR5 A12 is set, so the read latency of a rank is AL + CL(MR0), plus
TIM_LAT.RD_DBI_ADD while MR5 A12 is set. TIM_LAT.RD_DBI_ADD must equal the
device's adder for that CL.

The special cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - CTRL written again during a switch
     - The running switch completes with its own target. If the programmed
       values then differ from the active ones, a second switch follows at
       once with admission still held. A write that restores the old values
       therefore causes a switch and a switch back.
   * - Rank in self-refresh or power-down
     - Brought out in step 1 and kept out until admission is released. The
       idle counts for power-down and self-refresh start again afterwards.
   * - CTRL written before or during initialization
     - No switch. The active values follow before initialization and are
       applied by a switch after it when they still differ.
   * - INIT_CMD.START during a switch
     - The switch is abandoned and admission released. An MR write of the
       switch already in the MR path is issued after initialization. Firmware
       must wait for STATUS.DBI_BUSY to clear first.
   * - PHY master or update request during a switch
     - Served as usual. Admission stays held, and an MR write of the switch
       waits for the mastership to end.
   * - Core reset during a switch
     - Every enable returns to its reset value (off) and the sequence ends.
       The DRAM must then be initialized again.

A forced refresh of a configured rank is never held by the switch. When one
starts during step 3 or 4, the switch releases its close of every rank before
its next MR write, the REF goes as in section 10.3 and the switch then repeats
the stable precharge check of step 3 and goes on with the MR write it had
reached. An MR write already handed to the MR path completes first, which
delays the REF by at most that write, its precharge and tMOD, all within the
last-moment lead. The switch leaves step 4 only once every MR write has been
issued, so its MR0 and MR5 values and their order are those above in every
case.

PHY handshakes
--------------

The handshakes below wait for the data bus to be idle while new ACT and CAS
are blocked. The bus is idle from D + 2 cycles after the last cycle with a CAS
on the DFI, with ``D = floor((CL + CWL + AL + TPHY_WRLAT + TPHY_WRDATA +
TRDDATA_EN + 8) / 4) + 16`` and CL and TRDDATA_EN the effective values of
section 10.2. The 16 cycles cover the PHY's read latency limit (section 10.1).

PHY master requests are served when CTRL.PHYMSTR_EN is set. The controller
samples ``dfi_phymstr_state_sel``, ``dfi_phymstr_cs_state`` and
``dfi_phymstr_type`` with the rising request and blocks new ACT and CAS to every
rank. It then prepares each configured rank as listed below, and raises
``dfi_phymstr_ack`` once every rank is prepared, every rank not in
self-refresh is precharged and the data bus is idle. The acknowledge is held
until the PHY drops its request, and no command is placed on the DFI while it is
high. A request that drops before its acknowledge ends the preparation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rank
     - Preparation
   * - state_sel 1, named by cs_state
     - Every owed refresh is issued, then SRE. This applies whatever SR_EN,
       RANK_OFFLINE or the profiler hold say, and a rank held by the profiler
       enters self-refresh with its refreshes still owed.
   * - any other
     - Every owed refresh is issued, and refreshes are pulled in until the
       rank is ``P = PHYMSTR_MAX[type]`` ahead and has had a REF since its
       latest refresh tick, whatever PULLIN_MAX says. A rank in power-down or
       self-refresh is woken first. A rank held by the profiler gets no
       refresh.

Bit ``r`` of ``dfi_phymstr_cs_state`` names rank ``r``. Refresh ticks keep
counting while the PHY owns the bus, and a mastership of at most
``P x T_REFI`` ends with no rank owing more than one refresh beyond the ticks
between its last pulled-in REF and the acknowledge.

The pull-in covers at most seven T_REFI, so PHYMSTR_MAX holds at most 7 in
each field. A larger value written is stored as 7 and sets
PHYMSTR_MAX.CLAMPED, which the next write with every field at most 7 clears.
The limit follows from the gap across a mastership. Counted from the last REF
of a rank before the acknowledge to its first REF after the release, the gap
is at most ``(P + 1) x T_REFI + L``, where ``L`` is the time from that REF to
the acknowledge. DDR4 allows nine T_REFI between two REFs, so P = 8 would
leave no room for L, while P = 7 leaves one T_REFI. L is at most the
preparation of the other rank after the last REF of this one, about
``(POSTPONE_MAX + P) x (ceil(tRFC/4) + 2)`` cycles: 2,130 cycles against a
T_REFI of 3,120 cycles with 16 Gb devices at DDR4-3200 and the reset values.
Where that product passes T_REFI/4 (a T_REFI of 3.9 us, for example),
firmware must lower POSTPONE_MAX or PHYMSTR_MAX until it fits.

PHYMSTR_RESP.RESP holds the PHY's response limit tphymstr_resp in cycles. The
controller counts from the cycle it sees ``dfi_phymstr_req`` rise to the
acknowledge. If the preparation runs past RESP cycles, PHYMSTR_RESP.LATE is
set and the preparation still completes, so the acknowledge comes late and no
refresh or precharge is skipped. LATE reads 1 until the next PHY master
request, and a RESP of 0 turns the check off. RESP must allow the drain, the
precharge of every rank and up to ``POSTPONE_MAX + P`` refreshes of each
rank, each taking ``ceil(tRFC/4)`` cycles and two of arbitration. The reset
value of 4,608 cycles covers two ranks of 15 refreshes with 16 Gb devices.

After the request drops, every rank that entered self-refresh for it leaves it
(SRX follows the rules of the section above), its refresh interval restarts
and its pulled-in credit is cleared. The controller then waits tXS before
any other command to the rank and tXSDLL before a read, as after every
self-refresh. A rank that was in the profiler's hold phase when it entered
self-refresh marks the profile run invalid (section on the scrubber and
profiler).

No command is placed on the DFI from the third cycle after ``dfi_phyupd_req``
rises until it drops, maintenance commands and PREA included. The request
enters the handshake state register at the end of the cycle in which it
rises, and every command is held from the next cycle. A command picked in the
cycle of the rise still passes the pick register and the DFI output register,
so it reaches the DFI in the second cycle after the rise. The request is
acknowledged in the first cycle, from the fourth after it rises, in which the
data bus is idle. A request that waits for the bus is therefore acknowledged
exactly D + 2 cycles after the last CAS on the DFI. A PHY update request seen
while a controller update waits or runs, or in the first cycle in which
``dfi_ctrlupd_req`` and ``dfi_ctrlupd_ack`` are both low once it has run, is
acknowledged in the second cycle after that cycle, and no command is placed in
between. This can be sooner than the fourth cycle after the request rises,
because the controller update already holds every command. A PHY update request
seen while a PHY mastership is being prepared ends the preparation, which
starts again after the update, with its response count kept. One seen while a
mastership is acknowledged waits for the mastership to end. A run-time MR write not yet passed to the scheduler waits
for the update, and one already passed is held with every other command.

No REF is placed during a PHY update, and the last-moment lead of section 10.3
has no allowance for one, because the controller does not know the PHY's
tphyupd_type. The refresh limit of section 10.3 is therefore guaranteed only
for a PHY update that does not hold the DFI inside a rank's last-moment lead. An update
that does can lengthen that rank's gap by up to the cycles from the request to
its fall.

With CTRL.CTRLUPD_EN set, every ZQCS makes a controller update owed. An owed
update starts once no PHY update, and no PHY mastership with CTRL.PHYMSTR_EN
set, is requested or in progress and STATUS.MR_BUSY is 0, so those handshakes
and a run-time MR write go first, in that order. The MR writes of a DBI switch
are separate run-time MR writes, and an owed update can start between two of
them. Every ZQCS placed on the DFI before the cycle in which the update starts
shares it, and a later one makes another update owed. In this section an update
waits from its start until ``dfi_ctrlupd_req`` rises, and runs from then until
``dfi_ctrlupd_ack`` is low after the request has dropped. It waits for the data
bus to be idle and for no configured rank to have its forced-refresh window
open. A PHY mastership request or a run-time MR write seen while an update
waits or runs is served after it ends. Clearing CTRL.CTRLUPD_EN drops an owed
update and one that still waits for the data bus or an open window. New ACT and
CAS to every rank are blocked while the update waits for the data bus to go
idle, but not while an open window defers it. A PHY update request seen while
an open window defers the update starts the update at once, because the PHY
update holds the window's REF back. No command is
on the DFI from two cycles before ``dfi_ctrlupd_req`` rises until
``dfi_ctrlupd_ack`` is low after the request has dropped. ``dfi_ctrlupd_req``
comes from the DFI output register, like the commands. With
``MIN' = max(DFI_CTRLUPD.MIN, 1)`` and ``MAX' = max(DFI_CTRLUPD.MAX, MIN')``,
``dfi_ctrlupd_req`` is held high for at least MIN' cycles. It drops after the
first cycle in which it has been high for at least MIN' cycles and one of the
following holds, and after MAX' cycles at the latest:

* ``dfi_ctrlupd_ack`` is low.
* A configured rank has its forced-refresh window open and the tick that ends
  the window is at most ``LEAD + 16`` cycles away (LEAD of section 10.3).

A PHY that has not raised the acknowledge by the MIN'-th cycle therefore has
the update given up after exactly MIN' cycles, and an acknowledged update keeps
the request while the acknowledge is high, up to MAX' cycles or the refresh
stop above. The PHY must drop ``dfi_ctrlupd_ack`` within 16 cycles of the
request dropping.

A refresh that falls due during an update waits for it, and the rules above
bound that wait. The longest update DFI_CTRLUPD allows is MAX' = 4,095 cycles
plus the acknowledge fall, longer than a T_REFI of 3,120 cycles, so no
postponement count covers it alone. An update starts only with every window
closed, which leaves at least T_REFI/4 - 3 cycles before any rank's limit,
and it gives way LEAD + 16 cycles before the end of an open window, so the
REF still has its full lead. The stop needs MIN' <= T_REFI/4 - LEAD - 19,
which holds for every DDR4 T_REFI, since MIN' is at most 255 cycles and
T_REFI/4 - LEAD - 19 is 1,192 cycles at a T_REFI of 3.9 us with the reset
values.

INIT_CMD.START written while a PHY master, PHY update or controller update
handshake is in progress is held until the handshake ends, and no new
handshake is started while it is held, except a PHY update that joins a
controller update in progress. The initialization then starts once both have
ended, so an acknowledge is never dropped while its request is high.

Scrubber and profiler
=====================

The scrubber walks every line address below the capacity and wraps. A scrub
request is raised SCRUB_INTERVAL cycles after the previous one was raised (0
counts as 1), once admission has taken the previous one and one of the two
line slots is free. Admission holds at most one scrub in the queue, so the
sustained rate is one line per scrub lifetime in the queue, however small
SCRUB_INTERVAL is. A scrub reads the line, and a corrected
line is written back through the same queue entry. SCRUB_POS shows the next
line and SCRUB_PASSES the completed passes.

The profiler runs on one rank that firmware has taken offline (RANK_OFFLINE).
It fills rows PROF_ROW_START to PROF_ROW_END of every bank with raw data, holds
that rank's refresh for PROF_HOLD units of 2^PRESCALE cycles, reads every line
back and counts 1-to-0 and 0-to-1 flips per region. The expected pattern is a
Galois LFSR with polynomial x^32 + x^22 + x^2 + x + 1. The state shifts toward
bit 0 and is XORed with 0x80200003 when the bit shifted out is 1. It starts as
PROF_SEED XOR the AXI line address that maps to the location, and a start
state of 0 is replaced by 1. Bit ``i`` of the 576 stored bits of a line (data
in bits 511 to 0, the eight ECC lanes in bits 575 to 512) is the low state bit
after ``i`` steps. PROF_CTRL.START is ignored unless the rank is offline and
PROF_ROW_END is at least PROF_ROW_START. A START written while the profiler
runs is ignored. The profiler's writes and reads are raw, with no coding
and no region attributes.

A run whose rank enters self-refresh during the hold phase, which only a PHY
master request with ``dfi_phymstr_state_sel`` 1 can cause, is invalid, because
the device refreshes itself. PROF_STATUS.INVALID is then set, INT_STATUS bit 7
(PROF_INVALID) is raised once, and the run goes on to its compare phase as
usual. PROF_STATUS.INVALID is cleared by the next accepted PROF_CTRL.START.

Registers
=========

Registers are 32 bits wide at word addresses of the APB window. Access types
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. Writes are ignored.
   * - RW
     - Read and write. Takes effect for requests admitted after the write.
   * - RWT
     - Read and write only while STATUS.INIT_DONE is 0 or every configured
       rank is in self-refresh. A write at any other time completes with
       PSLVERR and has no effect.
   * - WO
     - Write only. Reads return 0.
   * - W1S
     - Writing 1 starts an action. Reads return the action's busy state.
   * - W1C
     - Writing 1 clears the bit.

PSTRB selects the bytes written. An unmapped address completes with PSLVERR and
no effect. The register map follows. A register with a count above one is an
array at offset plus stride times ``n``, and a reset value with ``n`` depends on
the instance. The C header ``sw/tdmc_regs.h`` is generated from this table.

.. csv-table::
   :file: registers.csv
   :header-rows: 1

Ordering models
===============

The ordering protocol is model-checked in two Murphi models that ``make
model`` runs. One covers the messages between ports, admission, the queue and
the read return, the other the admission and hazard pipeline cycle by cycle.
Their sizes, what they leave out and their counterexamples are described in
the ordering models document (doc/ordering_models.rst). The rules they fixed
are listed below, and section 5 states the outcomes.

- Every admission stage that holds a predecessor, and every waiting entry,
  applies both final events of a cycle: the final CAS and the end of an entry
  without one (a cancelled RMW, a scrub that needs no write-back).
- A request dropped by admission (DECERR, offline rank, failed exclusive write)
  never reaches the hazard compare and never becomes a tail.
- Read data is routed by the requester's buffer line, never by queue entry.
- An exclusive reservation is set when the exclusive read is admitted, and
  every admitted write line, partial writes included, clears the overlapping
  reservations.
- A partial exclusive write gets EXOKAY once merged, or SLVERR when its merge
  read is uncorrectable.
- A scrub releases the requests chained behind it only at its write-back, or
  at its read result when no write-back follows.
