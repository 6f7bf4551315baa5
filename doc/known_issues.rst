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
     - Utilization is 65.8% at 8 Gb and 65.4% at 16 Gb against the 85% target
       (seed 25, 64,000-cycle windows, ``make test COVERAGE=1``), with 3.98
       and 4.35 CAS per ACT, CAS batches of 8.7 and 8.9 on average (4,233 of
       4,864 ending by the idle exit at 8 Gb) and runs of one direction of
       25.3 and 26.1 CAS. The lost-slot table of the README gives the causes.
       Before row runs and the idle-timed page close it was 68.6% and 67.8%
       with 2.69 and 2.73 CAS per ACT and batches of 9.6 CAS. Row runs keep a
       stream's row open until an owner of another row closes it, so fewer
       rows are ready when a batch starts. The rank batches of this build run
       one batch per rank and direction while the other direction has work,
       and the batches stay short; the direction phases of the architecture
       are not built (see features below). Guaranteed rates of 0 or 32 in
       place of the reset 64 gave 67.8% and 68.2% at 8 Gb on an earlier
       build, but 32 took the 16 Gb top-class read under the flood in
       ``test_perf_latency`` to 410 cycles against 284, so the rates stay as
       the test sets them.
   * - ``test_perf_stream_split``
     - The traffic of ``test_perf_stream`` with the two ports of each rank
       32 KB apart, so that they stream in different banks. Utilization is
       69.0% at 8 Gb and 68.4% at 16 Gb against the 85% target (seed 25,
       ``make test COVERAGE=1``) with 4.97 and 5.21 CAS per ACT. The build
       before row runs and the idle-timed close gave 80.2% and 78.5% with
       3.63 and 3.69 CAS per ACT. The batches at the start of which rows are
       open hold fewer hits (7.5 against 11.0 at 8 Gb on the monitor of an
       earlier run), because a row left by one stream now stays open until an
       owner of another row closes it with its own PRE. Single runs with
       ROW_IDLE 0, ROW_RUN 0, PAGE_IDLE 0, 8, 128 or 255, or the open policy,
       gave between 67.6% and 73.8% at 8 Gb, so no one field accounts for the
       drop, and the spread between such runs is about as large as the
       differences.
   * - ``unit_sched_prep``
     - In the class-0 random mix 8.5% of the ACTs are closed by a PRE before
       any CAS to their row (183 of 2,159 at seed 1, ``make test
       COVERAGE=1``), against a limit of 2%. The build before the row runs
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
       from a current-batch entry that was not pressing.
   * - ``unit_sched_rules``
     - The phases of direction phases fail, because direction phases are not
       built (see features below), and the row-run hand-over fails at the
       proof size (``make -f dv/unit/sched/unit.mk run-rules``, seeds 1 and
       2, which give the same result because the phases draw no random
       stimulus). At product size the phase-length phases see read phases
       of up to 64 CAS under SCHED_PHASE 16, a write batch that ended by its
       length is followed by reads instead of the other rank's writes, and
       after a read phase reached SCHED_PHASE with port 2's writes waiting
       the next CAS is not a write. Row idle protection and its lapse, the
       one-CAS row, the idle page close and the hand-over after ROW_RUN pass
       at product size. At the proof size, with one rank, rows of two streams
       sharing a bank served 35 CAS with the other row waiting since the
       32nd (ROW_RUN 32), one more than the two picks that the state two
       cycles before a command allows, although the bank changed hands 35
       times and no entry waited more than 90 cycles.
   * - ``test_dr26_write_only_share``
     - Port 2, guaranteed 0.199 lines a cycle and writing only, completes
       0.084 lines a cycle at 8 Gb and 0.092 at 16 Gb (42.1% and 46.1% of
       its share) while ports 0, 1 and 3 stream 2 KB reads (seed 56,
       ``make test COVERAGE=1``), against 95%. The build before row runs gave
       0.098 and 0.086 (49.3% and 43.0%). The direction phases with the
       deficit of the architecture gave 74.2% and 75.8% in a build that is
       not kept (see features below). Before the turn for owed writes (see features below) it
       completed 0.062 and 0.060. A signal trace of that build at 8 Gb showed
       port 2 below its rate in almost every cycle, with about 15 queued
       writes, 6 of them with their rows open, about 7 banks owned through
       the last owner group, and a ready write in at least 97% of the read
       cycles after the first 8,000, so the deficit and the owner groups
       worked. No write batch was
       announced, because one port's writes count only up to WR_MAX (16)
       toward WM_HIGH (40), and the guaranteed-rate exit fired in 3 of
       3,307 batches, because read batches end by the idle exit after about
       10 cycles and rarely reach GUAR_FLOOR (32). With the turn, write
       batches hold about 5 writes and come after about four read batches,
       and the data bus is used in 59.5% of the cycles at 8 Gb. A build
       that turned for any port with an issuable write and a deficit counted
       over every cycle with queued work (which also chose the owner group)
       gave port 2 83.4% and 81.7%, but the flooding port then turned every
       read batch, and ``test_perf_share_write`` fell to 70.4% and
       ``test_perf_share`` to 82.5% (8 Gb). A build with the ready-write
       rule, that deficit for the turn, and owed writes of the other rank
       holding off the low watermark gave 41.1% and 46.4%. All figures are
       from builds without coverage.
   * - ``test_dr31_stream_share``
     - Port 2, guaranteed 0.199 lines a cycle (RATE_GUAR 51) and streaming
       2 KB reads over rank 0, completes 0.127 lines a cycle at 8 Gb and
       0.137 at 16 Gb (63.7% and 68.8% of its share) while port 0 floods row
       misses into bank group 0 of rank 0 and ports 1 and 3 run as in
       ``test_perf_share``, against 95% (seed 62, ``make test COVERAGE=1``).
       Before row runs and the owner order by guaranteed rate port 2 got
       71.8% and 74.3%. Keeping 4 or 16 bursts outstanding on port 2 gave
       the same figures, so the stream is not held back by its own issue
       limit. A quarter of the stream's lines fall in bank group 0, as in
       review row R31, but where they wait has not been traced.
   * - ``test_rc5_refresh_zq_limit``
     - Top-class reads miss the latency-class bound when rank 0 may postpone
       eight refreshes and ZQCS falls due every 1,024 cycles (POSTPONE_MAX 8,
       ZQ_INTERVAL 1, 8 Gb, seed 59, ``make test``). Port 0 keeps 32 requests
       on rank 0, 80% of them writes, port 1 loads rank 1, port 2 streams
       top-class reads of rank 0 at one line in eight cycles, and port 3
       (class 3) issues 400 single reads of rank 0, 40 to 160 cycles apart.
       Each port 3 read must end within twice its unloaded mean plus one
       tRFC, 202.1 cycles. The worst takes 212 cycles. It took 266 before a
       REF requested on a closed rank gave way to a top-class request, an
       entry's age and class were held while its rank is blocked, and a
       pressing read on a held row could issue while its rank closes. With
       those rules and the direction phases of the architecture the worst
       was 184, so the rest of the miss comes from the rank batches of this
       build, and it has not been traced. The 16 Gb run
       (``test_rc5_refresh_zq_limit_16gb``) passes.

Failures at other seeds
=======================

The randomized top-level tests were run at seeds 300 to 330 on the RTL of
this build (``build/tb/obj/tdmc_tb`` of ``make -s -f dv/tb.mk tb``, run with
the plusargs of the ``sim`` target). ``test_random``, ``test_partial``,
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
as the witness's. In ``test_same_line_storm`` at seed 35 on a build of other scheduler rules
the witness's B left with its own line settled while the new write's line was
still open, which stopped the run on ``a_ww_b_ready``. The checker also
counted a cancel on a line index that the witness had settled and another
write had taken. Either fault gives the ``a_ww_b_resp`` signature (OKAY where
SLVERR was expected), and those runs were not traced one by one. The checker
now takes the witness's lines by its own W beats and counts a cancel only on
an unsettled witness line. On the RTL of this build all seventeen runs fail
as listed with the old checker and pass with the new one (the testbench
binary run with the plusargs of the ``sim`` target).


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
     - Missed: 65.8% (8 Gb) and 65.4% (16 Gb), ``test_perf_stream``, and
       69.0% and 68.4%, ``test_perf_stream_split``, with row runs and the
       idle-timed page close (``make test COVERAGE=1``). Before those rules,
       with bank owners, the announced next batch and admission without
       rounds, 68.6% and 67.8%, and 80.2% and 78.5%. The best figures of any
       scheduler are these and 73.5% (an earlier attempt not kept). The
       direction phases of the architecture are not built (see features
       below).
   * - Random utilization 55%
     - Met: 62.4% (8 Gb) and 61.5% (16 Gb), ``test_perf_random`` (seed 26),
       with 11.2% and 11.0% of the ACTs closed before any CAS (see
       ``unit_sched_prep``). Before row runs and the idle-timed close it was
       63.2% and 62.6% with 10.9% and 10.8%.
   * - 95% of the guaranteed share under a port-0 flood
     - Met for ports that issue random full lines: 97.8% (8 Gb) and 100.0%
       (16 Gb), ``test_perf_share``, 110.5% and 109.1% while port 0 floods
       write row misses, ``test_perf_share_write``, and 0.213 lines a cycle
       against 0.119 for partial writes, ``test_dr11_partial_share``. Missed
       for a port that only writes, 42.1% (8 Gb) and 46.1% (16 Gb) of its
       share against three read streams, ``test_dr26_write_only_share``,
       and for a port that streams 2 KB reads at a guarantee of 0.2 lines a
       cycle under the flood, 63.7% and 68.8%, ``test_dr31_stream_share``.
   * - Latency-class bound
     - Missed with eight postponed refreshes and ZQCS due at 8 Gb, 212
       against 202.1 (``test_rc5_refresh_zq_limit``, see above), and at
       seed 2 of ``test_owner_stress``, 96 against 95.2, which CI does not
       run (``make -s -f dv/tb.mk sim``, seeds 1, 3 and 4 give 85, 90 and
       81 against 94, and CI's seed 57 gives 82 against 94). It was missed
       at 15 of seeds 300 to 330 of ``test_owner_stress`` too, worst 108
       against 94.2 (see failures at other seeds). A limit found by
       reasoning is listed under features (two class-3 reads of one bank).
       Met in the other tests (``make test COVERAGE=1``): worst 181 cycles
       against 204 (8 Gb) and 257 against 284 (16 Gb) under the flood, 173
       and 244 for a read of a line just written on rank 0,
       ``test_perf_latency`` (seed 33). With a row conflict on the read's
       bank timed against a forced refresh, 189 against 204 and 270 against
       284, ``test_refresh_row_conflict``. With the latency port's reads on
       a rank and direction that are neither current nor next, 170 against
       204 and 259 against 284, ``test_dr25_top_class_other_batch``. With
       forced ZQCS under a constant top-class read stream in the short
       timing set, 82 against 90, ``test_zq_top_class``. With eight
       postponed refreshes and ZQCS due at 16 Gb, 261 against 283.1,
       ``test_rc5_refresh_zq_limit_16gb``. A top-class read holding a bank
       against an inheriting write of another row across forced refreshes
       ends within 206 (8 Gb) and 285 (16 Gb) cycles against the bounds of
       237 and 317 that ``test_dr29_press_hand_over`` derives.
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
       only. With one rank configured the scheduler announced the other
       direction as the next batch in every cycle of the owner trace at the
       proof size, so every ready entry is in the current or the next batch
       and a holder that is not pressing never loses both. An entry that
       waits on a predecessor or on its read result is in neither batch,
       but no stimulus was found that makes such an entry hold a bank, so
       neither phase runs at one rank.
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
       (``test_owner_stress`` trace). Among bank owners a write that blocks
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
   * - Owner choice timing
     - The guaranteed-rate order adds one bit, compared beside the three-bit
       group rank, to every pair of the 48x48 owner compare and of the ACT
       and PRE picks. No synthesis has been run since, so the +235 ps slack
       of the owner choice is not confirmed.
   * - Direction phases
     - The scheduler still runs the rank batches of the specification
       (section Scheduling), one batch per rank and direction while the other
       direction has work. The direction phases of the architecture, with
       rank batches alternating inside a phase, SCHED_BATCH.SCHED_PHASE, a
       guaranteed-rate floor counted over the phase and a deficit counted
       only for entries not waiting behind their own port in the same bank,
       were built and measured but are not in this build, because three
       tests that pass here failed with them: ``test_perf_random`` 55.5% and
       54.7% against 55%, ``test_perf_share`` 91.2% and 92.2% against 95%,
       and ``test_owner_stress`` 103 cycles against 94. The same build gave
       ``test_perf_stream`` 67.6% and 66.3%, ``test_perf_stream_split``
       70.2% and 68.4% and ``test_dr26_write_only_share`` 74.2% and 75.8% of
       the share (8 Gb and 16 Gb, seeds of ``dv/tests/top.list``, ``make -s
       -f dv/tb.mk sim``). Together with row runs the streaming figures were
       67.0% and 66.3%, and 69.3% and 68.1%. SCHED_PHASE is held by the
       register file and has no effect. With current-batch heads always
       ahead of next-batch heads at admission, the phase build gave 67.4% and
       65.8% in place of 67.6% and 66.3%, so admission keeps its turns.
   * - Turn for owed writes
     - The architecture turns reads to writes only by the watermarks, the
       pressing entries and the guaranteed-rate exit. A port that only
       writes reaches none of them under read streams (see
       ``test_dr26_write_only_share``), so the announcement also turns
       reads to writes, without waiting for the other rank, for a port below
       its rate that has more than WM_LOW ready writes on a rank. The ready
       writes keep a port whose writes miss in one bank group from turning
       every batch. The rule raises the write-only share from 30% to 43% at
       worst and leaves ``test_perf_share`` and ``test_perf_share_write``
       at or near their figures, but does not give the share.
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
     - The REF that gives way to a top-class request, the age and class held
       while a rank is blocked, and the read that may issue on a closing rank
       were checked in simulation only. ``make formal`` and ``make
       formal-prove``, whose scheduler harness contains the refresh unit,
       were not run on them.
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
     - Missed before placement by 21.2 ps: ``make synth`` of the full design
       on the RTL of this build fails nine endpoints of the mode unit's ready
       counts (``ready_count`` -21.2 ps and ``port_wr_ready`` -18.6 ps),
       reached from the timing engine's legality state through an entry's
       ready flag. Taking these sums from members registered a cycle earlier
       removes the path: a build with that change, the direction phases and
       other scheduler changes, none of them in this build, gave +76.8 ps.
   * - Admission ready outputs
     - ``make synth SYNTH_TOP=tdmc_pnr_admit`` times the ten ready outputs of
       the admission wrapper (``port_rd_ready``, ``port_wr_ready``,
       ``scrub_ready`` and ``prof_ready``) at -255.8 ps to -107.3 ps before
       placement against the port budget of 30% of the period. Every other
       path of the wrapper has at least +198.5 ps. A ready is the grant of
       the arbitration, which a head's line address reaches through its rank
       and batch match, so it cannot be registered without an input stage in
       admission or a rank computed in the ports. The wrapper has not been
       laid out with this RTL.
   * - Review rows without a full top-level run
     - ``test_rc5_refresh_latency_bound``, the test of rows R10 and S5, runs
       at 8 Gb and at 16 Gb (``test_rc5_refresh_latency_bound_16gb``), worst
       178 cycles against 202.0 and 257 against 282.0 (seeds 24 and 58,
       ``make -f dv/tb.mk sim``). It programs
       POSTPONE_MAX 1 and the reset ZQ interval, so rank 0 owes at most one
       refresh and no ZQCS is issued in the run. Its reads arrive at random
       times and are not placed against the start of the forced-refresh
       block, so the S5 case (the read's ACT due one cycle after the block
       starts, behind a write of its row) is reached only by chance. The
       R10 conditions, eight postponed refreshes and a due ZQCS, are run by
       ``test_rc5_refresh_zq_limit`` and its 16 Gb run, which pass with 184
       against 202.1 and 261 against 283.1 (seeds 59 and 60).
       ``test_same_line_storm`` at seeds 35, 37 and 39 keeps the
       reset map, and the scrubber, which walks 428 to 479 lines in those
       runs, passes only the row-0 storm lines. ``test_same_line_storm_low_map``
       puts row bits 0 and 1 on line-address bits 2 and 3, so the storm
       lines are lines 144 to 155, and at seed 44 the scrubber passes all
       eight, six of them during wave 8 and two in the settle after it. No
       register narrows the walk, SCRUB_POS is read only and the smallest
       capacity is 2^25 lines, so no run scrubs a storm line twice.
   * - Layout
     - Two ``make pnr`` runs of nine have finished. The timing engine routes
       with no DRC violation and meets 2,500 ps at the slow and fast corners
       (+86.6 ps setup and +58.2 ps hold at the slow corner, ``make pnr
       RUN=timing``, with port delays counted from the ideal clock edge). The
       maintenance run routes every net with no DRC violation and meets setup
       at both corners and hold at the slow corner, but fails hold at the fast
       corner by 18.4 ps on the register-to-output path ``phymstr_late``
       (``make pnr RUN=maint``), which lost about 38 ps of hold slack between
       global and detailed routing. A second attempt with a 50 ps hold margin
       stopped in clock tree synthesis at the resizer's buffer limit, and a
       run at 30 ps has not been made. The write path reached global routing
       (+7.7 ps setup at the slow corner, no hold violation), and its
       detailed routing was killed for lack of memory at 19.4 GB. The
       profiler run failed detailed placement in clock tree synthesis with
       the hold buffers of its registered outputs at 24% utilization and now
       runs at 15%, not yet made. The
       read path reached global routing (+590.0 ps setup at the slow corner,
       no hold violation) and its detailed routing was stopped in the first
       iteration, and the register, port and scheduler runs were not
       started, so seven units are not shown to route and meet timing after
       layout. The scheduler run is at 16 of 48 entries, and its cell count
       at that size has not been measured.
   * - Gate-level simulation
     - ``make gate`` runs at ENTRIES=16, not 48. There ``test_smoke`` and the
       reset check from X in all three reset orders pass. The full-size
       netlist of ``make synth`` passes ``test_smoke`` and the reset check
       from X in all three orders. That netlist is of the commit before the
       last four scheduler changes, so neither check has run on the netlist
       of the present RTL.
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
