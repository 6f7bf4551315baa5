============
Known Issues
============

.. sectnum::

Failing tests
=============

The tests below run in ``make test`` and fail. Each is reported as a known
failure and does not fail CI. The reason given is what the failing run showed.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Reason
   * - ``test_perf_stream``
     - Utilization 65.6% at 8 Gb and 63.8% at 16 Gb against the 85% target
       (seed 25, 64,000-cycle windows, ``make test COVERAGE=1``) with bank
       owners, the announced next batch and admission without rounds, and
       65.6% and 63.4% after the pressing exit and the owner changes (same
       test and build). The monitor then showed CAS batches of 7.9 on
       average at 8 Gb, 4,642 of 5,340 of them ending by the idle exit and
       19 by their length, and the current batch holding 8.9 of the queued
       entries against 10.5 for the next and 19.9 for the other pairs.
       Guaranteed rates of 0 or 32 in place of the reset 64 gave 67.8% and
       68.2% at 8 Gb, but 32 took the 16 Gb top-class read under the flood in
       ``test_perf_latency`` to 410 cycles against 284, so the rates stay as
       the test sets them. Earlier schedulers reached 62.6% and 60.5% (rank
       batches with row guards) and 68.3% and 66.7% (direction only).
   * - ``unit_sched_prep``
     - In the class-0 random mix 8.0% of the ACTs are closed by a PRE before
       any CAS to their row (170 of 2,122 at seed 1, 9.5% before the owner
       and pressing-exit changes), against a limit of 2%. The figure is from
       a build without the rule that keeps rows held for another entry open,
       and the same figure was measured with it (``make test COVERAGE=1``,
       seed 1). A traced run counted the
       170: about 120 were rows opened for the current batch whose batch
       then ended, mostly by the idle exit while the rows waited for tRCD,
       and which a later batch of the other direction on that rank took
       before their CAS; about 30 were rows of owners outside both batches
       (a port below its guaranteed rate) taken by a current-batch entry,
       which the owner rules allow; about 15 were rows opened for the next
       batch that stopped being announced. Letting the idle exit wait while
       an entry of the batch held its bank brought the figure to 3.6%, but
       ``test_perf_random`` fell to 47.9% (8 Gb) and 47.3% (16 Gb) with
       11.8% and 12.1% of its ACTs still closed before any CAS, so that rule
       was removed.
   * - ``test_dr26_write_only_share``
     - Port 2, guaranteed 0.199 lines a cycle and writing only, completes
       0.060 lines a cycle at 8 Gb and 0.062 at 16 Gb while ports 0, 1 and 3
       stream 2 KB reads (seed 56), against 95% of its share. Only 3 of
       3,204 batches end by the guaranteed-rate exit and 2,945 by the idle
       exit, and the 417 write batches hold about 4.7 CAS each. Reading the
       scheduler shows a loop that keeps the exit from starting. A port's
       deficit grows only in cycles in which it has a ready entry in the
       other direction, its entries outside the current and next batch may
       own a bank only once the deficit makes it below its rate, and a row
       opened for its writes in a write batch passes to a current-batch read
       after the batch. Port 2 writes random rows, so its writes are rarely
       ready during a read batch. Its 16 counted writes never reach WM_HIGH
       (40) alone. Admission grants port 2 ahead of every batch head whenever
       its guaranteed bucket is full and its write quota (16) has room, so
       it is held by the quota while its queued writes wait. None of this
       has been confirmed by a signal trace.
   * - ``test_owner_stress``
     - Top-class reads miss the latency-class bound, twice the unloaded
       latency plus one tRFC, which is 94 cycles in the short timing set.
       With the pressing exit and the owner changes, 6 of 775 reads with at
       most one write of their line ahead miss it at seed 57 (``make test
       COVERAGE=1``), the worst at 114 cycles and the first at cycle 12716.
       The figures below are from the scheduler before those changes. There
       the first at seed 57 was a read of 0x508480 at cycle 30025 that took
       100 cycles with no write of its line queued and no REF or ZQCS of its
       rank during the wait, and 7 of 746 such reads missed the bound, the
       worst at 121 cycles. Seeds 1 to 10 failed the same way, with 7 to 21 such reads a seed and the worst at
       117 to 166 cycles. At seed 5 a read of a shared row on rank 1 took
       141 cycles with no write ahead and no maintenance of its rank. Reads
       behind two or more queued writes of their line are counted apart and
       not held to the bound (worst 306 cycles at seed 4). No
       reference-model mismatch, watchdog or transaction over its age-cap
       limit was seen in any seed. ``test_zq_top_class`` misses the same
       bound in the same timing set. In the DRAM command trace of the seed 5
       read (rank 1, bank group 3, bank 1, row 41), the bank was opened five
       times for rows 20 and 40 between the read's arrival at cycle 42925
       and its ACT at cycle 43044. One ACT of row 20 was closed by a PRE
       before any CAS, and row 20 was opened again seven cycles later for
       writes. Writes of row 20 were followed by reads of their lines. The
       specification lets a write that blocks any waiting read own a bank
       as an inheriting entry ahead of a younger class-3 read, whatever the
       class of that read, which would explain the trace. This has not been
       confirmed inside the scheduler.
   * - ``test_rc5_refresh_zq_limit``
     - Top-class reads miss the latency-class bound when rank 0 may postpone
       eight refreshes and ZQCS falls due every 1,024 cycles (POSTPONE_MAX 8,
       ZQ_INTERVAL 1, 8 Gb, seed 59, ``make -f dv/tb.mk sim``). Port 0 keeps
       32 requests on rank 0, 80% of them writes, port 1 loads rank 1, port
       2 streams top-class reads of rank 0 at one line in eight cycles, and
       port 3 (class 3) issues 400 single reads of rank 0, 40 to 160 cycles
       apart. Each port 3 read must end within twice its unloaded mean plus
       one tRFC, 202.1 cycles. Two of the 400 took longer. The worst, a read
       of 0x2f00dc0 (bank group 3, bank 0, row 376), had its AR at cycle
       38397 and its last R beat at cycle 38651 (254 cycles).

       No refresh deadline was missed. The controller's tick at cycle 38382
       made rank 0 owe eight refreshes. A top-class read of row 194 in the
       same bank, queued at cycle 38395, let the REF go first, so the rank
       was blocked at cycle 38398, PREA went at cycle 38412 and REF at cycle
       38422. No ZQCS of rank 0 came within 1,480 cycles of a REF while the
       traffic ran. Rank 0 owed at most eight refreshes after any tick, and
       its longest gap between REFs was 7.04 T_REFI. The testbench's count
       of nine owed refreshes includes one tick of the unloaded phase, in
       which CTRL.REF_EN is 0 and the controller counts no tick, so its
       figure is one above the controller's.

       The wait is in the scheduler. After tRFC the bank was opened four
       times in age order: at cycle 38562 for a port 0 write of row 9, at
       38587 for a port 0 write of row 13, at 38610 for the port 2 read of
       row 194 and at 38630 for the port 3 read, whose CAS went at cycle
       38637. Both writes were of class 2 when the rank was blocked and
       reached class 3 by waiting-time escalation during the block and
       tRFC, so they joined the class-3 owner group as its oldest entries.
       Top-class requests are then not served first after the REF. Even so,
       the older port 2 read of the same bank costs the port 3 read about
       one tRC, and the block, tRP, tRFC, one tRC and the unloaded latency
       add up to about 205 cycles, above the bound. These figures come from
       signal probes of the refresh and scheduler state that are not part
       of the testbench.
   * - ``test_rc5_refresh_zq_limit_16gb``
     - The same stimulus at 16 Gb (seed 60) against a bound of 283.1 cycles.
       Two of 400 reads took longer. The worst, a read of 0x2a84a80 (bank
       group 2, bank 0, row 340), had its AR at cycle 50967 and its last R
       beat at cycle 51352 (385 cycles). The tick at cycle 50942 made rank 0
       owe eight refreshes, a top-class read of row 20 in the same bank let
       the REF go first, the rank was blocked at cycle 50954 and REF went at
       cycle 50978, with no ZQCS of rank 0 in between. Rank 0 owed at most
       eight refreshes after any tick and its longest gap between REFs was
       7.26 T_REFI. After tRFC the bank was opened at cycles 51196, 51219,
       51242 and 51265 for four port 0 writes of class 3, at 51288 and
       51307 for two older port 2 reads and at 51331 for the port 3 read.
       Port 2's top-class reads reached 383 cycles.

Missed targets
==============

The targets below are the requirements' figures. Each line names the test that
measured it.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Target
     - Status
   * - Streaming utilization 85%
     - Missed after two attempts with bank owners, the announced next batch
       and admission without rounds: 65.6% (8 Gb) and 63.4% (16 Gb),
       ``test_perf_stream``, with CAS batches of 7.9 and 7.7 on average. The best
       figures of any scheduler are 68.3% and 66.7% (direction only) and
       73.5% (an earlier attempt not kept).
   * - Random utilization 55%
     - Met: 63.0% (8 Gb) and 61.7% (16 Gb), ``test_perf_random``, with
       11.3% and 11.0% of the ACTs closed before any CAS (see
       ``unit_sched_prep``).
   * - 95% of the guaranteed share under a port-0 flood
     - Met: 104.2% (8 Gb) and 99.6% (16 Gb) for full lines,
       ``test_perf_share``, 111.8% and 111.0% while port 0 floods write row
       misses, ``test_perf_share_write``, and 0.186 lines a cycle against
       0.119 for partial writes, ``test_dr11_partial_share``. A port that
       only writes is held to 30% of its share, ``test_dr26_write_only_share``.
   * - Latency-class bound
     - Met: worst 181 cycles against 204 (8 Gb) and 239 against 284 (16 Gb)
       under the flood, 172 and 238 for a read of a line just written on
       rank 0, ``test_perf_latency``. With a row conflict on the read's bank
       timed against a forced refresh, 195 against 204 (8 Gb) and 275
       against 284 (16 Gb), ``test_refresh_row_conflict``. The bound moved
       from 202 and 282 because the unloaded latency rose by one cycle (an
       ACT now follows its entry's insertion by four cycles). With the
       latency port's reads on a rank and direction that are neither
       current nor next, 260 against 284, ``test_dr25_top_class_other_batch``.
       With forced ZQCS under a constant top-class read stream in the short
       timing set, 87 against 90, ``test_zq_top_class``. ``test_owner_stress`` misses it in the
       short timing set, see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Met, ``make coverage`` (figures in the README). Eight cover point bins
       are reached by no passing test and are listed with their reasons in
       ``dv/cov/exclusions.txt``: raw storage (the profiler) with write or
       read DBI on, an exclusive failure on a read, which cannot exist, and
       the DFI init handshake with a command pending.
   * - CI time: 30 minutes on eight cores
     - Met: a fresh clone took 23.0 minutes of wall time and 139 minutes of
       CPU time, with ``make formal`` running beside ``make test
       COVERAGE=1`` (a synthesis shared the machine).

Features not built or limited
=============================

The features and limits below are not yet as the specification or the
requirements ask.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - Limit
   * - Stale bank owners at one rank
     - The two stale-owner phases of ``unit_sched_owner`` run at two ranks
       only. With one rank configured the scheduler announced the other
       direction as the next batch in every cycle of the owner trace at the
       proof size, so every ready entry is in the current or the next batch
       and a holder that is not pressing never loses both. An entry that
       waits on a predecessor or on its read result is in neither batch,
       but no stimulus was found that makes such an entry hold a bank, so
       neither phase runs at one rank.
   * - Pressing entries and held rows
     - Three rules differ from the architecture. A pressing entry turns the
       direction only through the pressing exit, once its row is open, and
       the MIN_BATCH hold-off of the direction rules is not built: with it,
       an urgent write holding the bank of an urgent read deadlocked at the
       proof size, and exits for pressing entries whose rows were still
       closed turned the direction back and forth without a CAS
       (``age-short-sim`` traces). No CAS auto-precharges a row while
       another entry holds the bank for that row, whatever CTRL.PAGE_POLICY
       says, because a younger write hitting the row of an urgent RMW read
       closed it under the closed policy three times in a row
       (``age_small_bmc`` trace at step 57).
   * - Grant after a withdrawn request
     - A rank that gives up a requested REF, SRE or power-down entry stays
       blocked for two cycles and follows a grant that the refresh arbiter
       still delivers then, so the command that reaches the DRAM is never
       lost. The race was found by reasoning. No test delivers such a late
       grant, so this path is not exercised.
   * - Paired refresh windows
     - Refreshes of both ranks are issued in one window, but the window is
       not steered to a read/write turnaround.
   * - PHY master refresh gap at a short T_REFI
     - The gap across a mastership stays within nine T_REFI only while
       (POSTPONE_MAX + P) x (ceil(tRFC/4) + 2) cycles fit in T_REFI/4. The
       controller does not check this, so with 16 Gb devices at a T_REFI of
       3.9 us firmware must lower POSTPONE_MAX or PHYMSTR_MAX itself.
   * - Controller update acknowledge
     - A refresh keeps its deadline through a controller update only if the
       PHY drops ``dfi_ctrlupd_ack`` within 16 cycles of the request. The
       controller waits for the acknowledge to fall however long it takes.
   * - Per-byte inversion
     - The mode corrects nothing and, with read DBI on, detects only flips
       toward the strong value. ``make residual`` measures 0.22 to 0.37
       silently corrupted lines per line read at a flip rate of 2e-3.
   * - Pulled-in refresh
     - A read to an idle rank can wait up to one tRFC behind a refresh the rank
       pulled in.
   * - Age cap
     - The margin in the specification is derived by reasoning and checked by
       a simulation assertion. It is not proved. ``make formal`` proves queue
       invariants that a proof needs (``age_inv``), but ``make formal-prove``
       leaves the cap itself undecided at 3,600 seconds, and bounded checking
       reaches about 60 cycles in ten minutes against a cap of at least 112
       cycles at the proof size.
   * - Age cap at short timings
     - ``age-short-sim`` (ENTRIES 8, every rule of the margin at 1 nCK,
       AGE_THRESH 1, cap 112) passes, and seeds 1 to 30 of the same harness
       pass with longest waits of 73 to 106 cycles, after the pressing exit
       and the held-row precharge rule (see pressing entries and held rows).
       Before them seeds 1 to 30 waited 127 to 275 cycles. ``age_small_bmc``
       (``make formal-prove``, ENTRIES 2, cap 52) had found a wait of 53 at
       step 57. With both changes step 57 has no counterexample, but the task
       still fails: entry 0 waits past the cap at step 58 (31 minutes of
       abc bmc3). That trace has not been analysed. In a traced failure of an
       intermediate build, chains of partial writes took about 22 cycles a
       link (read CAS, result, write CAS, two turnarounds) against a slot of
       10. Whether the margin covers a chain of ENTRIES partial writes has
       not been shown.
   * - Completion proof
     - The requirement is proved by parts (formal/README, section
       Completion by parts). The chain, the scheduler entries, the write
       buffer, the data path, admission and the write side of the port
       front end (W beats into the buffer, write lines in order, no write
       to a held line) are proved by k-induction, the last two
       (``admit_kind``, ``port_wr_kind``) in ``make formal-prove``. The B order of the write side is
       stated (``port_b_kind``, ``make formal-prove``) but its induction is
       not closed, and exclusive, WRAP and FIXED writes are outside that
       harness. The read order and data of the port are checked only to
       depth 10, which ends before the port's queues can fill. That a line
       keeps its region attributes is proved only while the region table is
       unchanged. That every accepted transaction is answered (the
       liveness half of the requirement) is not proved, as the age cap is
       not. Of the bounded responses only the data path's are proved (a
       write CAS releases its buffer line and a read burst gives its result
       a fixed number of cycles later). No bound from a settled write line
       to its B or from a read result to its R beats is proved.
   * - Timing proof
     - ``make formal`` proves every scheduler timing rule unbounded by
       k-induction in all three two-bank layouts of the proof harness, each
       at one timing profile (two for the layout with one bank group). Four-bank interactions are not
       covered by the proof. The maintenance and power rules (tRFC, tMOD,
       tMRD, the ZQ times, tXS, tXSDLL, tXP, tXPR, tCKE, tCKESR) are proved
       with free maintenance sources and with the refresh and
       initialization units, but without a second initialization or the
       clock stop rules of the DFI unit.
   * - Clock target
     - The last finished ``make synth`` (+3.0 ps before placement, with ideal
       clocks and no wire load) predates the bank owners, the announced next
       batch, admission without rounds, the pressing exit and five earlier
       changes. A full-size synthesis of the RTL before the pressing exit
       was still in technology mapping of the scheduler after three and a
       half hours on a shared machine, so the timing of the owner choice,
       the pressing exit and the new admission order is not known.
   * - Review rows without a full top-level run
     - ``test_rc5_refresh_latency_bound``, the test of rows R10 and S5, runs
       at 8 Gb and at 16 Gb (``test_rc5_refresh_latency_bound_16gb``), worst
       177 cycles against 202.0 and 236 against 282.0 (seeds 24 and 58,
       ``make -f dv/tb.mk sim``). It programs
       POSTPONE_MAX 1 and the reset ZQ interval, so rank 0 owes at most one
       refresh and no ZQCS is issued in the run. Its reads arrive at random
       times and are not placed against the start of the forced-refresh
       block, so the S5 case (the read's ACT due one cycle after the block
       starts, behind a write of its row) is reached only by chance. The
       R10 conditions, eight postponed refreshes and a due ZQCS, are run by
       ``test_rc5_refresh_zq_limit`` and its 16 Gb run, which fail (see
       above). ``test_same_line_storm`` at seeds 35, 37 and 39 keeps the
       reset map, and the scrubber, which walks 428 to 479 lines in those
       runs, passes only the row-0 storm lines. ``test_same_line_storm_low_map``
       puts row bits 0 and 1 on line-address bits 2 and 3, so the storm
       lines are lines 144 to 155, and at seed 44 the scrubber passes all
       eight, six of them during wave 8 and two in the settle after it. No
       register narrows the walk, SCRUB_POS is read only and the smallest
       capacity is 2^25 lines, so no run scrubs a storm line twice.
   * - Layout
     - One ``make pnr`` run of nine has finished. The timing engine routes
       with no DRC violation and meets 2,500 ps at the slow and fast corners
       (+86.6 ps setup and +58.2 ps hold at the slow corner, ``make pnr
       RUN=timing``). The read path reached global routing (+590.0 ps setup
       at the slow corner, no hold violation) and its detailed routing was
       stopped in the first iteration, the write path run stopped after
       detailed placement, and the other six runs were not started, so
       eight units are not shown to route or to meet timing after layout.
       The scheduler run is at 16 of 48 entries, and its cell count at that
       size has not been measured.
   * - Gate-level simulation
     - ``make gate`` runs at ENTRIES=16, not 48. There ``test_smoke`` and the
       reset check from X in all three reset orders pass. The full-size
       netlist has not been synthesized from the current RTL, so neither
       check has run at full size.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
