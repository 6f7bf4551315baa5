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
     - Each port alternates 2 KB reads and writes at sequential addresses
       with eight bursts outstanding, ports 0 and 2 on rank 0 and ports 1
       and 3 on rank 1, the two ports of a rank 32 MB apart in the same
       banks. Utilization is 67.7% at 8 Gb and 67.6% at 16 Gb against the
       85% target (seed 25, 64,000-cycle windows, ``make -s -f dv/tb.mk sim``) with
       direction phases, with 3.62 and 3.80 CAS per ACT, CAS batches of 10.3
       and 10.5 on average (3,806 of 4,191 ending by the idle exit at 8 Gb,
       153 by length and 9 by the phase length) and direction phases of 24.1
       and 24.6 CAS. Before direction phases, with row runs and the
       idle-timed close, it was 65.8% and 65.4% (``make test COVERAGE=1``)
       with 3.98 and 4.35 CAS per ACT and batches of 8.7 CAS, and before
       those rules 68.6% and 67.8%. The batches still end mostly by the idle
       exit, after about 10 CAS, so phases stay near 25 CAS against
       SCHED_PHASE 64. Guaranteed rates of 0 or 32 in place of the reset 64
       gave 67.8% and 68.2% at 8 Gb on an earlier build, but 32 took the
       16 Gb top-class read under the flood in ``test_perf_latency`` to 410
       cycles against 284, so the rates stay as the test sets them.
       On the build that merges direction phases with the row-run,
       admission and refresh changes it is 67.7% and 66.5% with 3.75 and
       3.64 CAS per ACT (``build/tb/obj/tdmc_tb`` with the plusargs of the
       ``sim`` target).
   * - ``test_perf_stream_split``
     - The traffic of ``test_perf_stream`` with the two ports of each rank
       a further 32 KB apart, so that they stream in different banks.
       Utilization is 73.4% at 8 Gb and 71.9% at 16 Gb against the 85% target (seed 25,
       ``make -s -f dv/tb.mk sim``) with direction phases, with 4.89 and
       4.97 CAS per ACT, CAS batches of 12.6 and 12.5 (2,600 of 3,739 ending
       by the idle exit at 8 Gb and 638 by length) and direction phases of
       28.0 and 27.2 CAS. Before direction phases it was 69.0% and 68.4%
       (``make test COVERAGE=1``), and before row runs and the idle-timed
       close 80.2% and 78.5% with 3.63 and 3.69 CAS per ACT. Single runs of
       the build before direction phases with ROW_IDLE 0, ROW_RUN 0,
       PAGE_IDLE 0, 8, 128 or 255, or the open policy, gave between 67.6%
       and 73.8% at 8 Gb, so no one field accounts for the drop. On the
       build that merges direction phases with the row-run, admission and
       refresh changes it is 71.3% and 70.7% with 4.82 and 4.88 CAS per ACT
       (``build/tb/obj/tdmc_tb`` with the plusargs of the ``sim`` target).
   * - ``unit_sched_prep``
     - In the class-0 random mix 9.1% of the ACTs are closed by a PRE before
       any CAS to their row (198 of 2,175 at seed 1, ``make -s -f
       dv/unit/sched/unit.mk run-prep``), against a limit of 2%. The build before the row runs
       and the refresh and latency changes gave 9.6% (210 of 2,180), and
       8.0% (170 of 2,122) came before the two owner changes made for
       ``test_owner_stress``. Which change adds or removes closed rows, and
       how, has not been traced. A monitor of the scheduler at seed 1 found that
       146 of the 210 rows were opened for an owner of the current batch,
       the last batch exit before their PRE was the idle exit, and the PRE
       came from a current-batch entry of a later batch. This takeover is
       what the owner rules allow, because the owner is then in neither
       batch. Keeping such a row with its owner until its CAS, against every
       entry that is not urgent or of class 3, gave 1.7% and 0.8% at seeds 1
       and 2, but ``test_perf_random`` fell to 54.5% (8 Gb) and 54.0% (16 Gb)
       and ``test_perf_share`` to 92.6% for port 1 at 8 Gb. Keeping it for 24
       cycles after its ACT gave 7.3% and 5.2%. Neither rule was kept. The
       earlier rule that made the idle exit wait for held rows gave 3.6%
       with ``test_perf_random`` at 47.9% and 47.3%.
       Row runs and the idle-timed close leave the figure unchanged (210 of
       2,180 at seed 1), because the unit bench runs the open policy with
       the SCHED_ROW fields at 0. In a build with the mode unit that runs
       direction phases, it is 4.4% (90 of 2,056 at seed 1). A monitor in
       that build found 67 of the 90 rows closed
       within 16 cycles after an idle exit (41 within 4 cycles), 53 of them
       opened for a current-batch owner, and the PRE of 71 of them coming
       from a current-batch entry that was not pressing. In a copy of the
       RTL in which a held owner whose rank and direction had the current
       batch within the last N cycles also kept its bank against
       current-batch entries, seed 1 gave 8.4%, 7.1%, 5.6%, 2.3%, 0.3% and
       0.2% for N of 8, 16, 32, 64, 128 and 255, so most rows are taken long
       after their batch ended and before it returns. The same copy without
       the owner order by guaranteed rate gave ``test_perf_random`` 58.1%
       at 8 Gb for N of 64 and 54.8% for N of 128, against 62.4% without
       the rule, so none of these was kept.
   * - ``unit_sched_rules``
     - Every phase passes at product size (``make -f dv/unit/sched/unit.mk
       run-rules``, seeds 1 and 2, which give the same result because the
       phases draw no random stimulus). Three phases fail at the proof size.
       In the two phase-length phases and the phase-cap phase, reads of the
       8-entry queue pass AGE_THRESH (400) while a read phase runs, so in
       the cycle after the PHASE exit turns to writes an urgent read ends the
       write batch by the pressing exit before any write CAS, and a new read
       phase starts (a run of 306 read CAS against SCHED_PHASE 64 at seed 1,
       traced on the mode unit). The phases count runs of CAS of one
       direction on the command interface, so the empty write phase between
       them is not seen. The pressing exit ranks above the phase length in
       the specification, so the scheduler follows it, but the proof size
       then does not exercise the length rule. The row-run hand-over phase
       passes at the proof size on this build (71 hand-overs, longest wait
       93 cycles, in ``.ci/run``).
   * - ``test_dr26_write_only_share``
     - Port 2, guaranteed 0.199 lines a cycle (RATE_GUAR 51) and offered 0.22
       lines a cycle of random full-line writes with up to 32 outstanding,
       completes 0.120 lines a cycle at 8 Gb and 0.116 at 16 Gb (60.4% and
       58.3% of its share) while ports 0, 1 and 3, at RATE_GUAR 32, each keep
       eight 2 KB reads outstanding (seed 56, ``make -s -f dv/tb.mk sim``),
       against 95%. The build before direction phases gave 42.1% and 46.1%.
       The data bus is used in about half the cycles (17,270 CAS in 32,000 at
       8 Gb), and the readers get 0.14 lines a cycle each, so the channel has
       room. The write phases are short (5.0 CAS on average against 17.3 for
       the read phases, 1,552 phases at 8 Gb). Port 2's writes are random,
       and when a phase turns to them most of their rows are still held by the read
       streams, so the write batch has few row hits and the idle exit turns
       back to reads after a few CAS. A full-line write completes when it
       is admitted, so port 2's rate is the rate at which its queue entries
       are freed. Two variants were measured and not kept. Holding a phase
       that a guaranteed-rate turn opened, against the idle and watermark
       exits, while that port has queued writes or complete write lines
       waiting at its port and is below its rate, gave 74.3% and 72.6% (and
       73.4% and 72.2% with the turn announced), but ``test_perf_share``
       fell to 91.3% and 86.8%. The first build of direction phases, whose
       guaranteed-rate exit ended the batch at once for any port below its
       rate, gave 74.2% and 75.8% before row runs were merged and 66.0% and
       65.5% after, with ``test_perf_random`` and ``test_perf_share``
       failing. No derivation shows 95% to be out of reach, so the test is
       listed as failing.
   * - ``test_dr31_stream_share``
     - Port 2, guaranteed 0.199 lines a cycle (RATE_GUAR 51) and streaming
       2 KB reads over rank 0, completes 0.138 lines a cycle at 8 Gb and
       0.136 at 16 Gb (69.3% and 68.3% of its share, seed 62, ``make test
       COVERAGE=1``) while port 0 floods row misses into bank group 0 of
       rank 0 and ports 1 and 3 run as in ``test_perf_share``, against 95%.
       Keeping 4 or 16 bursts outstanding on port 2 gave the same figures,
       so the stream is not held back by its own issue limit. A DRAM
       command trace at 8 Gb of an earlier build, which ordered the owners
       by guaranteed rate, shows that the wait is not confined to bank
       group 0. The data bus is used in 45.2% of the cycles, and the
       stream's rows serve 4.1 CAS per ACT in every bank group alike,
       against 128 lines per row. Of 1,264 such rows, 720 were closed after
       three CAS or fewer, 725 by a PRE within 20 cycles of the stream's
       last CAS, and a closed row was opened again after a median of about
       30 cycles (63 in bank group 0). Port 2's reads issue only in read
       batches of rank 0, which hold 7.0 CAS on average and start with 3.6
       hits among 15.0 ready entries, and 2,986 of the 3,679 batches of all
       pairs end by the idle exit. A stream row in a batch of another rank
       or direction is protected neither by the current-batch hits nor,
       once ROW_IDLE has passed, by the row run. Copies of the RTL that
       ordered the rows a port below its rate had closed ahead of other rows
       of their bank, or kept such rows from a PRE, gave port 2 70.8% and
       62.2%. No rule was found that gives port 2 its share.
   * - ``test_witness_reserved_out``
     - The read reservations of ports 1 to 3 are set to 16 each and port 0
       reserves no read entry, so no read of port 0 is within its quota and
       the specification sets no bound on its wait. Port 0 keeps writing
       within its write reservation. The port witness checker still checks
       the read witness and stops the run on ``a_rw_bound`` after 69,467
       cycles against its bound of 69,466 (seed 72, ``make -s -f dv/tb.mk
       sim``). The checker does not leave out a stream without reservation
       while the reservations of all streams cover the 48 entries.

Failures at other seeds
=======================

The randomized top-level tests were run at seeds 300 to 330 on the RTL
before the row-run hand-over, the admission readies from a register and the
refresh and RMW hold rules of this build (``build/tb/obj/tdmc_tb`` of ``make
-s -f dv/tb.mk tb``, run with the plusargs of the ``sim`` target). ``test_random``, ``test_partial``,
``test_exclusive``, ``test_random_modes`` and ``test_same_line_storm`` ran
every seed in their own configuration and again with one of six plusarg sets
of the testbench README (one rank, bank hash, open policy, closed policy, the
recommended settings with SCRUB_INTERVAL 64, and one rank with bank hash and
the closed policy) chosen in turn by seed. ``test_same_line_storm`` also ran
every seed with ``+LOW_ROW_MAP=1``, ``test_owner_stress`` every seed in its
own configuration, and ``test_batch_stress`` every seed at 8 Gb and with
``+DENSITY=16``. No run that reached its end showed a scoreboard mismatch, and
no run showed a model violation or a watchdog. Of the 434 runs, 32 failed.
Seventeen of them stopped on ``a_ww_b_resp`` or ``a_ww_b_ready`` of the port
witness checker, and the other 15 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Run
     - Failure
   * - ``owner_stress``, 15 of 31 seeds
     - A top-class read of port 3 with one write ahead on its line exceeded
       the latency-class bound of the test (94.0 to 94.8 cycles) by 1 to 14
       cycles (seeds 302, 306, 309, 310, 313, 314, 315, 317, 321, 322, 323,
       324, 325, 328 and 330, worst 108 cycles at seed 330, clk cycle
       49,721). The data were correct in every run.

The seventeen witness failures were faults of the checker
(``rtl/chk/tdmc_port_witness_chk.sv``). It took the write witness's lines
from the line closes of its transaction slot, but the port frees that slot
when it loads the witness's B into the B register, and a new AW can take
the slot while BREADY holds that B. The new write's lines were then counted
as the witness's. In ``test_same_line_storm`` at seed 35 on an earlier build
the witness's B left with its own line settled while the new write's line was
still open, which stopped the run on ``a_ww_b_ready``. The checker also
counted a cancel on a line index that the witness had settled and another
write had taken. Either fault gives the ``a_ww_b_resp`` signature (OKAY where
SLVERR was expected), and those runs were not traced one by one. The checker
now takes the witness's lines by its own W beats and counts a cancel only on
an unsettled witness line. On the RTL of that sweep all seventeen runs fail
as listed with the old checker and pass with the new one (the testbench
binary run with the plusargs of the ``sim`` target). They were not run on
this build with the new checker.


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
     - Missed: 67.7% (8 Gb) and 67.6% (16 Gb), ``test_perf_stream``, and
       73.4% and 71.9%, ``test_perf_stream_split``, with direction phases
       (``make -s -f dv/tb.mk sim``, seed 25). Before direction phases, with
       row runs and the idle-timed page close, 65.8% and 65.4%, and 69.0%
       and 68.4% (``make test COVERAGE=1``). Before those rules, with bank
       owners, the announced next batch and admission without rounds, 68.6%
       and 67.8%, and 80.2% and 78.5%. The best figures of any scheduler are
       these and 73.5% (an earlier attempt not kept).
   * - Random utilization 55%
     - Met: 58.0% (8 Gb) and 57.0% (16 Gb), ``test_perf_random`` (seed 26,
       ``build/tb/obj/tdmc_tb`` with the plusargs of the ``sim`` target),
       with direction phases, the row-run hand-over, the admission readies
       from a register and the refresh rules. Direction phases alone gave
       58.2% and 57.2%, with 10.9% and 11.0% of the ACTs closed before any
       CAS (see ``unit_sched_prep``). Before direction phases it was 62.4% and 61.5% with 11.2% and 11.0%
       (``make test COVERAGE=1``), and before row runs and the idle-timed
       close 63.2% and 62.6%. Direction phases lengthen the runs of one
       direction to about 37 CAS, and the write batches that follow a turn
       start with fewer rows open (2.2 row hits against 4.2 before).
   * - 95% of the guaranteed share under a port-0 flood
     - Met for ports that issue random full lines: 97.4% (8 Gb) and 95.7%
       (16 Gb), ``test_perf_share``, 103.4% and 102.0% while port 0 floods
       write row misses, ``test_perf_share_write``, and 0.190 lines a cycle
       against 0.119 for partial writes, ``test_dr11_partial_share``, on the
       build that merges direction phases with the row-run, admission and
       refresh changes (``build/tb/obj/tdmc_tb`` with the plusargs of the
       ``sim`` target). Direction phases alone gave 96.3% and 95.1%, 103.5%
       and 99.5%, and 0.207. Before direction phases they were 97.8% and
       100.0%, 110.5% and 109.1%, and 0.213 (``make test COVERAGE=1``).
       ``test_perf_share`` has little margin at 16 Gb. While the idle exit
       checked every target on the ready counts summed from the members of
       the cycle before, it gave 96.4% and 93.2%. Missed for a port that
       only writes, 60.4% (8 Gb) and 58.3% (16 Gb) of its share against
       three read streams, ``test_dr26_write_only_share``, and for a port
       that streams 2 KB reads at a guarantee of 0.2 lines a cycle under the flood, 69.3% and
       68.3%, ``test_dr31_stream_share``.
   * - Latency-class bound
     - Missed at seeds 1 and 3 of ``test_owner_stress``, which CI does not
       run, 111 and 103 cycles against 96.0, on the build that merges
       direction phases with the row-run, admission and refresh changes. In
       both the read had one write of its line ahead and a REF of its rank
       in between. On the build of the refresh rules alone seed 3 gave 101
       against 94.0, and seeds 1, 2, 4 and 57 gave 86, 84, 85 and 85. There
       a forced REF of rank 0 started on an open rank
       with no top-class request waiting, the top-class read reached the
       queue two cycles later behind a class-3 partial write of its line,
       and it paid the block (18 cycles to the REF), tRFC, the merge read of
       the partial write and the write-to-read turnaround. A forced REF that
       found a row open does not give way to such a read, because a build in
       which it did blocked the rank at every gap of the top-class stream of
       ``test_zq_top_class`` and took that test to 97 against 90. On the
       merged build seeds 2, 4 and 57 give 91, 87 and 92 against 96.5, 96.0
       and 96.0. A scratch copy that selects the ready flag by a run-time
       switch gave 81 at seed 1 and 104 at seed 3 with the flag off, as
       before it. Seed 1 was not traced.
       A limit found by reasoning is listed under features (two class-3
       reads of one bank). Met in the other tests, on that build
       (``build/tb/obj/tdmc_tb`` with the plusargs of the ``sim`` target,
       seeds of ``dv/tests/top.list``): with eight postponed refreshes and
       ZQCS due, 168 against 204.0 (8 Gb) and 273 against 285.0 (16 Gb),
       ``test_rc5_refresh_zq_limit`` and its 16 Gb run, and with one, 167
       against 204.0 and 256 against 284.0,
       ``test_rc5_refresh_latency_bound`` and its 16 Gb run. Under the
       flood, 189 against 206.0 (8 Gb) and 278 against 286.0 (16 Gb), and
       155 and 248 for a read of a line just written on rank 0,
       ``test_perf_latency``. With a row conflict on the read's bank timed
       against a forced refresh, 189 against 206.0 and 269 against 286.0,
       ``test_refresh_row_conflict``. With the latency port's reads on a
       rank and direction that are neither current nor next, 175 against
       206.0 and 267 against 286.0, ``test_dr25_top_class_other_batch``.
       With forced ZQCS under a constant top-class read stream in the short
       timing set, 84 against 92, ``test_zq_top_class``. A top-class read
       holding a bank against an inheriting write of another row across
       forced refreshes ends within 207 (8 Gb) and 283 (16 Gb) cycles
       against the bounds of 239.0 and 319.0 that
       ``test_dr29_press_hand_over`` derives.
   * - Coverage: 90% of lines and branches, every cover point
     - Met, ``make coverage`` (figures in the README). Eight cover point bins
       are reached by no passing test and are listed with their reasons in
       ``dv/cov/exclusions.txt``: raw storage (the profiler) with write or
       read DBI on, an exclusive failure on a read, which cannot exist, and
       the DFI init handshake with a command pending.
   * - CI time: 30 minutes on eight cores
     - Met. A fresh clone took 15.9 minutes of wall time and 92.8 minutes of
       CPU time, with ``make formal`` running beside ``make test
       COVERAGE=1`` and a layout run on the machine for most of that time.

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
       only. They were written when a scheduler with one rank configured
       announced the other direction as the next batch in every cycle, so
       that every ready entry was in the current or the next batch. With
       direction phases a read phase at one rank announces its own reads,
       and a write waiting in it is in neither batch, but the two phases
       have not been extended to one rank.
   * - Pressing entries and held rows
     - Four rules differ from the architecture. A pressing entry turns the
       direction only through the pressing exit, once its row is open, and
       the MIN_BATCH hold-off of the direction rules is not built: with it,
       an urgent write holding the bank of an urgent read deadlocked at the
       proof size, and exits for pressing entries whose rows were still
       closed turned the direction back and forth without a CAS
       (``age-short-sim`` traces). No CAS auto-precharges a row while
       another entry holds the bank for that row, whatever CTRL.PAGE_POLICY
       says, because a younger write hitting the row of an urgent RMW read
       closed it under the closed policy three times in a row
       (``age_small_bmc`` trace at step 57). An urgent or class-3 RMW keeps
       the bank it holds from its read CAS to its write CAS, because its
       write lost the row to a class-0 read in that gap
       (``test_owner_stress`` trace). It takes that hold at its read CAS also
       when its row was already open, because such an RMW, which had issued
       no ACT and so held nothing, lost its row in the same way at seeds 1
       and 2 of ``test_owner_stress`` and its chained top-class read took 99
       and 101 cycles against 94.0 and 95.2. Among bank owners a write that blocks
       a waiting read ranks by the class and urgency it inherits from that
       read, so a write blocking a class-0 read ranks with its own batch.
   * - Row-run and idle-close bounds
     - Three rules of the specification give no bound that a test of the
       DFI commands can check exactly. Rows are served in runs of about
       ROW_RUN lines with no upper bound, so ``test_row_run_hand_over``
       allows ROW_RUN + 2 CAS from the two-cycle decision delay. The idle
       close is given no earlier than PAGE_IDLE + 2 cycles after the last
       CAS but with no latest cycle, and neither is the owner's PRE after the
       row-run protection lapses, so ``test_page_idle_close`` allows four
       cycles beyond the earliest. With one rank, "its rank has the current
       batch" and "the protection lapses when the rank's batch ends" disagree
       when the direction changes on the same rank, so after a partial
       write's write CAS the test checks only the earliest close.
   * - Row-run and page-policy checks
     - The scheduler checker counts CAS since ACT per bank from the command
       interface and judges each PRE and auto-precharge against the state
       two cycles earlier. A close inside a protected run passes when any
       urgent or class-3 entry of the bank for another row was queued then,
       not only when that entry was the owner. An idle close passes when no
       queued entry hit the row two cycles earlier and the row had no ACT or
       CAS for PAGE_IDLE + 2 cycles.
   * - Owner order by guaranteed rate
     - The architecture orders the entries of a port below its guaranteed
       rate first within each owner group (review row R31). This is not
       built, and the owner groups are ordered by age alone. With the rule,
       ``test_perf_stream_split`` gave 69.0% (8 Gb) and 68.4% (16 Gb) with
       4.97 and 5.21 CAS per ACT, and without it 78.2% and 76.9% with 6.82 and 6.74
       (``make -s -f dv/tb.mk sim``, seed 25). A copy of the RTL that kept
       the rule in the ACT and PRE picks only gave 78.2% at 8 Gb, and one
       that kept it in the owner choice only gave 73.1%, so most of the loss
       comes from the owner choice. In streaming every port is guaranteed a
       quarter of the channel and falls below its rate in turn, so the rule
       hands shared banks to whichever stream lags and keeps the two streams
       of a rank in the same banks. It did not help the case of R31 either,
       because the flooding port is below its own rate as well:
       on an earlier build ``test_dr31_stream_share`` gave port 2 63.7% and
       68.8% with it and 74.8% and 73.3% without it.
   * - Guaranteed-rate turn
     - The architecture lets any port below its guaranteed rate end a phase
       once the phase is GUAR_FLOOR cycles old. The scheduler differs in two
       ways, both stated in the specification (Direction rules). A port
       that has had a CAS in the phase does not turn it, because with the
       deficit of the architecture every port whose rate its traffic cannot
       reach is below its rate in almost every cycle. In the first build of
       direction phases, without this condition, the exit ended 1,507 of
       7,017 batches in ``test_perf_random`` and 531 of 4,218 in
       ``test_perf_share`` at 8 Gb, which gave 55.3% and 54.7% and a worst
       share of 88.4% and 86.7% (8 Gb and 16 Gb). A scratch copy of this
       scheduler without the condition gave a worst share of 84.5% and
       86.6%. The turn is also announced as the next batch,
       on the rank where the port has work and the other rank first, and
       taken when the current batch ends, instead of ending the batch at
       once. With the exit at once the worst share was 95.9% and 94.8% and
       ``test_dr26_write_only_share`` gave 48.7% and 48.6%, against 96.3%
       and 95.1%, and 62.1% and 59.9%, with the announced turn. All runs
       are seeds of ``dv/tests/top.list`` through the testbench binary.
   * - Announcement between a pressing entry and an owed port
     - Found by reasoning, not seen in a test. While the announced batch is
       of the current direction and has no pressing entry, a pressing entry
       of the current direction on the other rank renames it to that rank,
       and in the next cycle the guaranteed-rate rule renames it to the
       other direction. As long as both conditions hold the announcement
       changes every cycle, so the owners of the next-batch group change
       with it. The pressing entry itself owns its bank through its own
       group and ends the batch once its row is open, so the age cap and
       the latency bound do not depend on the announcement.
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
   * - Two class-3 reads of one bank
     - The latency-class bound can be missed when class-3 reads of two rows
       of one bank wait through a forced REF, because the younger opens its
       row one tRC after the older. By reasoning, a read
       queued just after the block starts then ends about 205 cycles after
       its AR at 8 Gb and 285 at 16 Gb, against 202.1 and 283.1: the block
       (13), tRP (6), tRFC, tRC (19) and about 22 from its ACT to its data.
       Serving it first only moves the tRC to the other read.
       ``test_rc5_refresh_zq_limit``, whose port 2 streams class-3 reads over
       the banks of the latency port, passes at seeds 59 and 60, but no test
       places a read against this case.
   * - Proofs after the refresh and block rules
     - With the REF withdrawal rules, the request gate after tRFC and the
       bank hold of a pressing RMW at its read CAS, the ``make formal`` tasks
       ``maint_kind``, ``maint_unit_kind``, ``timing_kind``,
       ``timing_bg_kind``, ``timing_rank_kind``, ``timing_short_kind``,
       ``age_inv`` and ``timing_bmc`` pass. ``maint_rank_kind`` and
       ``maint-unit-sim`` pass with the refresh rules but ran before the RMW
       hold change. ``timing_bg_bmc``, ``timing_rank_bmc``, ``sched-sim``,
       ``maint-sim``, ``age-short-sim`` and ``make formal-prove`` were not
       run on these rules.
   * - REF withdrawn at its PREA
     - The queue state reaches the refresh unit a cycle late, so a due or
       joined REF can be withdrawn in the cycle of its PREA or the next. The
       rank then loses its open rows without being refreshed. This was found
       by reasoning, and no test checks how often it happens.
   * - Pulled-in refresh
     - A read to an idle rank can wait up to one tRFC behind a refresh the rank
       pulled in.
   * - Age cap
     - The cap is not proved. At the proof size it is 1,174 cycles at eight
       entries and 306 at two. The induction now splits an entry's wait at
       the retirements of the entries ahead of it (formal/README, section
       Properties not proved), and ``a_age_cap`` no longer ends the
       induction counterexamples. What blocks the proof is ``a_head_cap``,
       the time an entry spends as the oldest queued entry, which needs an
       induction deeper than that time. ``age_small_kind`` (two entries,
       HEAD_CAP 40, k-induction of depth 50, in ``make formal-prove``, run
       with sby from a copy of the task) fails
       its base case at step 46 on a reachable trace in which a scrub read
       is the oldest entry for 41 cycles (its wait, 41 cycles, is far below
       the cap). No assertion failed in steps 0 to 45, and the step was
       unfinished after 2,549 s. At HEAD_CAP 48, run by hand with bitwuzla,
       no assertion failed in steps 0 to 55 of a bounded check, and the
       induction step of depth 58 failed on ``a_head_cap``, with a trace
       that was read only in part. The margin bounds the head time by no less
       than the share of one entry (152 cycles), and closing the proof needs
       stage timers below the head time, which were not written. ``age_kind`` was not run with the
       head invariants, and ``age_small_pdr`` and ``age_pdr`` (undecided
       after 3,238 s and 2,400 s in their last runs, before direction phases
       and row runs were merged) were not run again. The age tasks assume
       that every block and close episode of the refresh source lasts at most
       8 cycles, which also requires a grant within that time, and that
       bound is not proved. RANK_BATCH 0 is outside the bound, and
       ``a_age_cap`` of ``rtl/chk/tdmc_sched_age_chk.sv`` is off at that
       setting, so ``test_batch_stress`` checks no cap in its settings with
       RANK_BATCH 0. That checker takes the longest merge read it has seen
       as the merge latency, because the PHY's read latency limit is not a
       register.
   * - Head time of the age proof
     - The checker states the structural head invariants
       (``a_age_head_first``, ``a_age_head_wait``) but not the head bound
       and the split of the wait (``a_head_cap``, ``a_wait_ahead``). With an
       even share of the cap per entry, (cap + 1) / ENTRIES - 1 cycles at
       the head, ``test_owner_stress`` seed 57 stopped at time 39449000 of its log with
       entry 7 more than 108 cycles at the head (cap 5,268 at 48 entries).
       The margin lets the oldest entry wait for younger entries that hold a
       bank when it turns urgent, so the time at the head is no fixed share,
       and the two invariants were taken out of the checker. In the proof
       harness they hold HEAD_CAP as a parameter.
   * - Age cap at short timings
     - ``age-short-sim`` (ENTRIES 8, profile 3, AGE_THRESH 1, cap 1,174) passes
       on seeds 1, 2 and 4 with the direction phases and row runs, and seeds 1
       to 30 of the same build wait at most 66 to 100 cycles. The earlier bounded task at two entries (cap 52)
       found a wait of 53 cycles at step 58 on the scheduler before the bank
       hold of a pressing RMW: a class-3 partial write (entry 0) behind
       another partial write of the same bank lost its row to an urgent
       write of another row while its merge result returned (cycles 36 to
       42), and waited for that write's CAS, a PRE and an ACT. The margin had
       no term for the merge latency or for that second row change. The new
       margin holds both in every access, and the task was dropped because
       bounded checking cannot reach a cap of 306 cycles. One question from
       that trace is open for the scheduler: the idle exit ended the write
       batch in cycle 55 from the legal flags of cycles 52 and 53, although
       entry 0 was legal in cycle 54.
   * - Completion proof
     - The requirement is proved by parts (formal/README, section Completion
       by parts). The chain, the scheduler entries, the write buffer, the
       data path and admission are proved by k-induction, admission
       (``admit_kind``) in ``make formal-prove``. The port front end is
       proved by k-induction at 4 transactions and 8 lines only: read
       order, R data, write lines and B order per ID. At the product size
       (16 transactions, 32 lines) its write lines are proved
       (``port_wr_kind``), the induction step of its B properties
       (``port_b_kind``) was undecided after 44 minutes with bitwuzla and
       after 45 minutes with yices, so that task fails, and its read side is
       checked only to depth 10.
       Exclusive accesses and WRAP and FIXED bursts are outside both port
       harnesses. The port's read data is proved against the fill it was
       given, and the link to the last write of the line rests on the data
       path proofs, not on a memory model in the port harness. That a line
       keeps its region attributes is proved only while the region table is
       unchanged. That every accepted transaction is answered (the liveness
       half of the requirement) is proved at the port alone and only at 2
       transactions and 4 lines: with RREADY, BREADY, WVALID and
       admission's ready never low twice in a row, read lines answered
       within 3 cycles and write lines settled within 3 and released within
       6 cycles, every AR ends within 555 cycles (``port_rd_live_kind``)
       and every AW gets its B within 348 cycles (``port_wr_live_kind``).
       These bounds are what the invariants give, not worst cases. At that
       size the round-robin choice of the reorder buffer and of the B load
       never has more than one other transaction to prefer, so a starving
       pointer is not exercised: a copy of the reorder buffer whose pointer
       stays at 0 passes ``port_rd_live_kind``. At 4 transactions and 8
       lines (``port_rd_live4_kind``, ``port_wr_live4_kind``) the induction
       steps were undecided after 3,000 s with no counterexample, so the
       bounded response is not proved at 4 or more transactions or at the
       product size. Behind the port the
       answer needs the age cap, which is not proved. Of the other bounded
       responses only the data path's are proved (a write CAS releases its
       buffer line and a read burst gives its result a fixed number of
       cycles later).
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
     - Met before placement only, with little margin. ``make synth`` at
       full size gave +19.8 ps at ``clk`` with
       its 50 ps setup uncertainty on the RTL before the scheduler registered
       its configuration, on paths from the configuration registers through
       the pick stage into the owner choice's hold state. Those paths now
       start at the scheduler's own copy, and ``make synth`` has not been run
       on this RTL. The full design is laid out only unit by unit (Layout
       below).
   * - Admission ready outputs
     - Met before placement. ``make synth SYNTH_TOP=tdmc_pnr_admit`` times
       the ten ready outputs of the admission wrapper (``port_rd_ready``,
       ``port_wr_ready``, ``scrub_ready`` and ``prof_ready``) at +698.2 ps
       or more against the port budget of 30% of the period, and every path
       of the wrapper at +391.8 ps or more, the worst from a port's write
       request into the arbiter's turn pointers. Before admission picked its
       requester a cycle ahead the ready outputs had -255.8 ps to -107.3 ps.
       The pick adds a cycle to the admission of a line offered to an idle
       admission and accepts a stream at most every other cycle outside an
       exclusive write (interface, section Quality of service). The routed
       wrapper meets timing under the present constraints with +116.4 ps of
       setup and +32.1 ps of hold slack at the slow corner (``make pnr
       RUN=admit``, README layout table).
   * - Review rows without a full top-level run
     - ``test_rc5_refresh_latency_bound``, the test of rows R10 and S5, runs
       at 8 Gb and at 16 Gb (``test_rc5_refresh_latency_bound_16gb``), worst
       167 cycles against 204.0 and 256 against 284.0 (seeds 24 and 58,
       top-level testbench without coverage, on the build that merges
       direction phases with the row-run, admission and refresh changes). It programs
       POSTPONE_MAX 1 and the reset ZQ interval, so rank 0 owes at most one
       refresh and no ZQCS is issued in the run. Its reads arrive at random
       times and are not placed against the start of the forced-refresh
       block, so the S5 case (the read's ACT due one cycle after the block
       starts, behind a write of its row) is reached only by chance. The
       R10 conditions, eight postponed refreshes and a due ZQCS, are run by
       ``test_rc5_refresh_zq_limit`` and its 16 Gb run, which pass with 168
       against 204.0 and 273 against 285.0 (seeds 59 and 60).
       ``test_same_line_storm`` at seeds 35, 37 and 39 keeps the
       reset map, and the scrubber, which walks 428 to 479 lines in those
       runs, passes only the row-0 storm lines. ``test_same_line_storm_low_map``
       puts row bits 0 and 1 on line-address bits 2 and 3, so the storm
       lines are lines 144 to 155, and at seed 44 the scrubber passes all
       eight, six of them during wave 8 and two in the settle after it. No
       register narrows the walk, SCRUB_POS is read only and the smallest
       capacity is 2^25 lines, so no run scrubs a storm line twice.
   * - Layout
     - Seven ``make pnr`` runs of nine are signed off under the present
       constraints (README, Layout). The port and scheduler runs are missed,
       and ``make pnr`` fails for them. The port run reached +23.4 ps of
       setup slack after global routing, and its detailed routing was killed
       for lack of memory at 19.7 GB with 2,028 violations at 70% of its
       fourth iteration, because a second job ran beside it. The scheduler at
       16 entries reached +20.2 ps after global routing, and its detailed
       routing had 29,356 violations after its first iteration and was
       stopped at 23.0 GB in its second. The netlist of the whole design has
       no layout, so timing after placement is shown only for the signed-off
       units.
   * - Gate-level simulation
     - No netlist of this RTL has been simulated. The runs below are of the
       RTL before the scheduler registered its configuration. ``make gate``
       passed on its ENTRIES=16 netlist, before the reset proof was added,
       and the reset proof has not been run on that netlist. On the
       full-size netlist (``make gate GATE_ENTRIES=``) the
       cell check, ``test_smoke``, ``test_refresh_ranks``, the reset check
       from X in each order and the reset proof passed, and the
       initialization and refresh check from X fails: X reaches
       ``dfi_cs_n``, ``dfi_act_n``, ``dfi_address`` and ``dfi_odt`` from
       cycle 1,097, before the first REF. Traced back through the netlist, it
       starts at the scheduler's ``next_write`` register (``u_sched.u_mode``),
       which stays X through the reset. The mapped logic computes its next
       value under reset as ``q & ~s & s`` for an internal net ``s``, which is
       0 for every value but X in a four-state simulator. The reset proof
       (``make -f dv/gate/gate.mk reset-proof``) shows that this register and
       every other flop mapped with a reset, apart from the 264 waived ones
       whose RTL has no reset, take their reset value while ``rst_n`` is
       low. From ``next_write`` the X spreads through
       ``mode_write``, ``cur_rank_q`` and the owner groups to the pick stage.
       The same check passes on the RTL at full size (``make -f
       dv/gate/gate.mk init-check-rtl INIT_ENTRIES=``) and on the ENTRIES=16
       netlist, and the two-state gate-level runs reset the same netlist from
       random values. The reset proof does not see a register that the RTL
       resets but that synthesis maps without a reset in its name.
   * - PHY update against refresh
     - No REF is placed during a PHY update, and the refresh unit's
       last-moment lead has no allowance for one. A PHY update that holds the
       DFI inside a rank's last-moment lead lengthens that rank's refresh gap
       by up to its length, past (POSTPONE_MAX + 1) x T_REFI (interface,
       section PHY handshakes). ``test_phyupd_refresh_deadline`` holds an
       update for 10,000 cycles across the deadlines of both ranks.
       ``a_owed_bound`` and ``a_gap_bound`` allow every tick that falls while
       ``dfi_phyupd_req`` is high, until the rank is back within its limit,
       and the rank model widens its tREFI limit by 4 nCK for every cycle of
       the request.
   * - Owed refreshes above a lowered limit
     - After POSTPONE_MAX is lowered below the refreshes a rank owes, or
       after a PHY update held across its deadline, ``a_owed_bound`` and
       ``a_gap_bound`` require only that the owed count and the gap do not
       rise until they are back within the limit. A rank that then pays one
       REF per tick and stays above the limit is not flagged by the
       checker. ``test_postpone_limit_lowered`` checks the paydown from the
       pins at its own seed only.
   * - Checks found by reading
     - ``a_age_cap`` computes the cap from the present AGE_THRESH,
       RANK_BATCH and timing registers, not from the largest in force since
       the entry's insert, so lowering one of them while entries wait can
       stop a run. ``a_wait_bound`` of the CSR checker bounds every APB
       transfer by a fixed 256 ``pclk`` cycles whatever the clock ratio. The
       rank model times tREFI only from a rank's first REF, so a rank that
       never refreshes after initialization is not flagged by the model.
       None of the three has been run against a case that shows it.
   * - PHY master acknowledge after an MRS
     - In ``test_dbi_switch_phymstr_traffic`` a DBI switch's MRS went out
       after the PHY master request reached the controller and before its
       acknowledge, and the acknowledge came 4 cycles after the MRS, while
       tMOD was 6 cycles. ``test_dbi_switch_phymstr`` shows the same when its
       request arrives between the switch's MR0 and MR5 (seed 66, case 12).
       The specification does not say whether the acknowledge waits for tMOD
       after an MRS, or for tRFC after a preparation REF, and no check looks
       at the commands the PHY may send.
   * - PHY model acknowledge limit
     - The testbench PHY model still checks each PHY update acknowledge
       against DFI_UPD.PHYUPD_RESP, which the controller does not read, and
       the DFI hold monitor applies the same bound. The tests keep the reset
       value of 64, and the acknowledge comes D + 2 cycles after the last CAS
       (about 40 cycles with the test timings), so the check passes, but it
       is not the rule of the specification. No check compares the
       acknowledge with the cycle that the specification gives (D + 2 cycles
       after the last CAS, the fourth cycle after the request on an idle bus,
       or the second after the end of a controller update).
   * - Port witness step bound
     - ``a_rw_bound`` and ``a_ww_bound`` of the port witness checker bound
       each step of a witness by a limit computed from the configuration.
       At the reset values the limit is 69,466 cycles, about 500 times the
       longest step seen. Runs of 200,000 cycles of
       ``test_witness_rate_limit`` with a scratch port that never answers
       ID 3 were stopped by each bound on its own. The step is not checked
       in five tests whose controller updates fill more than half the ZQ
       interval (``test_phy_handshakes``, ``test_ctrlupd_due``,
       ``test_phyupd_in_ctrlupd``, ``test_ctrlupd_pre_zqcs``,
       ``test_ctrlupd_pre_ref``). By reading, the limit still counts waits
       that the specification leaves unbounded: a stream without a
       reservation while the reservations cover every entry
       (``test_witness_reserved_out``), class-3 heads of other ports, a PHY
       update held by the PHY, masterships that follow one another, CTRL
       writes that queue DBI switches and repeated run-time MR writes. Some
       terms are short of the wait they bound, by amounts the other terms
       cover at every tested setting: the token wait of an exclusive pair of
       partial lines (1,280 / RATE_MAX against 512 / RATE_MAX), the bus idle
       wait before an update or a mastership acknowledge, the write recovery
       ahead of a switch's PREA, and postponed REFs issued back to back. At
       T_REFI of 4 to 11 nCK with every other field at its largest value the
       32-bit sum wraps.
   * - AXI progress limit
     - ``a_progress`` of the AXI order checker bounds each gap with
       transactions outstanding and no R beat, B or W beat by 2 x LINES + 1
       steps (65 at the 32 buffer lines of a port) of the witness step bound
       plus one cycle each. At the reset values that is 4,515,355 cycles
       (``make -s -f dv/tb.mk sim TEST=smoke SEED=1``), past the drain limits
       of the tests and the 2,000,000-cycle testbench watchdog, so in the
       committed tests a port that never answers is stopped by those or by a
       witness bound first. The longest gap of ``test_witness_phymstr_hold``
       (seed 67) is 11,601 cycles against its limit of 4,144,855. The limit
       inherits the unbounded waits and short terms of the step bound listed
       above, and applies the step bound to WRAP, FIXED and exclusive bursts,
       which no witness follows. No gap is checked while controller updates
       fill more than half the ZQ interval (the five tests above and
       ``test_ctrlupd_back_to_back``), while
       RATE_MAX, BURST, RATE_GUAR, RANK_BATCH or a quota maximum of the port
       is 0, or after such a cycle until the port next has nothing
       outstanding, which can leave a busy port unchecked for the rest of a
       run.
   * - Mended checkers against planted faults
     - The five tests added with the mended ``a_req_stable``,
       ``a_pullin_bound`` and witness bounds fail on the earlier checkers
       and pass on the present ones. Only the witness bounds and
       ``a_progress`` have been shown to fire on a planted fault (a port that
       never answers ID 3, in copies of the RTL). With the witness checker
       unbound, the drain limit raised and ``+WATCHDOG=20000000``,
       ``test_random`` (seed 8) on such a copy was stopped by ``a_progress``
       of port 1 at clk cycle 4,520,484, after a gap of 4,515,356 cycles
       against its limit of 4,515,355. ``a_req_stable``, ``a_pullin_bound``,
       ``a_pullin_floor``, and the mended ``a_age_urgent``, ``a_owed_bound``,
       ``a_gap_bound``, ``a_req_held`` and ``a_rank_busy`` and the rank
       model's widened tREFI limit have not been run against one.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
   * - Seeds of the directed tests
     - A sweep of seeds 100 to 160 over twelve randomized tests (797 runs of
       ``make -f dv/tb.mk sim``), run on the scheduler before the owner order by
       inherited class and the turn for owed writes, found no data mismatch,
       assertion or watchdog. Two of the tests vary little with the seed, so their runs
       there say little more than one run. ``test_exclusive`` draws none of
       its 14 transactions from the seeded stream, so a seed changes only
       the write data, the pclk offset and the flops without reset, and
       ``test_partial`` draws only a few addresses of its 133 transactions.
   * - Read data after a core reset
     - The read path takes read data only while a read CAS waits for it, so
       data that the PHY returns after a core reset for reads issued before
       it is dropped. This holds only while initialization after the reset
       lasts longer than that return, which ends at most TRDDATA_EN +
       RD_DBI_ADD + 51 clocks after the last read CAS (129 clocks, 33 cycles,
       at the largest register values). Any initialization with DDR4 timings
       is far longer, but nothing stops firmware from programming shorter
       waits. ``test_core_reset_reads`` runs a PHY model that returns every
       read through the reset, at read latencies of 12 and 48 nCK.
   * - PHY still initialized after a core reset
     - The PHY is not reset with the core and can hold ``dfi_init_complete``
       high from the previous initialization. The sequence takes
       ``dfi_init_complete`` from the second cycle of ``dfi_init_start`` on,
       so after a core reset, as on any rerun, it relies on the PHY dropping
       ``dfi_init_complete`` in the cycle after ``dfi_init_start`` rises. The
       specification gives no such limit, and no test runs a PHY that drops
       it later.
