=============
Design review
=============

.. sectnum::

The plan was reviewed before design work began by reviewers who had only
the requirements and the plan. They worked concrete cases through it, such
as operations meeting on one line or bank, full queues, and errors and
resets in mid-operation, recomputed its budgets, and reported only faults
they could show with a failing case. The plan was then fixed. The ordering
models added the counterexamples they found, and a second reading of the
plan added five more cases. The models and their cases are described in
the ordering protocol models document.

Review table
============

Each fault is listed below with its severity, its fix and the test or run
that covers it. Rows R1 to R12 come from the first review, M1 to M4 from the
message model, P1 to P7 and L1 to L4 from the pipeline model with the entry
index chosen at the grant and at the insert, S1 to S5 from the second
reading, R13 to R17 from the review of rank batching, the ZQCS limit, the
run-time DBI switch and the PHY master rules, R18 to R22 from the review of
batch preparation, the batch exits and admission, and R23 to R27 from the
review of the bank owners, the announced next batch and admission without
rounds, and R28 to R32 from the review of direction phases, row runs, the
idle page close and the owner order by guaranteed rate. F1 and F2 are faults found by top-level tests, and F3 and F4 faults
found by the age cap proof and its simulation, in rules that no review row
covered.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Number
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R1
     - A request still in the admission pipeline has matched the tail entry
       of its line when that entry issues its final CAS and is freed. It is
       inserted waiting on the old index. If the index is handed to the next
       request for the line, the two wait on each other or on themselves.
     - high
     - Every admission stage applies the final-event broadcasts, a freed
       index is not handed out in the cycle it is freed, and an assertion
       checks that no entry waits on an invalid or younger entry.
     - ``make model``, ``test_dr01_chain_reuse``,
       ``make -f dv/unit/admit/unit.mk run`` (chain timing phase)
   * - R2
     - Port 0 writes a line and port 1 then reads it, with nothing else
       queued. The read waits behind the write, and write mode needs about
       40 writes or no reads, so neither issues. RMWs waiting for their
       write phase under three read streams, and a flooding port whose
       entries hold the mode, stall the same way.
     - high
     - Mode decisions count only entries that can issue, each port capped at
       its quota. Write mode is also entered for an urgent write or a write
       that blocks a waiting read, and is left when no write can issue.
     - ``test_dr02_lone_write``, ``make -f dv/unit/sched/unit.mk run``
       (lone write and partial writes against three read streams phases),
       formal age-cap run in ``formal/sched`` (age_pdr), not yet proved
   * - R3
     - Two CAS to one bank group, picked in consecutive cycles from
       eligibility computed before the first, are 4 nCK apart where tCCD_L
       is 8. tWTR, tRRD_L and tFAW break the same way, and a PRE and a CAS
       to one bank picked in one cycle break tRTP.
     - high
     - The legality masks include every command of the previous cycle, the
       picks of one cycle are checked against each other, and a pick that
       fails is dropped and retried.
     - rank model timing checker in every top-level test,
       ``test_dr03_timing_stress``, formal timing proofs in ``formal/sched``
       (timing_kind, timing_bg_kind and timing_rank_kind)
   * - R4
     - A copy master issues AW, then AR, and sends W only once the read data
       has arrived. With one in-order request stream a port, the AW blocks
       the AR behind it and nothing moves.
     - high
     - Each port has a read stream in AR order and a write stream in AW
       order, and a write line enters its stream once its data is buffered.
     - ``test_dr04_copy_master``
   * - R5
     - In per-byte inversion with read DBI on, a byte reads back
       contradicted. A partial write to its line merges the bad byte and
       re-encodes it as valid, so later reads return it with OKAY.
     - high
     - A merge read that is uncorrectable or contradicted cancels the write
       phase. The line keeps its old, still detectable content and B is
       SLVERR.
     - ``test_dr05_rmw_after_error`` (SEC/DED), ``test_coding_corners``
       (contradicted per-byte line, detected doubles in SEC/DED and 64-bit
       SEC, in both polarities)
   * - R6
     - During the profiler's hold the scrubber opens rows of the offline
       rank, which refreshes them, and writes raw data back as corrected.
       The idle rank may also enter self-refresh. The flip counts come out
       near zero or wrong.
     - high
     - Only the profiler's requests are admitted to an offline rank, the
       scrubber skips it without logging, and an offline rank never enters
       self-refresh.
     - ``test_profiler`` (scrubber running, self-refresh idle time shorter
       than the hold, counts checked against the rank model's flips)
   * - R7
     - A read to a rank leaving self-refresh waits only tXS, about 144
       cycles, and not tXSDLL of 1024 nCK. Entering self-refresh also
       dropped up to eight postponed refreshes.
     - high
     - tXSDLL is enforced before the first read, postponed refreshes are
       issued before self-refresh entry, and only the pulled-in credit is
       cleared on exit.
     - ``make -f dv/unit/sched/unit.mk run`` (power states and maintenance
       phase), ``test_sref_exit``
   * - R8
     - With a toggle handshake across the APB bridge, an APB reset alone
       after an odd number of accesses flips the request toggle and the core
       replays an access. A core reset can let the APB side complete with
       OKAY before it sees the reset.
     - medium
     - The bridge uses a four-phase level handshake, and after its own reset
       each side waits until the other side's level is low.
     - ``test_dr08_bridge_reset``, ``test_rc3_short_core_reset_apb``,
       ``test_core_reset``, ``test_apb_reset``
   * - R9
     - Streaming with 16 Gb devices, two ranks refreshed separately and read
       DBI on reaches 81% of peak against the 85% target.
     - high
     - Both ranks are refreshed in one window, batches are near 80 CAS with
       watermarks near 44 and 4, and the targets are measured with 8 Gb and
       16 Gb devices.
     - ``test_perf_stream`` at 8 Gb and 16 Gb
   * - R10
     - A top-class read arrives as its rank reaches eight postponed
       refreshes, with a precharge held by tWR and ZQCS due. It takes about
       217 cycles against a bound of 200 at 8 Gb.
     - medium
     - The rank is blocked ahead of the refresh deadline, ZQCS is deferred
       while a top-class request targets the rank, and top-class requests go
       first after REF.
     - ``test_rc5_refresh_latency_bound`` at 8 Gb and
       ``test_rc5_refresh_latency_bound_16gb`` pass with one postponed
       refresh and no ZQCS. With eight postponed refreshes and ZQCS due,
       ``test_rc5_refresh_zq_limit`` and
       ``test_rc5_refresh_zq_limit_16gb`` pass
   * - R11
     - Port 0's row-miss partial writes hold six of eight shared RMW slots
       through a whole write batch, and the other ports' partial writes
       drop to about 0.03 lines a cycle.
     - medium
     - The shared RMW buffer is removed. The merge goes into the partial
       write's own write buffer line, and token buckets charge an RMW as two
       lines.
     - ``test_dr11_partial_share``, ``make -f dv/unit/admit/unit.mk run``
       (partial-write flood share phases)
   * - R12
     - A top-class read chained behind a queued write waits until the write
       turns urgent, because write mode is never entered while a top-class
       read waits. No escalation threshold meets the latency bound.
     - high
     - A write, RMW or scrub that blocks a waiting read inherits the read's
       class and urgency, which costs one turnaround.
     - ``test_dr12_class_behind_write``
   * - M1
     - A partial write's merge read is uncorrectable and its write phase is
       cancelled. Its entry never issues the write CAS that would release
       it, so a read and a scrub of the line queued behind it wait forever.
     - high
     - The cancel is a final event on retire[1]. It frees the entry and the
       write buffer line and releases the successors.
     - ``make model``, ``test_rc1_cancel_releases_chain``,
       ``test_rmw_cancel_in_chain``
   * - M2
     - A scrub that released its successors at its read CAS lets a port
       write of the line go ahead. The scrub's result is correctable, and
       its write-back puts the old line over the port's data.
     - high
     - A scrub releases at its write-back CAS, or at its read result when
       no write-back follows.
     - ``make model``, ``test_scrub_vs_port_write``
   * - M3
     - An exclusive read's reservation is set when its data returns. A write
       from another port admitted between the read's admission and its data
       clears nothing, and the exclusive write then succeeds over it.
     - high
     - The reservation is set at the exclusive read's admission handshake.
     - ``make model``, ``test_excl_at_admission`` (the other write on either
       side of the exclusive read, both outcomes required)
   * - M4
     - A partial write from another port does not clear reservations
       because it completes later, and an exclusive write after it
       succeeds.
     - high
     - Every admitted write line clears overlapping reservations at its
       handshake, partial writes included.
     - ``make model``, ``test_excl_vs_partial_write``
   * - P1
     - Two requests to one line are granted in consecutive cycles. The
       younger compares only against queue entries, misses the older one in
       A2, and both become tails.
     - high
     - A1 compares against A2 and A3 as well as the tail entries.
     - ``make model``, ``test_chain_back_to_back``
   * - P2
     - A1 matches the request that A3 inserts in the same cycle, but the
       insert writes the old tail bit. The line has two tails.
     - high
     - The insert writes the tail bit cleared by the A1 match of the same
       cycle.
     - ``make model``, ``test_same_line_storm`` (section 2)
   * - P3
     - A request in A1 matches a tail entry in the cycle that entry issues
       its final CAS, and keeps a wait on the freed index.
     - high
     - A match on an entry with a final event in the same cycle gives no
       predecessor.
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase), ``test_same_line_storm`` (section 2)
   * - P4
     - The predecessor of a request in A2 issues its final CAS, and the
       request reaches A3 waiting on the freed index.
     - high
     - A2 clears its wait on a final event naming its predecessor.
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase), ``test_same_line_storm`` (section 2)
   * - P5
     - The predecessor of the request in A3 issues its final CAS in the
       insert cycle, and the entry is written waiting on the freed index.
     - high
     - The insert clears the wait on a final event of the same cycle.
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase), ``test_same_line_storm`` (section 2)
   * - P6
     - The admission stages apply only the final-CAS broadcast. An RMW
       cancelled on retire[1] while a younger request matches it leaves
       that request waiting on the freed index.
     - high
     - Every admission stage applies retire[0] and retire[1].
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase, retire[1]), ``test_same_line_storm`` (section 2)
   * - P7
     - A request that is dropped in A1 clears the tail flag of the request
       it matched. The next request for the line finds no tail and issues
       before the older one.
     - high
     - A dropped request changes no tail bit and takes no predecessor.
     - ``make model``, ``test_same_line_storm`` (section 2)
   * - L1
     - With the index chosen at the insert, the compare matches a tail
       entry in the cycle that entry issues its final CAS. The insert one
       cycle later no longer sees that event and waits on the freed index.
     - high
     - The compare leaves out an entry with a final event in its own cycle.
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase), ``test_same_line_storm`` (section 2)
   * - L2
     - A request linked to the request inserted in the cycle before is
       inserted in the cycle that its predecessor issues its final CAS, and
       waits on the freed index.
     - high
     - The insert clears the wait on a final event naming the linked or
       matched predecessor in its cycle.
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase), ``test_same_line_storm`` (section 2)
   * - L3
     - As L2 for an RMW cancelled on retire[1], when the insert applies only
       the final-CAS broadcast.
     - high
     - The compare and the insert apply retire[0] and retire[1].
     - ``make model``, ``make -f dv/unit/admit/unit.mk run`` (chain timing
       phase, retire[1]), ``test_same_line_storm`` (section 2)
   * - L4
     - Two requests to one line granted back to back. The younger compares
       while the older is in the insert stage and not yet in the table, so
       both become tails.
     - high
     - The compare links to a request of the same line in the insert stage.
     - ``make model``, ``test_chain_back_to_back``
   * - S1
     - Port 1's read waits behind port 0's partial write, whose merge read
       returns a double-bit error. The write CAS that would release the read
       is never issued, so the read and every later access to the line wait
       forever.
     - high
     - Fixed as M1. The cancel is a final event that frees the entry and
       write buffer line and releases the successors, also in a cycle with
       another entry's final CAS.
     - ``make model``, ``test_rc1_cancel_releases_chain``,
       ``test_rmw_cancel_in_chain``
   * - S2
     - Row hits to a bank's open row keep restarting tRTP, so the precharge
       that an urgent entry needs for another row never becomes legal. Its
       priority does not help, because PRE and CAS have separate slots.
     - high
     - While an urgent or top-class entry needs another row in a bank, CAS
       to the open row from lower-priority entries is withheld until the
       precharge has issued.
     - ``test_rc2_row_hit_starvation``, ``make -f dv/unit/sched/unit.mk
       run`` (row-hit flood phase), formal age-cap run in ``formal/sched``
       (age_pdr), not yet proved
   * - S3
     - A core reset of two clk cycles falls between two pclk edges during an
       APB access. The APB side never sees it and holds its request, while
       the core side waits for the request to go low, so the bus hangs until
       presetn.
     - high
     - The core-reset status stays set after rst_n is released until the
       APB side has acknowledged it, ended the pending access with PSLVERR
       and dropped its request.
     - ``test_rc3_short_core_reset_apb``
   * - S4
     - Write mode entered for one blocking or urgent write is left at once,
       because the write count is already below the low watermark. The next
       read restarts the turnaround, and the write passes the age cap while
       reads continue.
     - high
     - The low-watermark exit is ignored while an issuable write is urgent
       or blocks a waiting read. The exit for no issuable write during the
       programmed time stays.
     - ``test_rc4_write_mode_exit``, ``make -f dv/unit/sched/unit.mk run``
       (write blocking a read under read traffic phases)
   * - S5
     - A top-class read needs a row that a write has just used, and the
       forced-refresh block starts one cycle before its ACT. The tWR wait,
       the block and PREA to REF cost about 41 cycles plus tRFC against an
       allowance of 30 plus tRFC.
     - medium
     - The forced-refresh window opens one tREFI before the limit, the block
       starts when no top-class read waits for the rank, and REF is issued
       as soon as the rank's banks are precharged.
     - ``test_rc5_refresh_latency_bound`` at 8 Gb and
       ``test_rc5_refresh_latency_bound_16gb``, with reads at random times
       that are not placed against the start of the block
   * - R13
     - A top-class read is chained behind a write on rank 0. The write batch
       ends at the minimum batch, the next batch reads rank 1 for about 25
       CAS, and a forced refresh of rank 0 can follow. The read waits about
       50 cycles plus tRFC beyond unloaded, against 30 plus tRFC.
     - high
     - An urgent, top-class or inheriting entry ends the rank batch once its
       row is open, and the next batch starts on its rank and direction
       (exits PRESSING, WR_URGENT and WR_BLOCKING of the interface
       specification).
     - ``test_perf_latency`` (read-after-write phase at 8 Gb and 16 Gb),
       ``test_dr12_class_behind_write``, ``make -f dv/unit/sched/unit.mk run``
       (top-class read on the other rank)
   * - R14
     - While streaming, every port is below its guaranteed rate while the
       other direction runs, so each batch ends at the minimum batch. Port
       0's slow row-miss flood cuts every batch. Batches of 8 give 77% at
       16 Gb and batches of 16 give 84%.
     - high
     - A port below its rate may end a batch only after
       SCHED_BATCH.GUAR_FLOOR cycles (default 32), and its deficit grows
       only in cycles in which it has a ready entry in the other direction.
     - ``test_perf_stream``, ``test_perf_share`` (both print the lost-slot
       table), ``make -f dv/unit/sched/unit.mk run`` (guaranteed-rate exit
       phases)
   * - R15
     - Read DBI is enabled at run time while MR0 still holds CL 22, and the
       read-to-write and rank-switch gaps were converted from CL once. Read
       data and the next write's data collide on the bus for 2 nCK.
     - high
     - The base CL and the read DBI adder are held apart (TIM_LAT.CL and
       RD_DBI_ADD). A change of a DBI enable holds admission, drains,
       precharges and writes MR0 and MR5 to each rank, then switches the
       encode and decode settings and every value derived from the read
       latency in one cycle.
     - ``test_dbi_switch`` (the rank and PHY models check the read latency
       against MR0 and MR5), ``make -f dv/unit/dbi/unit.mk run``
   * - R16
     - A PHY master request with both ranks at eight postponed refreshes
       holds the bus past the refresh deadline. A state_sel 1 request naming
       the profiler's rank stops its clock or refreshes it in mid-hold
       without notice.
     - high
     - Before the acknowledge every owed refresh is issued and enough are
       pulled in for the longest mastership of the type (PHYMSTR_MAX). The
       pull-in covers seven T_REFI, so a PHYMSTR_MAX field above 7 is
       clamped and flagged (PHYMSTR_MAX.CLAMPED), and PHYMSTR_RESP holds the
       PHY's response limit and flags a late acknowledge. A profiled rank
       taken into self-refresh marks the run invalid (PROF_STATUS.INVALID,
       interrupt bit 7).
     - ``test_phymstr_refresh_gap`` (each field at its limit, both ranks
       loaded, a rank at its postponement limit), ``test_phy_handshakes`` and
       ``make -f dv/unit/maint/unit.mk run`` (PHY master credit and state_sel
       1 checks) pass. ``test_profiler`` covers the profiled rank.
   * - R17
     - A ZQCS forced at its limit just before a forced REF adds the block,
       tRP and tZQCS to the REF's cost, about 57 cycles plus tRFC for a
       top-class read against 30 plus tRFC.
     - medium
     - A due ZQCS is deferred for at most ZQ_LIMIT.LIMIT cycles, and a limit
       that expires within ZQ_LIMIT.GUARD of a REF of the rank moves the
       ZQCS to the middle of the refresh interval.
     - ``make -f dv/unit/maint/unit.mk run`` (forced ZQCS guard check)
       passes. ``test_zq_top_class`` fails on the latency bound, for reasons
       outside the ZQCS placement (see the known issues).
   * - R18
     - The watermark calls write mode, and no write is legal during the
       read-to-write gap. The idle exit returns to reads, a read restarts
       the gap, and the bus carries one read every three cycles and no
       write. A top-class read behind a write to its own line is blocked
       again by each new write.
     - high
     - The idle exit counts only after the batch's settle time (its own
       turnaround or rank switch) and never reverses a direction set by a
       direction rule or a pressing exit before the batch's first CAS.
     - ``make -f dv/unit/sched/unit.mk run`` (idle exit phase),
       ``test_dr12_class_behind_write``, ``test_perf_latency``,
       ``test_perf_stream`` (lost-slot table)
   * - R19
     - A top-class read's bank was just opened by port 0 to another row,
       and its ACT is due in the cycle the forced-refresh block starts. The
       block, tRP and tRFC cost 209 cycles against 200 at 8 Gb and 289
       against 280 at 16 Gb.
     - high
     - The block lasts the longest of tRAS after the last ACT, CWL + 4 + tWR
       after the last write and tRTP after the last read, not their sum. A
       top-class read that enters the queue for a bank open to another row,
       on a rank whose forced-refresh window is open, lets the REF go first.
     - ``test_refresh_row_conflict`` (row conflict timed against the forced
       REF, 201 cycles against 202 at 8 Gb and 281 against 282 at 16 Gb) and
       ``test_rc5_refresh_latency_bound`` pass. ``test_perf_latency``
   * - R20
     - Port 0 floods write misses into one bank group and stays below its
       rate, so its guaranteed-rate exit ends every read batch after 25 CAS.
       The write batch that follows holds only its slow misses and lasts
       about 137 cycles, and the other ports get 25 lines in 168 cycles.
     - high
     - The floor is counted in cycles, a port's deficit grows only in cycles
       in which it has a ready entry in the other direction, and toward the
       low watermark each source's writes count only up to its QUOTA_RES.
     - ``test_perf_share``, ``test_dr11_partial_share``,
       ``make -f dv/unit/sched/unit.mk run`` (guaranteed-rate exit phases)
   * - R21
     - Two ports per rank stream to the same four banks with different rows,
       each alternating reads and writes. Eight streams share 48 entries, so
       a batch holds about 14 lines, which gives 90% before refresh and 83%
       after it at 16 Gb.
     - high
     - Each port offers its read and write heads to admission, which
       prefers, within the token buckets and quotas, heads of the current or
       next batch. The scheduler drives both batches on ``batch_hint``.
     - ``test_perf_stream`` at 8 Gb and 16 Gb with the lost-slot table,
       ``test_perf_share``
   * - R22
     - Next-batch entries A (row 100) and younger B (row 200) share a bank.
       A's row opens, B's PRE closes it after tRAS and A's row opens again.
       About five of the nine ACTs that tFAW allows in a window are wasted in
       random traffic, and stream banks are closed when their batch starts.
     - high
     - Preparation opens at most one row per bank, that of the bank's oldest
       ready entry of the next batch, and no PRE closes a row with a queued
       hit of the current or next batch unless an urgent or top-class entry
       needs the bank.
     - ``make -f dv/unit/sched/unit.mk run`` (preparation order and PRE
       guard phases), ``unit_sched_prep`` (ACTs closed before any CAS in a
       class-0 random mix, failing, see the known issues),
       ``test_perf_random``
   * - R23
     - Four ports streaming keep their write buffers full. With the writes
       waiting at the ports counted toward both watermarks, the count never
       falls to the low watermark, the current and the next batch are both
       writes, every port offers its write head and no read enters the
       queue, so the age cap does not protect the reads.
     - high
     - Writes waiting at the ports count toward WM_HIGH only, and WM_LOW and
       every exit count queued writes. While the other direction has work, a
       direction lasts at most one batch length on each rank.
     - ``test_dr23_full_write_buffers`` (every read against the age cap, its
       unloaded latency and the refreshes of its wait) passes,
       ``test_perf_stream`` (read and write lines of each port over the
       window)
   * - R24
     - Ports 0 and 1 refill write batch W0 one for one, current batch before
       next, so R1 is never fed. W0 ends by its length with both ports at
       their quota with W0 entries, and R0 can never be admitted for them.
       Batches start empty, and streaming falls to about 64%.
     - high
     - Each port has a read and a write quota. Heads of the current and of
       the next batch take turns at admission, each falling back to the
       other.
     - Scheduler monitor figures of ``test_perf_stream`` (entries of each
       batch at its start, batch lengths), ``unit_admit_order`` (quota
       phase, a port at its write quota offering a read)
   * - R25
     - A top-class read whose rank and direction are neither current nor
       next waits behind every current and next head until its bucket fills
       (about 160 cycles) or its batch is announced, about 30 + 100 + 20
       cycles plus tRFC against twice 30 plus tRFC. A port with a write that
       matches a batch offers it instead of the top-class read.
     - high
     - Top-class heads go first at admission, above full buckets, and a port
       offers a top-class head before its other head.
     - ``test_dr25_top_class_other_batch`` (top-class reads of rank 0 while
       rank 1 carries both directions, and while every port writes, with
       the latency port's own writes matching a batch, at 8 Gb and 16 Gb)
       passes
   * - R26
     - Port 2 only writes, at a guarantee of 0.2 lines a cycle, while reads
       hold both batches. Its writes never own a bank and never become
       ready, so its deficit never counts and the guaranteed-rate exit never
       fires. It gets about 0.03 lines a cycle.
     - high
     - Entries of a port below its guaranteed rate may own banks, after the
       entries of the next batch.
     - ``test_dr26_write_only_share`` (port 2 writes at 0.22 lines a cycle
       against three 2 KB read streams, at 8 Gb and 16 Gb) fails. Port 2
       owns banks and has ready writes under this fix, but no write batch
       starts for it. A turn of the announced batch for owed writes was
       added and the share is still missed (see the known issues).
   * - R27
     - In random traffic R1 is announced and about ten rows of rank 1 are
       opened for it. The watermark then turns the direction, W1 takes those
       banks and closes the rows before any CAS, which wastes ten ACTs of
       the four-activate budget in every read and write cycle.
     - medium
     - A watermark turn takes effect at the batch after the announced one,
       and only a pressing entry renames the announced batch.
     - ``unit_sched_prep``, ``test_perf_random`` (ACTs closed before any
       CAS, 11.3% at 8 Gb with the bank owners against 1.9% before them, see
       the known issues for their causes),
       scheduler monitor figures of ``test_perf_random`` (batches started on
       the announced pair and renamed ones)
   * - R28
     - Port 2 only writes, into the banks of port 0's read stream, while
       three ports read. Inside a read phase the next batch is always the
       other rank's reads, so port 2's writes never own a bank, and its
       deficit, counted only while it has a ready entry, never grows. The
       phase length cap announces writes on rank 0, but port 2's first write
       is legal only about 28 cycles later (PRE, ACT and CAS), and the idle
       exit turns back to reads first. Port 2 writes only at the age cap,
       about 0.03 lines a cycle.
     - high
     - The idle exit never reverses a direction set by the guaranteed-rate
       or phase-length rules before the batch's first CAS. A port's deficit
       counts the cycles in which it has an issuable entry in the other
       direction that does not wait behind an entry of its own port for the
       same bank.
     - Not built: the direction phases are not in this build (see the known
       issues). ``test_dr26_write_only_share`` (port 2 writes at a guarantee
       of 0.2 lines a cycle against three 2 KB read streams, at 8 Gb and
       16 Gb) fails with 42.1% and 46.1% of the share. The phase-cap phase of
       ``unit_sched_rules`` (port 2's writes in the banks of port 0's read
       stream, the first write CAS due within PRE, ACT and CAS of the last
       read, with no read between) fails at both sizes. With the phases
       built and not kept it gave 74.2% and 75.8%, and the unit phase passed
       at product size.
   * - R29
     - A class-3 read T holds bank k after its ACT. Port 3 then reads a line
       queued behind port 1's write A, which is for another row of bank k,
       so A inherits class 3 and its write batch starts. A cannot take the
       bank, because pressing entries never take a bank from each other, T
       cannot end the batch before its minimum, and the idle exit may not
       reverse a direction set by an inheriting entry before the batch's
       first CAS. A forced REF precharges bank k, T owns it again and the
       same state returns, so ports 1 and 3 hang.
     - high
     - A batch that has issued no CAS, and has had none legal for two cycles
       after its turnaround, ends in favour of any pressing entry with a
       legal CAS, whatever set its direction.
     - ``test_dr29_press_hand_over`` (this sequence in three orders, timed
       across forced refreshes of the rank, with the testbench watchdog and
       a bound on the read of port 3 and the write CAS of port 1, at 8 Gb
       and 16 Gb) passes at seed 61, with the read of port 3 at most 206
       cycles at 8 Gb and 285 at 16 Gb against the test's bound of 237 and
       317, which adds the row change and turnaround behind A to the
       latency-class bound (204 and 284). The review state (a write batch
       of rank 0 current while T held the bank and the read waited behind A)
       was reached in 6 of 24 samples at 8 Gb and 3 of 24 at 16 Gb, and no
       sample hung. The rule of the fix belongs to the direction phases,
       which are not built.
   * - R30
     - Row protection (ROW_IDLE) applied between batches keeps a rank's last
       row for 16 cycles after its last CAS, so every row change between
       batches takes about 28 cycles instead of 14 after reads and 22 after
       writes. In the shared-bank stream at 16 Gb, batches of 22 then give
       82.6% and batches of 16 only 68.5%. The budget's figure of about 85%
       for batches of 16 was wrong even without it (about 81%).
     - medium
     - Row protection holds only while the row's rank has the current batch
       and lapses when that batch ends. The budget now gives 86.8%, 86%,
       85.6% and 81% for batches of 25, 22, 20 and 16.
     - ``test_perf_stream`` and ``test_perf_stream_split`` (both address
       layouts, with the monitor's batch and direction-phase lengths and
       CAS per ACT) fail, see the known issues. With row runs and the
       idle-timed close the shared-bank layout gives 69.3% (8 Gb) and 67.1%
       (16 Gb) with 3.72 and 3.67 CAS per ACT, and the split layout 78.2% and
       76.9% with 6.82 and 6.74 (65.8%, 65.4%, 69.0% and 68.4% with the
       owner order by guaranteed rate). Before those rules the figures were 68.6%
       and 67.8% with 2.69 and 2.73 CAS per ACT, and 80.2% and 78.5% with
       3.63 and 3.69. The row idle phase of ``unit_sched_rules`` also
       requires a row change owed at the end of rank 0's batch to be made
       before rank 0's next CAS, and passes at both sizes.
   * - R31
     - Port 0 floods row misses into bank group 0 while port 2 streams reads
       across all four bank groups at a guarantee of 0.2 lines a cycle.
       ROW_IDLE keeps each miss row, which serves one CAS, for 16 cycles,
       and port 2's lines in bank group 0 wait behind about four older
       port 0 misses of their bank, one for each batch of rank 0. Port 2 gets
       about 0.08 lines a cycle.
     - high
     - Only rows that have served at least two CAS are protected. Within
       each owner group, entries of a port below its guaranteed rate go
       first, then the oldest.
     - ``test_perf_share`` passes with 101.7% (8 Gb) and 96.9% (16 Gb) for
       its worst port and ``test_perf_share_write`` with 110.6% and 109.3%.
       ``test_dr31_stream_share`` (port 2 streams 2 KB reads over rank 0 at
       RATE_GUAR 51 under the flood, at 8 Gb and 16 Gb) fails with 63.7% and
       68.8%, see the known issues. The owner order by guaranteed rate is
       not built, because it cost the streaming tests about nine points (see
       the known issues). The one-CAS phase of
       ``unit_sched_rules`` (misses to one bank with ROW_IDLE 64, each PRE
       due within four cycles of becoming legal) passes at both sizes, as
       does the row idle phase that protects rows of two CAS or more.
   * - R32
     - One rank carries two read streams on the same banks and no writes.
       Port 0's hits keep owner precedence and the PRE exception, and once
       port 2 is at its read quota admission gives port 0 every slot. After
       ROW_RUN CAS nothing changes hands, and port 2's oldest entry waits
       until it is urgent.
     - medium
     - Once a row has served ROW_RUN CAS since its ACT, its hits lose owner
       precedence and the PRE exception, and the oldest entry for another
       row takes the bank.
     - The row run phases of ``unit_sched_rules`` (two read streams on one
       bank of one rank, port 2 at its read quota, with two ranks and with
       one rank configured) require the bank to change hands within two CAS
       after ROW_RUN and every entry to issue before AGE_THRESH. They pass at
       product size (52 hand-overs, longest wait 121 cycles) and at the proof
       size (71 hand-overs, longest wait 93 cycles), seeds 1 and 2.
       At the top level ``test_row_run_hand_over`` (ports 0 and 1 stream
       reads of two rows of one bank, one rank, seed 65) passes with runs of
       at most 33 CAS at ROW_RUN 32 and 10 CAS at ROW_RUN 8, against
       ROW_RUN + 2.
   * - F1
     - A REF, a ZQCS or the PREA ahead of them reaches the DFI while
       ``dfi_ctrlupd_req`` waits for ``dfi_ctrlupd_ack`` to fall, because the
       update hold stopped only ACT and CAS.
     - high
     - From three cycles before the request until the acknowledge falls no
       command of any source is picked. The DFI unit also parks any command
       that reaches its merge during the handshake, and a bound assertion
       reports a parked command. A refresh that falls due meanwhile waits, and
       the update gives way LEAD + 16 cycles before the end of an open
       forced-refresh window.
     - ``test_phy_handshakes``, ``test_ctrlupd_due``,
       ``test_reset_in_handshake`` and ``make -f dv/unit/maint/unit.mk run``
       pass, with the bound assertions on.
   * - F2
     - A forced REF falls due while the DBI switch precharges and writes MR0
       and MR5, and waits for the whole switch.
     - high
     - A REF is marked forced once its window opens, and the switch lets a
       forced REF go between its steps.
     - ``test_dbi_switch_refresh`` (switches started with a rank at its
       postponement limit, across the whole forced-refresh window) passes.
   * - F3
     - An urgent write holds the bank of an urgent read in a read batch.
       Pressing entries never take a bank from each other, and the write
       waits for MIN_BATCH reads that cannot issue, so neither entry
       moves. Letting the read take the bank instead lets it close the row
       of a scrub one cycle before the scrub's CAS.
     - high
     - A pressing entry ends the current batch once its row is open, and
       the batch that follows is its rank and direction. The MIN_BATCH
       hold-off for pressing entries is not built.
     - ``make -f formal/formal.mk age-short-sim`` passes, as do seeds 1 to
       30 of its harness. ``make -f dv/unit/sched/unit.mk run-owner`` at
       the proof size drains the two class-3 writes holding both banks.
       ``sched.age_small_bmc`` still fails, at step 58 (see the known
       issues).
   * - F4
     - Under the closed page policy a younger urgent write that hits the row
       held for an urgent RMW read issues its CAS with auto-precharge and
       closes that row. The read opens it again, and the next write does the
       same, until the read waits past the age cap.
     - high
     - No CAS auto-precharges a row while another entry holds the bank for
       that row.
     - ``make -f formal/formal.mk age-short-sim`` passes.
       ``sched.age_small_bmc``, whose trace found the fault at step 57, now
       fails at step 58 (see the known issues).

Same-line storm alignments
==========================

The admission stages cannot be seen from the ports, so ``test_same_line_storm``
counts what the testbench sees. It runs four ports with backpressure on four to
eight lines of one bank (rows 0, 1 and 2), with reads, full and partial writes,
single-byte writes, exclusive pairs, scrubs at the fastest interval, and single
and double flips left in the cells between waves. The handshake of a request is
its AR handshake, or for a write line the later of its AW handshake and its
last W beat. A column command is a RD or WR of the line in the DFI trace.
A request that meets no admission wait reaches each admission stage a fixed
number of cycles after its handshake, so handshakes spread around a CAS put
requests in every stage at that CAS.

The counts below are the sums over seeds 35, 37 and 39 (4, 6 and 8 lines, 24
waves each), for each offset in cycles from the first event to the second.

.. list-table::
   :header-rows: 1
   :widths: 32 7 7 7 7 7 7 7 7 7

   * - Pair of events on one line
     - -4
     - -3
     - -2
     - -1
     - 0
     - 1
     - 2
     - 3
     - 4
   * - Write line handshake, then read handshake
     - 17
     - 8
     - 11
     - 15
     - 19
     - 14
     - 11
     - 10
     - 22
   * - Read handshake, then write line handshake
     - 22
     - 10
     - 11
     - 14
     - 19
     - 15
     - 11
     - 8
     - 17
   * - Write line, then another write line
     - 15
     - 16
     - 28
     - 23
     - 12
     - 23
     - 28
     - 16
     - 15
   * - Write CAS, then read handshake
     - 12
     - 7
     - 14
     - 21
     - 11
     - 4
     - 14
     - 10
     - 14
   * - Write CAS, then write line handshake
     - 18
     - 22
     - 20
     - 13
     - 11
     - 21
     - 14
     - 13
     - 18
   * - Read CAS, then any request
     - 49
     - 38
     - 52
     - 65
     - 31
     - 42
     - 56
     - 50
     - 50

Every offset from -4 to 4 is reached for each pair, in particular a read
handshake in the cycle after a write line of the same line, and requests in
each of the four cycles after a write or read CAS of their line. The same
runs dropped 261 failed exclusive writes on storm lines (row P7) and
cancelled 48 merges whose read was uncorrectable (retire[1], rows P6 and
L3) while the other ports kept issuing to those lines. Which
admission stage a request occupied in a given cycle is not observed, so the
rows name this test as exercising their alignment, not as proving it. The
cycle-exact cases stay with the admission unit test and the pipeline model.
