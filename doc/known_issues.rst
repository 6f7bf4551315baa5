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
     - Utilization 67.0% at 8 Gb and 66.3% at 16 Gb against the 85% target
       (seed 25, ``make -s -f dv/tb.mk sim``) with direction phases, row runs
       and the idle-timed close together, with 42,884 CAS for 12,402 ACTs
       and 5,323 batches of 8.1 CAS at 8 Gb, 1,564 of them ending by the
       guaranteed-rate exit. With direction phases alone it was 67.6% and
       66.3%, against 68.6% and 67.8% before them with the same test and
       seed. At 8 Gb the
       monitor shows 5,746 CAS batches of 7.5 on average, 4,060 ending by
       the idle exit and 1,523 by the guaranteed-rate exit, 16,191 ACTs for
       43,266 CAS, and the current batch holding 9.2 of the queued entries
       against 12.3 for the next and 19.7 for the other direction. The
       four ports run at the reset RATE_GUAR of 64, which adds up to one
       line a cycle, so every port is below its rate while it has work in
       the other direction, and the guaranteed-rate exit ends most phases
       GUAR_FLOOR cycles after they start. A build that exempted ports
       already served in the phase from that exit gave 65.0% and 64.3%
       (about 370 guaranteed-rate exits), and the same build without the
       exemption but with SCHED_PHASE 32 gave 69.2% and 67.7%. In every
       one of these builds the current and next batch together held about
       21 of the queued entries on average and the other direction about
       20, which is about what the write and read reservations (WR_RES and
       RD_RES of 4 for each port) keep for the other direction.
       On the build with row runs, the guaranteed-rate order inside the
       owner groups and the adaptive policy that closes a row only for an
       entry of another row or after PAGE_IDLE cycles, but without direction
       phases, utilization is 66.9% at 8 Gb and 64.1%
       at 16 Gb (seed 25, ``make -s -f dv/tb.mk sim``), with 4.15 and 3.99
       CAS per ACT (42,828 CAS and 10,317 ACTs at 8 Gb). The build before
       these rules gave 68.6% and 67.8% with 2.69 and 2.73 CAS per ACT
       (43,932 CAS and 16,303 ACTs at 8 Gb). The batches still average 9.3
       CAS at 8 Gb, most of them ending by the idle exit, so the turnarounds
       and not the row changes set the figure. The earlier history follows.
       Utilization 65.6% at 8 Gb and 63.8% at 16 Gb against the 85% target
       (seed 25, 64,000-cycle windows, ``make test COVERAGE=1``) with bank
       owners, the announced next batch and admission without rounds, and
       65.6% and 63.4% after the pressing exit. With the owner order by
       inherited class and the turn for owed writes it is 68.6% and 67.8%
       (same test and build). The monitor then showed CAS batches of 9.6 on
       average at 8 Gb, 4,465 of 4,566 of them ending by the idle exit, and
       the current batch holding 9.5 of the queued entries against 11.9 for
       the next and 21.0 for the other pairs.
       Guaranteed rates of 0 or 32 in place of the reset 64 gave 67.8% and
       68.2% at 8 Gb, but 32 took the 16 Gb top-class read under the flood in
       ``test_perf_latency`` to 410 cycles against 284, so the rates stay as
       the test sets them. Earlier schedulers reached 62.6% and 60.5% (rank
       batches with row guards) and 68.3% and 66.7% (direction only).
   * - ``test_perf_stream_split``
     - The traffic of ``test_perf_stream`` with the two ports of each rank
       32 KB apart, so that they stream in different banks. Utilization is
       69.3% at 8 Gb and 68.1% at 16 Gb against the 85% target (seed 25,
       ``make -s -f dv/tb.mk sim``) with direction phases, row runs and the
       idle-timed close together (44,338 CAS for 10,911 ACTs at 8 Gb), and
       70.2% and 68.4% with direction phases alone, against 80.2% and 78.5%
       before either. At 8 Gb the monitor shows 5,319 batches of
       8.5 CAS on average, 3,385 ending by the idle exit and 1,576 by the
       guaranteed-rate exit, and 16,938 ACTs for 44,944 CAS. Phases turned
       by the guaranteed-rate exit find the rows of the other direction
       closed, because those entries are in neither batch until the turn.
       The cause of the loss against the scheduler before phases has not
       been traced further.
       On the build with row runs and without direction phases: Utilization is
       70.4% at 8 Gb and 67.6% at 16 Gb against the 85% target (seed 25,
       ``make -s -f dv/tb.mk sim``) with 5.32 and 5.05 CAS per ACT. The build
       before row runs and the idle-timed close gave 80.2% and 78.5% with
       3.63 and 3.69 CAS per ACT. The batches at the start of which rows are
       open hold fewer hits (7.5 against 11.0 at 8 Gb on the monitor), because
       a row left by one stream now stays open until an owner of another row
       closes it with its own PRE. Single runs with ROW_IDLE 0, ROW_RUN 0,
       PAGE_IDLE 0, 8, 128 or 255, or the open policy, gave between 67.6% and
       73.8% at 8 Gb, so no one field accounts for the drop, and the spread
       between such runs is about as large as the differences.
   * - ``unit_sched_prep``
     - In the class-0 random mix 9.6% of the ACTs are closed by a PRE before
       any CAS to their row (210 of 2,180 at seed 1), against a limit of 2%.
       It was 8.0% (170 of 2,122) before the two owner changes made for
       ``test_owner_stress``, and which of them adds closed rows, and how,
       has not been traced. A monitor of the scheduler at seed 1 found that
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
     - Eight of the nine phases fail at product size and four of the seven
       run at the proof size (``make -f dv/unit/sched/unit.mk run-rules``,
       seeds 1 and 2, which give the same result because the phases draw no
       random stimulus). Direction phases held 352 to 380 read CAS and 29 to 84
       write CAS with the other direction working, against SCHED_PHASE 64
       and 16. A write batch that ended by its length inside a phase was
       followed by reads instead of the other rank's writes. A row that had
       served two or more CAS was closed two to four cycles after its last
       CAS for a class-0 owner of another row while its rank held the batch
       (ROW_IDLE 16). Under the adaptive policy rows were auto-precharged
       with no other row wanted, so each row of a stream arriving in bursts
       was opened up to four times, and at the proof size a row stayed open
       36 cycles after its last CAS with no hit queued (PAGE_IDLE 32). After
       a read phase reached SCHED_PHASE with port 2's writes waiting, reads
       went on until an entry waited 420 cycles. Two streams on one bank
       kept their rows for 35 CAS or more with the other row waiting
       (ROW_RUN 32), and an entry waited 423 cycles against AGE_THRESH 400,
       with one rank or two configured.
       The phase for rows that served one CAS passes at both sizes, and at
       the proof size the phase with SCHED_PHASE 64 and the phase cap into
       writes pass.
   * - ``test_dr26_write_only_share``
     - Port 2, guaranteed 0.199 lines a cycle and writing only, completes
       0.148 lines a cycle at 8 Gb and 0.151 at 16 Gb (74.2% and 75.8% of
       its share) while ports 0, 1 and 3 stream 2 KB reads (seed 56),
       against 95%, with direction phases alone. With row runs and the
       idle-timed close as well it is 66.0% and 65.5%. It was 49.3% and
       43.0% before direction phases. With phases alone, at 8 Gb
       580 of 3,606 batch ends are guaranteed-rate exits, and the write
       batches they open hold 2.6 CAS on average, because port 2's writes
       need a PRE and an ACT in banks that the read streams keep open. The
       readers, guaranteed 0.125 each, complete 0.137 to 0.139, and the data
       bus is used in 56% of the cycles. A build that kept a phase opened by
       the guaranteed-rate exit for as long as the ports it was opened for
       had work gave 69.9% and lowered ``test_perf_stream`` to 60.7%, so
       that hold was not kept.
   * - ``test_dr31_stream_share``
     - Port 2, guaranteed 0.199 lines a cycle (RATE_GUAR 51) and streaming
       2 KB reads over rank 0, completes 0.143 lines a cycle at 8 Gb and
       0.148 at 16 Gb (71.8% and 74.3% of its share) while port 0 floods row
       misses into bank group 0 of rank 0 and ports 1 and 3 run as in
       ``test_perf_share``, against 95% (seed 62, run on the RTL of main at
       d8478b5). Ports 1 and 3 get 106.0% and 105.9% at 8 Gb, 95.8% and
       99.1% at 16 Gb. Keeping 4 or 16 bursts outstanding on port 2 gave the
       same figures, so the stream is not held back by its own issue limit.
       A quarter of the stream's lines fall in bank group 0, which matches
       review row R31, but where they wait has not been traced.
   * - ``test_rc5_refresh_zq_limit``
     - Top-class reads miss the latency-class bound when rank 0 may postpone
       eight refreshes and ZQCS falls due every 1,024 cycles (POSTPONE_MAX 8,
       ZQ_INTERVAL 1, 8 Gb, seed 59, ``make -f dv/tb.mk sim``). Port 0 keeps
       32 requests on rank 0, 80% of them writes, port 1 loads rank 1, port
       2 streams top-class reads of rank 0 at one line in eight cycles, and
       port 3 (class 3) issues 400 single reads of rank 0, 40 to 160 cycles
       apart. Each port 3 read must end within twice its unloaded mean plus
       one tRFC, 202.1 cycles. With the owner order by inherited class and
       the turn for owed writes, one of the 400 took longer, 266 cycles,
       a read of 0x3f0ed40 with a REF of rank 0 during its wait (``make test
       COVERAGE=1``). The trace below is of the scheduler before those
       changes, where two of the 400 took longer. The worst, a read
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
       of the testbench. The same stimulus at 16 Gb
       (``test_rc5_refresh_zq_limit_16gb``, seed 60) passes with 283 cycles
       against a bound of 283.1, so with no margin (``make test
       COVERAGE=1``). Before the owner change it took 385 cycles, the bank
       being opened after tRFC for four port 0 writes of class 3 and two
       older port 2 reads ahead of the port 3 read.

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
     - Missed: 67.6% (8 Gb) and 66.3% (16 Gb), ``test_perf_stream``, and
       70.2% and 68.4% with the ports of each rank in different banks,
       ``test_perf_stream_split``, with direction phases. Before phases the
       figures were 68.6% and 67.8%, and 80.2% and 78.5%. The best figures
       of any scheduler in ``test_perf_stream`` are 73.5% (an earlier
       attempt not kept) and 69.2% (a phase build with SCHED_PHASE 32).
       With row runs and the idle-timed close but without phases they were
       66.9% and 64.1%, and 70.4% and 67.6%.
   * - Random utilization 55%
     - Missed at 16 Gb with direction phases: 55.3% (8 Gb) and 54.7%
       (16 Gb), ``test_perf_random``, with row runs as well, and 55.5% and
       54.7% with phases alone, against 63.2% and 62.6% before them.
       At 8 Gb 1,521 of 7,004 batch ends are guaranteed-rate exits (8 of
       5,522 before). GUAR_FLOOR 128 gave 56.9% and 56.6%, and a deficit
       counted only over entries with their row open gave 56.4% and 55.2%.
       With row runs and the idle-timed close but without phases it was
       62.3% and 60.7%.
   * - 95% of the guaranteed share under a port-0 flood
     - Missed for full lines with direction phases: 88.4% (8 Gb) and 86.7%
       (16 Gb), ``test_perf_share``, with row runs as well, and 91.2% and
       92.2% with phases alone, against 104.2% and 99.6% before them.
       Met: 110.0% and 105.2% while port 0 floods write row
       misses, ``test_perf_share_write``, and 0.187 lines a cycle against
       0.119 for partial writes, ``test_dr11_partial_share`` (before
       direction phases). A port that only writes gets 74.2% (8 Gb) and
       75.8% (16 Gb) of its share against three read streams,
       ``test_dr26_write_only_share``, and a port that streams 2 KB reads at
       a guarantee of 0.2 lines a cycle under the flood gets 71.8% and 74.3%
       (before phases), ``test_dr31_stream_share``.
   * - Latency-class bound
     - Missed with direction phases at seed 57 of ``test_owner_stress``: a
       top-class read with one write of its line ahead and a REF of its rank
       took 103 cycles against 94, and 114 with row runs and the idle-timed
       close as well. With GUAR_FLOOR 255 the same test gave
       94 against 94, and without the hold of a rule-opened phase against
       the idle exit 107. Under phases the other latency tests stay within
       their bounds: 186 against 204 (8 Gb) and 256 against 284 (16 Gb)
       under the flood and 173 and 246 for a read of a line just written,
       ``test_perf_latency``, at most 187 and 263, ``test_dr25_top_class_other_batch``,
       and 84 against 90, ``test_zq_top_class``. The figures below are
       from the schedulers before phases. Missed with eight postponed
       refreshes and ZQCS due at 8 Gb, and at one seed of the owner stress
       outside CI, met in the other tests.
       Worst 200 cycles against 204 (8 Gb) and 254 against 284 (16 Gb)
       under the flood, 173 and 249 for a read of a line just written on
       rank 0, ``test_perf_latency`` (seed 33), with row runs and the
       idle-timed close, against 155, 260, 157 and 238 before them. The
       8 Gb figure under the flood has 4 cycles of margin left, and its
       rise was not traced. With a row conflict on the read's bank timed
       against a forced refresh, 189 against 204 (8 Gb) and 266 against 284
       (16 Gb), ``test_refresh_row_conflict``. The bound moved
       from 202 and 282 because the unloaded latency rose by one cycle (an
       ACT now follows its entry's insertion by four cycles). With the
       latency port's reads on a rank and direction that are neither
       current nor next, 175 against 204 (8 Gb) and 266 against 284
       (16 Gb), ``test_dr25_top_class_other_batch``.
       With forced ZQCS under a constant top-class read stream in the short
       timing set, 90 against 90, ``test_zq_top_class``. Under random
       partial writes, RMW chains and class-3 reads in the short timing set,
       90 against 94 at seed 57, ``test_owner_stress``. Before row runs,
       seeds 1, 2 and 4 also passed (not rerun since) and seed 3 had one
       read of 775 at 96 cycles, with
       one write of its line ahead and a REF of its rank during its wait
       (``make -f dv/tb.mk sim``, not traced). With eight postponed
       refreshes and ZQCS due, ``test_rc5_refresh_zq_limit`` misses it at 8 Gb,
       see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Met, ``make coverage`` (figures in the README). Eight cover point bins
       are reached by no passing test and are listed with their reasons in
       ``dv/cov/exclusions.txt``: raw storage (the profiler) with write or
       read DBI on, an exclusive failure on a read, which cannot exist, and
       the DFI init handshake with a command pending.
   * - CI time: 30 minutes on eight cores
     - Met in CPU time, not in the last run's wall time. A fresh clone took
       32.0 minutes of wall time and 138 minutes of CPU time, with ``make
       formal`` running beside ``make test COVERAGE=1`` while a synthesis, a
       layout run on three cores and a bounded proof shared the machine. The
       run before it, of 139 CPU minutes with only a synthesis beside it,
       took 23.0 minutes.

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
       only. With one rank configured the scheduler before direction
       phases announced the other direction as the next batch in every
       cycle of the owner trace at the proof size, so every ready entry was
       in the current or the next batch and a holder that is not pressing
       never lost both. An entry that waits on a predecessor or on its read
       result is in neither batch, but no stimulus was found that makes such
       an entry hold a bank. With direction phases one rank announces its
       own pair until the phase is due to turn, so entries of the other
       direction are now in neither batch, but the two phases have not been
       tried at one rank.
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
   * - Direction phases
     - The phase that the guaranteed-rate exit opens is not held for as
       long as the port it was opened for has work, as the architecture
       asks. That hold gave 69.9% of the share in
       ``test_dr26_write_only_share`` and 60.7% in ``test_perf_stream``, so
       the phase is held only until its first CAS, like every phase that a
       rule opens. With phases ``test_perf_random`` (16 Gb),
       ``test_perf_share`` and ``test_owner_stress`` (seed 57) fail, having
       passed before them (see the missed targets above), and the cause has
       not been found. In ``test_perf_random`` part of it comes from the
       guaranteed-rate exit, which the reset rates (64 for each port, the
       whole bus together) trigger GUAR_FLOOR cycles into most phases: with
       GUAR_FLOOR 128 it gave 56.9% and 56.6%.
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
       (``make formal-prove``, ENTRIES 2, cap 52) fails: entry 0 waits 53
       cycles at step 58 (23 minutes of wall time and 1,073 s of CPU time
       with abc bmc3). The trace is the case below, with the open page
       policy, no refresh and every read result 6 cycles after its CAS, the
       latest the harness allows. That trace is of the scheduler before the
       bank hold of a pressing RMW (see pressing entries and held rows).
       With the hold the same task found no counterexample up to step 58 in
       45 minutes on a shared machine, and steps 59 and 60 had not finished
       when the run was stopped, so the task is still undecided.

       Stimulus: a class-3 partial write (entry 0, bank 0, row 0) is
       inserted in cycle 4 behind a class-3 partial write of row 1 (entry
       1). Entry 1 is then reused for a class-3 fill of row 1 (cycle 20), a
       class-3 write of bank 1 (26), a class-2 write of row 1 (37), a class-2
       write of bank 1 (48) and a class-3 read of row 0 (52). Expected: the
       write CAS of entry 0 by cycle 57. Seen: in cycle 58, as follows.

       Entry 0 waits on its predecessor until that entry's write CAS in
       cycle 19 (read CAS 10, result 16). The fill's CAS to the open row 1
       (cycle 23) was picked in cycle 22, when entry 0 already owned bank 0
       but its ownership had not yet reached the CAS stage, so entry 0's PRE
       waits for write recovery (26, ACT 29). Entry 0 is legal in the read
       batch in cycles 30 and 31, but a WM_HIGH exit in cycle 31 turns to
       writes, and its read CAS issues in cycle 36. While it waits for its
       result (36 to 42) it owns no bank, so the urgent write of row 1 takes
       bank 0, precharges row 0 (41) and activates row 1 (44). That ACT was
       picked in cycle 43, before entry 0's owner group was registered, and
       from then on neither urgent entry can take the bank from the other.
       Entry 0 waits for that write's CAS (47), a PRE (50) and an ACT (53).
       It is legal in the write batch in cycles 54 and 55, but the idle exit
       ends the batch in cycle 55 from the legal flags of cycles 52 and 53,
       the class-3 read of row 0 issues in cycle 56, and the pressing exit
       returns to writes for entry 0 in cycle 58.

       Each of these steps follows the owner and batch rules of the
       architecture (section 5) and of the specification, with one open
       question for the scheduler designer: the specification ends a batch
       by the idle exit after two cycles without a legal CAS, and entry 0
       was legal in cycle 54, the cycle before that exit. Had the batch not
       ended, its CAS could have issued in cycle 56 at the earliest, a wait
       of 51 cycles. The margin formula is short for this case. It counts
       one slot per entry, while a partial write needs a read CAS, its
       result (RESULT_LAT, in no term of the formula) and a write CAS in the
       other direction, and while it waits for the result another urgent
       entry can close its row and hold the bank. Here the result took 6
       cycles and the lost row about 13 (write CAS in 58 against about 45
       with row 0 kept open), together more than the 11 cycles that the
       margin holds outside its slots (refresh, self-refresh exit and the
       constant 8), none of which this trace spends on maintenance. The
       WM_HIGH exit in cycle 31 rests on the held write lines
       (``wr_held``), which the harness leaves unconnected, so they are
       free in every cycle.
   * - Completion proof
     - The requirement is proved by parts (formal/README, section Completion
       by parts). The chain, the scheduler entries, the write buffer, the
       data path and admission are proved by k-induction, admission
       (``admit_kind``) in ``make formal-prove``. The port front end is
       proved by k-induction at 4 transactions and 8 lines only: read
       order, R data, write lines and B order per ID. At the product size
       (16 transactions, 32 lines) its write lines are proved
       (``port_wr_kind``), the induction step of its B properties
       (``port_b_kind``) was undecided after 44 minutes with bitwuzla, so
       that task fails, and its read side is checked only to depth 10.
       Exclusive accesses and WRAP and FIXED bursts are outside both port
       harnesses. The port's read data is proved against the fill it was
       given, and the link to the last write of the line rests on the data
       path proofs, not on a memory model in the port harness. That a line
       keeps its region attributes is proved only while the region table is
       unchanged. That every accepted transaction is answered (the liveness
       half of the requirement) is not proved. Behind the port it needs the
       age cap, which is not proved either. At the port the bounded read
       response (``port_rd_bound_bmc``, 96 cycles with RREADY and
       admission's ready never low twice in a row and every line answered
       within 3 cycles) reached depth 10 of the 97 it needs, so it shows
       nothing, and the write side has no bounded response task. Of the
       other bounded responses only the data path's are proved (a write
       CAS releases its buffer line and a read burst gives its result a
       fixed number of cycles later).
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
     - Met before placement, with ideal clocks and no wire load: ``make
       synth`` of the full design gives +163.7 ps at 2,500 ps. The run took
       the RTL before the owner order by inherited class, the bank hold of a
       pressing RMW, the turn for owed writes and the mask of an
       unconfigured rank, which are therefore not timed. The owner choice
       had +235.3 ps in that run.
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
       177 cycles against 202.0 and 236 against 282.0 (seeds 24 and 58,
       ``make -f dv/tb.mk sim``). It programs
       POSTPONE_MAX 1 and the reset ZQ interval, so rank 0 owes at most one
       refresh and no ZQCS is issued in the run. Its reads arrive at random
       times and are not placed against the start of the forced-refresh
       block, so the S5 case (the read's ACT due one cycle after the block
       starts, behind a write of its row) is reached only by chance. The
       R10 conditions, eight postponed refreshes and a due ZQCS, are run by
       ``test_rc5_refresh_zq_limit``, which fails (see above), and its 16 Gb
       run, which passes with no margin. ``test_same_line_storm`` at seeds 35, 37 and 39 keeps the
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
