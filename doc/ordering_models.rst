========================
Ordering protocol models
========================

.. sectnum::

The ordering rules of the controller are model-checked in two Murphi
models. The message model treats each unit as a state machine that
exchanges messages with the others, with admission as one atomic step. The
pipeline model follows the admission and hazard pipeline cycle by cycle,
with its entry table and stage registers. Both models are checked with
rumur, an explicit-state model checker, and are kept in ``model/``.

Design of the models
====================

Message model
-------------

The message model (``model/tdmc_order_msg.m``) contains two AXI masters with
their port front ends, admission, the queue with its same-line chain, the
scheduler, one DRAM line held as two halves, the read path, the write path
merge, the scrubber and the exclusive monitors. One step of the model is one
action of one unit. Every entry that waits on no predecessor may issue its
next CAS, so the scheduler's policy is replaced by every possible order.

A master request is admitted in the step in which the master issues it.
Admission takes a free entry, finds the valid entry of the line whose tail
bit is set, makes it the predecessor and moves the tail bit to the new
entry. A write updates a ghost memory that holds, for each half, the data of
the last write admitted. A read copies the ghost memory at its admission and
compares the copy with its data when R leaves.

A read CAS sends the line and its error class on a channel to its
destination. This is the port read buffer line for a read, the write path
for a partial write and the scrubber for a scrub. The write path and the
scrubber answer the scheduler on a second channel, which says whether a
write phase follows. Each channel holds one message, and each receiver
checks its own state when a message is delivered. A message that its
receiver does not expect is an error, and so is a message sent on a full
channel. Messages to different destinations are delivered in any order.

The environment injects one retention fault, correctable or uncorrectable,
into the line at any time, and a write CAS clears it. A correctable read
returns corrected data with OKAY. An uncorrectable read returns SLVERR,
cancels the write phase of a partial write and ends a scrub without a
write-back. When every transaction has completed, a restart rule checks the
DRAM against the ghost memory and returns to reset. Any other state without
an enabled rule is a deadlock, which rumur reports.

Pipeline model
--------------

The pipeline model (``model/tdmc_order_pipe.m``) holds the entry table and
the registers of the three admission stages. An entry has a state (free,
held or valid), a line, a tail bit, a wait bit with its predecessor index,
and a bit that marks an RMW or scrub whose first CAS has issued. A ghost
matrix records which requests were admitted before which.

One rule is one clock cycle. In a cycle at most one request is granted, the
scheduler may issue one CAS, and one entry whose first CAS has issued may end
without a CAS. The CAS is the first CAS of an RMW or scrub, or a final CAS
on retire[0]. The end without a CAS is retire[1]. Any valid entry that waits
on nobody may issue. Every stage and entry computes its next value from the
registered state and the final events of the same cycle.

The model checks two ways of naming a predecessor that is still in the
pipeline, and its reset rule starts either one. In the first, the index is
handed out at the grant and a younger request names the older one's held
index. In the second, which the hazard unit uses, the index is chosen at the
insert and a younger request links to the request inserted in the cycle
before its own insert. The actions of the stages in the first scheme are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Action in one cycle, index chosen at the grant
   * - Grant
     - Hands out an index that was free at the start of the cycle. The entry
       becomes held and the request enters A1.
   * - A1
     - Compares the line with every valid entry whose tail bit is set and
       with the requests in A2 and A3 whose tail flag is set. The one match
       becomes the predecessor and loses its tail bit or flag in the same
       cycle. A matched entry with a final event in this cycle gives no
       predecessor. A request that leaves without an entry is removed here,
       changes no tail bit and frees its index at the end of the cycle.
   * - A2
     - Carries the predecessor, and clears the wait when a final event names
       the predecessor in this cycle.
   * - A3
     - Writes the held entry. The tail bit is cleared by an A1 match in this
       cycle and the wait by a final event naming the predecessor in this
       cycle.
   * - Queue entry
     - Clears its wait when a final event names its predecessor, and is
       freed by its own final event.

The actions of the stages in the second scheme are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Action in one cycle, index chosen at the insert
   * - Grant
     - Admits a request when more entries are free than requests are in
       the pipeline.
   * - A1
     - Carries the request.
   * - A2
     - Removes a request that leaves without an entry. Otherwise it compares
       the line with every valid entry whose tail bit is set, leaving out
       an entry with a final event in this cycle, and sets a link when the
       request in A3 has the same line.
   * - A3
     - Writes a free index with the tail bit set. With the link, the
       predecessor is the index written in the cycle before, otherwise the
       entry matched in A2. A final event naming the predecessor in this
       cycle clears the wait. The predecessor's tail bit is cleared.
   * - Queue entry
     - As in the first scheme.

What the models check
=====================

The properties and the way each model checks them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Property
     - Model
     - Check
   * - Memory order
     - message
     - Every R with OKAY carries, for each half, the ghost memory copied at
       its admission. SLVERR is allowed only after an uncorrectable fault.
       At restart the DRAM equals the ghost memory unless the line is
       uncorrectable.
   * - Completion
     - message
     - Each transaction holds its buffer line from admission to its R or B,
       which frees it. A count of responses must equal the number of
       transactions at restart. A second delivery to a line is an
       unexpected message.
   * - Per-ID order
     - message
     - R and B leave when a count of older outstanding transactions of the
       same ID reaches zero. A ghost issue order checks every response.
   * - Exclusive access
     - message
     - An exclusive write succeeds exactly when no write was admitted to
       its block since its exclusive read was admitted.
   * - No deadlock
     - both
     - rumur's deadlock detection. Invariants state that queued work always
       has a valid entry that waits on nobody and that every wait chain
       ends at such an entry.
   * - Chain integrity
     - both
     - A valid entry waits only on a valid entry of its line, and in the
       pipeline model only on an older one. Each line has at most one tail,
       and it is the youngest compared request of the line.
   * - Line order
     - pipeline
     - At each CAS no older request of the same line is still held or
       valid.
   * - Index ownership
     - pipeline
     - With the index chosen at the grant, a held index belongs to exactly
       one stage, a grant takes only a free index and an insert writes only
       a held index. With the index chosen at the insert, an insert writes
       only a free index. A final event names only a valid entry.

Sizes, state counts and run times
=================================

The sizes and the measured results are listed below. Every run used one
verifier thread on a shared eight-core machine, with the commands of
section 7. Total time includes generation and compilation.

.. list-table::
   :header-rows: 1
   :widths: 34 46 10 10

   * - Run
     - Size
     - States
     - Time
   * - Message model (``make model``)
     - 2 ports, 1 line of 2 halves, 3 entries, 2 read and 2 write buffer
       lines a port, 2 read IDs, 1 write ID, 3 transactions with at most 2
       outstanding, 1 scrub, 1 fault, 2 data values
     - 580,326
     - 49 s search, 70 s total
   * - Pipeline model (``make model``)
     - 4 entries, 2 lines, 3 stages, both schemes
     - 2,117
     - 4 s search, 15 s total
   * - Pipeline model, run once by hand
     - 5 entries, 3 lines, 3 stages, both schemes
     - 31,051
     - 198 s search

An earlier revision of the message model was also run with two lines. It
was stopped after 240 s with 1.8 million states explored and 0.7 million
still queued, so the model uses one line.

What the models leave out
=========================

The message model leaves out the following:

* a second line, so the queue never reorders accesses of different lines.
  The port read buffer still sees data return out of order, because read
  data channels deliver in any order, and the pipeline model covers two
  lines.
* multi-line bursts, WRAP and narrow splitting, and the read and write
  streams of each port. A request is admitted when its master issues it.
* more than three transactions, more than two outstanding, more than one
  write ID, and partial writes that strobe the upper half. The halves are
  symmetric.
* the profiler, rank offline, DECERR and illegal bursts. A contradicted
  read is treated as uncorrectable.
* quotas, QoS, the read and write modes and every DRAM timing.
* resets.

The pipeline model leaves out the following:

* the scheduler's two-stage selection. An entry may issue in the cycle
  after its insert.
* the quota counts. A grant needs only a free index, or with the index
  chosen at the insert, more free entries than requests in the pipeline.
* data, DRAM and the read path. The first CAS and the end of an RMW or scrub
  are free choices.
* the exclusive monitor and its snoop timing.
* stalls, because the architecture states none.

Rules for the RTL and the specification
=======================================

The rules below were decided while writing the models. The RTL and the
specification must follow them.

Final events
------------

The final event of each request type is listed below. A final event frees
the entry and, in the same cycle, releases every entry and admission stage
that waits on it.

.. list-table::
   :header-rows: 1
   :widths: 55 30 15

   * - Request
     - Final event
     - Port
   * - Read, exclusive read, profiler compare
     - read CAS
     - retire[0]
   * - Full-line write, successful exclusive write, profiler fill
     - write CAS
     - retire[0]
   * - Partial write (RMW) whose merge read was correctable
     - write CAS
     - retire[0]
   * - Partial write whose merge read was uncorrectable or contradicted
     - merge result reaching the scheduler
     - retire[1]
   * - Scrub whose read was correctable
     - write-back CAS
     - retire[0]
   * - Scrub whose read was clean or uncorrectable
     - read result reaching the scheduler
     - retire[1]
   * - Failed exclusive write, DECERR, access to an offline rank
     - none, because the request never joins the chain
     - none

retire[0] and retire[1] never name the same index in one cycle. Both free
the entry, and a retire[1] for a partial write also frees its write buffer
line. An RMW or scrub keeps its place in the chain from its read CAS to its
final event. A scrub must not release its successors at its read CAS,
because only its read result says whether a write-back follows (case M2 in
section 6).

Admission stages and final events
---------------------------------

Every admission stage that holds or computes a predecessor applies both
final-event ports, not only the final CAS. The outcome of a final event that
names a request's predecessor in the same cycle is listed below for both
schemes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Where the request is
     - Outcome
   * - Compare stage, matching a tail entry
     - no predecessor. The request still becomes the tail.
   * - Compare stage, matching a request further on in the pipeline
     - not possible, because that request is not yet in the queue
   * - Carry stage (index chosen at the grant)
     - the wait is cleared before the request moves on
   * - Insert stage, predecessor from the compare
     - the entry is written without a wait
   * - Insert stage, predecessor by link (index chosen at the insert)
     - the entry is written without a wait, because the request inserted
       in the cycle before can already issue its final CAS
   * - Queue entry
     - the wait is cleared and the entry becomes eligible

Index handling
--------------

With the index chosen at the grant, the index is held from the grant until
A3 inserts it. A younger request that matches a request in A2 or A3 takes
that request's held index as its predecessor, so the index must exist
before the compare. The grant takes only an index that was free at the start
of the cycle. A held index is not valid and has no final event, so an
insert and a final event never name the same index. A1 clears the tail bit
of the entry or the tail flag of the stage that it matches in the same
cycle. When the match is the request that A3 inserts in that cycle, the
insert writes the tail bit already cleared.

With the index chosen at the insert, the insert takes an index that was free
at the start of the cycle, so an index with a final event in a cycle is
still busy and is not written in that cycle. A request that links to the
request in A3 takes, at its own insert, the index written in the cycle
before. The tail bit of the predecessor is cleared at the successor's
insert. Until then a compare finds both the old tail and the link, and the
link takes priority. The admission grants a request only when an entry will
be free at its insert, which the model approximates by more free entries
than requests in the pipeline.

In both schemes the model finds no failure when an index with a final event
in a cycle is handed out or written in the same cycle. Every waiter clears
its wait in that cycle and the freed entry holds nothing else. The rule that
a freed index waits one cycle is kept as the architecture states it, and
the RTL asserts that an insert and a final event never name the same index.

A request that leaves without an entry (DECERR, offline rank) is known at the
compare. It clears no tail bit, takes no predecessor and gives back its
index, if it holds one, at the end of the cycle. This is not a final event.
A failed exclusive write is discarded at the grant and never reaches the
compare.

Data paths and completion
-------------------------

A read's entry is freed at its read CAS, before its data returns, so the
index may have a new owner when the data arrives. Read data is therefore
routed by port and buffer line, never by entry index. An RMW or scrub keeps
its entry until its final event, so its merge result and scrub result name
the entry.

A full-line write completes at admission and a partial write when its merge
is done. B leaves in AXI order per ID, so the B of a full-line write waits
behind an older partial write of the same ID whose merge is pending. A
cancelled partial write frees its write buffer line, leaves the line's old
content in place and returns SLVERR. A read chained behind it reads the old
line and returns SLVERR while the line stays uncorrectable.

Exclusive access
----------------

The rules of the exclusive monitor are listed below.

* An exclusive read sets its reservation at its own admission handshake,
  not when its data returns (case M3).
* Every admitted write line clears every overlapping reservation at its
  admission handshake. This includes partial writes, even when their write
  phase is later cancelled (case M4), and successful exclusive writes.
  Scrub write-backs and failed exclusive writes clear nothing.
* An exclusive write is resolved at its admission handshake. It succeeds
  when the reservation of its port and ID holds for its block, and being a
  write it then clears that reservation with every other overlapping one.
  A failed exclusive write is discarded at the grant, before the compare,
  and its B is OKAY.
* A successful partial exclusive write returns EXOKAY once merged, or
  SLVERR when its write phase is cancelled.
* Admission drives the snoop from a register, so a monitor sees a write
  one cycle after its handshake. In that cycle the monitor applies the
  snoop before its exclusive check and before it picks the slot of a new
  reservation, and a reservation set in that cycle is kept. An exclusive
  write admitted in the cycle after a write to its block therefore fails,
  and an exclusive read admitted then keeps its reservation. Admission is
  atomic in the message model, so this timing is checked by the port
  checker's assertions, the port unit test and ``test_excl_write_race``.

The model's monitor is exact. With four reservations a port, the RTL may
also fail an exclusive write whose reservation was replaced, but it must
never let one succeed after a write to its block.

Counterexamples
===============

The counterexamples found while the models were written are listed below.
Each one is the shortest trace that rumur reports when the named constant
of the model is set to false. Cases P1 to P7 use the index chosen at the
grant and cases L1 to L4 the index chosen at the insert, with the other
scheme switched off by its ``CHECK_INDEX_AT_`` constant. Cycle numbers count
from the first grant, and X is one line.

.. list-table::
   :header-rows: 1
   :widths: 6 44 25 25

   * - Case
     - Failing case, step by step
     - Fix
     - Top-level test
   * - M1
     - ``CANCEL_IS_FINAL``. Port 1's partial write to X is admitted (entry
       1), then port 0's read of X (entry 2, waiting on 1) and a scrub of X
       (entry 0, waiting on 2). X becomes uncorrectable. Entry 1 issues its
       read CAS, the merge read is uncorrectable, the write phase is
       cancelled and B returns SLVERR. Entry 1 never issues a write CAS, so
       entries 2 and 0 wait forever.
     - The cancel is a final event on retire[1]. It frees the entry and the
       write buffer line and releases the successors.
     - ``test_rmw_cancel_releases_chain``. A partial write to a line with
       a double-bit error, with a read and a write from other ports queued
       behind it. All complete, and the read and the partial write return
       SLVERR.
   * - M2
     - ``SCRUB_FINAL_AT_RESULT``. A scrub of X is admitted (entry 1), then
       port 0's full write of X with new data (entry 2) and port 1's read of
       X (entry 0). X gets a correctable error. The scrub's read CAS
       releases entry 2, which writes the new data. The scrub result is
       correctable, and the write-back of the corrected old line overwrites
       the new data. The read returns the old data.
     - A scrub releases at its write-back CAS, or at its result when no
       write-back follows.
     - ``test_scrub_writeback_vs_port_write``. A single-bit error, then a
       scrub and a port write of the line admitted back to back, then a
       read.
   * - M3
     - ``EXCL_SET_AT_ADMIT``. Port 1's exclusive read of X is admitted. Port
       0's write of X is admitted and clears nothing, because no
       reservation exists yet. The exclusive read returns the data from
       before that write and only then sets the reservation. Port 1's
       exclusive write succeeds and overwrites a write its read never saw.
     - The reservation is set at the exclusive read's admission handshake.
     - ``test_excl_write_after_read_admit``. Another port's write is
       admitted between an exclusive read's admission and its R.
   * - M4
     - ``SNOOP_PARTIAL``. As M3 with port 0's partial write, which does not
       snoop because it completes later. The exclusive write succeeds.
     - Every admitted write line snoops at its handshake, partial writes
       included.
     - ``test_excl_vs_partial_write``. A partial write from another port
       between an exclusive read and its exclusive write.
   * - P1
     - ``COMPARE_PIPELINE``. Cycle 0 grants X to index 2 and cycle 1 grants
       X to index 3. In cycle 2, request 3 in A1 finds no tail entry,
       because request 2 is still in A2. Both become tails of X and may
       issue in either order.
     - A1 also compares against A2 and A3.
     - ``test_chain_back_to_back``. A write and a read of one line from two
       ports in consecutive cycles.
   * - P2
     - ``INSERT_SEES_COMPARE``. Cycle 0 grants X to 2 and cycle 2 grants X
       to 0. In cycle 3, request 0 in A1 matches request 2 in A3, but 2 is
       inserted with its tail bit still set. X has two tails.
     - The insert writes the tail bit cleared by the A1 match of the same
       cycle.
     - ``test_chain_compare_at_insert``. Two requests to one line two cycles
       apart, then a third.
   * - P3
     - ``COMPARE_APPLIES_RETIRE``. Cycle 0 grants X to 2, which is inserted as
       tail in cycle 3, when X is granted to 1. In cycle 4, request 1 in A1
       matches entry 2 in the cycle that 2 issues its final CAS. Request 1
       keeps a wait on the free index 2, which never retires again. If 2 is
       handed out to a younger request of X, 1 waits on a younger entry.
     - A match on an entry with a final event in the same cycle gives no
       predecessor.
     - ``test_chain_retire_at_compare``. The gap between a line's last queued
       access and a new request to it is swept so that the compare falls in
       the final-CAS cycle.
   * - P4
     - ``CARRY_APPLIES_RETIRE``. Cycle 0 grants X to 2 and cycle 2 grants X to
       0. In cycle 3, request 0 in A1 matches request 2, which A3 inserts in
       that cycle. Entry 2 issues its final CAS in cycle 4 while request 0
       is in A2, and 0 reaches A3 waiting on the free index 2.
     - A2 clears its wait on a final event naming its predecessor.
     - ``test_chain_retire_in_pipeline``. The same sweep with the final CAS
       one cycle after the compare.
   * - P5
     - ``INSERT_APPLIES_RETIRE``. Cycles 0 and 1 grant X to 2 and 3. Request 3
       takes request 2 in A2 as predecessor in cycle 2. Entry 2 is inserted
       in cycle 3 and issues its final CAS in cycle 4, the cycle in which 3
       is inserted. Entry 3 waits on the free index 2.
     - The insert clears the wait on a final event of the same cycle.
     - ``test_chain_retire_at_insert``. Back-to-back requests to one line
       with the first issuing its final CAS as soon as it is inserted.
   * - P6
     - ``STAGES_SEE_RETIRE_1``. Entry 2 for X is inserted as tail. In cycle
       4, X is granted to 3 and entry 2 issues its RMW read CAS. In cycle
       5, entry 2 is cancelled on retire[1] while request 3 matches it in
       A1. The stage sees only retire[0], so 3 waits on the free index 2.
     - Every stage applies retire[0] and retire[1].
     - ``test_chain_cancel_in_pipeline``. A partial write with an
       uncorrectable merge read, and a request to the same line timed
       against the cancel.
   * - P7
     - ``DROP_CLEARS_NOTHING``. Cycle 0 grants X to 2 and cycle 1 grants X
       to 3, a request that is dropped. In cycle 2, request 3 in A1 matches
       request 2 in A2, clears its tail flag and leaves, and X is granted to
       0. In cycle 3, request 0 finds no tail for X and takes no
       predecessor. Entry 0 issues before entry 2.
     - A dropped request changes no tail bit.
     - ``test_chain_dropped_request``. A port access to a line of the
       offline rank between the profiler's fill and compare of that line.
   * - L1
     - ``COMPARE_APPLIES_RETIRE``. Cycles 0 and 2 grant X. The first request
       is inserted as entry 0 in cycle 3. In cycle 4 the second request
       compares in A2 and matches entry 0 in the cycle that entry 0 issues
       its final CAS. The insert in cycle 5 sees no final event and writes
       the entry waiting on the free index 0.
     - The compare leaves out an entry with a final event in its cycle.
     - ``test_chain_retire_at_compare``
   * - L2
     - ``INSERT_APPLIES_RETIRE``. Cycles 0 and 1 grant X. In cycle 3 the
       first request is inserted as entry 0, and the second compares and
       links to it. In cycle 4 entry 0 issues its final CAS while the second
       is inserted with the link, and the new entry waits on the free index
       0.
     - The insert clears the wait on a final event naming the linked or
       matched predecessor in its cycle.
     - ``test_chain_retire_at_insert``
   * - L3
     - ``STAGES_SEE_RETIRE_1``. As L1, but entry 0 issues its RMW read CAS
       in cycle 4 while the second request matches it, and is cancelled on
       retire[1] in cycle 5, when the second request is inserted. The
       insert sees only retire[0] and waits on the free index 0.
     - The compare and the insert apply retire[0] and retire[1].
     - ``test_chain_cancel_in_pipeline``
   * - L4
     - ``COMPARE_PIPELINE``. Cycles 0 and 1 grant X. In cycle 3 the second
       request compares while the first is in A3 and not yet in the table.
       Without the link, both are inserted as tails of X.
     - The compare links to a request of the same line in A3.
     - ``test_chain_back_to_back``

Running the models
==================

``make model`` runs both models outside CI. It needs the rumur package.
Each verifier exits with a non-zero status on any error. The commands are
listed below.

.. code-block:: sh

   mkdir -p build/model
   rumur --threads 1 --pack-state off --output build/model/tdmc_order_msg.c model/tdmc_order_msg.m
   gcc -O2 -mcx16 -o build/model/tdmc_order_msg build/model/tdmc_order_msg.c -lpthread
   build/model/tdmc_order_msg
   rumur --threads 1 --pack-state off --output build/model/tdmc_order_pipe.c model/tdmc_order_pipe.m
   gcc -O2 -mcx16 -o build/model/tdmc_order_pipe build/model/tdmc_order_pipe.c -lpthread
   build/model/tdmc_order_pipe

A counterexample is reproduced by setting the named constant near the top of
the model to false and running the same commands. ``NO_SAME_CYCLE_REUSE``
set to false finds no error in either scheme (section 5.3).
