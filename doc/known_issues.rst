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
     - Utilization 61.5% at 8 Gb and 59.5% at 16 Gb against the 85%
       target (seed 25, 64,000-cycle windows) with bank owners, the CAS pick
       that takes the new batch in the cycle the old one ends, and the
       announced next batch. The largest losses at 8 Gb are row misses with
       no other CAS (9.4%), other slots (6.9%), rank switches (5.6%) and
       mode-switch waits (5.4%). The same build without the announced next
       batch reached 66.8% and 66.2%. Earlier schedulers reached 62.6% and
       60.5% (rank batches with row guards) and 68.3% and 66.7% (direction
       only).
       target (seed 25, 64,000-cycle windows) with bank owners, the next
       batch announced when a batch starts and reads and writes alternating
       by batch length. The largest losses at 8 Gb are row misses with no
       other CAS (9.4%), other slots (6.9%), rank switches (5.6%) and
       mode-switch waits (5.4%). The direction-only
       scheduler reached 68.3% and 66.7%, and two earlier rank-batching
       attempts 65.4% and 63.7%, and 59.7% and 58.4%.
   * - ``test_zq_top_class``
     - The worst top-class read is 138 cycles against a bound of 90 in the
       short timing set (seed 44). This build was not traced. In the build
       without the announced next batch (worst 131 cycles) the DRAM command
       trace showed the read's bank (rank 1, bank group 3, bank 3) opening
       five rows in turn for the queued reads ahead of it, each row waiting
       for a read batch of rank 1 before its CAS. The row guards before the
       bank owners gave 201 cycles, with top-class reads of one bank closing
       each other's rows.
   * - ``unit_sched_prep``
     - In the class-0 random mix 9.5% of the ACTs are closed by a PRE
       before any CAS to their row (206 of 2,168 at seed 1, 207 of 2,157 at
       seed 2), against a limit of 2%. In a traced run of the build without
       the announced next batch, 356 of 361 bank takeovers were by a
       current-batch entry from an owner that had become neither current
       nor next, and 355 of 478 batch ends were idle exits. The row guards
       before the bank owners gave 15.8%. ``test_perf_random`` counts 10.0%
       (8 Gb) and 10.5% (16 Gb) of its ACTs closed before any CAS, against
       1.6% with the row guards, and still meets its utilization target.
     - In the class-0 random mix 9.5% of the ACTs (206 of 2168, seed 1) are
       closed by a PRE before any CAS to their row, against a limit of 2%,
       and ``test_perf_random`` shows 10.5%. The earlier scheduler, with row
       guards in place of bank owners, showed 15.8% here and 1.6% in
       ``test_perf_random``. A batch that ends early by the idle exit can
       leave an entry whose row was opened for it in neither the current nor
       the next batch, and such an entry can lose its bank. This cause is
       inferred, not traced.
     - In the class-0 random mix 15.8% of the ACTs are closed by a PRE
       before any CAS to their row, against a limit of 2%. A row opened for
       the expected next batch loses its guard when that expectation
       changes, and an urgent entry may close any row. Keeping the guard on
       a row until its first CAS lowered the share in ``test_perf_random``
       from 1.6% to 0.3%, but the same build raised the worst top-class
       read after a write in ``test_perf_latency`` (16 Gb) from 250 to 338
       cycles against 282, so it was not kept. The cause of that rise was
       not traced.
   * - ``test_dr26_write_only_share``
     - Port 2, guaranteed 0.199 lines a cycle and writing only, completes
       0.0615 lines a cycle at 8 Gb and 0.0624 at 16 Gb (30.9% at worst)
       while ports 0, 1 and 3 stream 2 KB reads (seed 56), against 95%. Of
       the 3,204 batches at 8 Gb, 2,945 end by the idle exit and 3 by the
       guaranteed-rate exit. The cause was not traced.
     - In the class-0 random mix 9.5% (seed 1) and 9.6% (seed 2) of the
       ACTs are closed by a PRE before any CAS to their row, against a limit
       of 2%, with bank owners and the announced next batch. Before the owners
       the share was 15.8%. The cause of the remaining closes has not been
       traced.
   * - ``unit_sched_owner``
     - At product size the take-over, stale-owner and refresh phases never
       reach their starting state. With reads of both ranks inserted one a
       cycle and RANK_BATCH 32, the rank-0 read batch runs from about cycle
       540 for about 400 cycles with rank-1 reads queued, so the class-0
       write is announced only once it is urgent. At the proof size the
       scheduler announces rank 1, which does not exist, or reads again on
       rank 0, never the writes. With two class-3 writes holding both banks
       of the proof size, the queued reads of other rows wait until they are
       urgent (421 cycles), and the urgent reads then take the banks from
       the class-3 writes. At product size the writes are served at once, so
       that phase no longer holds every bank at the same time (26 of 30
       owned). The two class-3 reads of one bank and the RMW chain pass at
       both sizes.
   * - ``unit_admit``
     - Guaranteed shares fall below 95% in random configurations that give
       a flooding port DEF_CLASS 3. With full writes at seed 2 ports 0 and 3
       have DEF_CLASS 3, so every head of theirs is in group 1. Ports 1 and
       2 hold full guaranteed buckets and heads of a lower class for the
       whole phase and get no line, while port 3 is held at its maximum rate
       and port 0 takes the rest. This follows the group order, under which
       class-3 heads go ahead of full buckets. In the partial-write flood
       without rate caps at seed 2 port 2 has DEF_CLASS 3 and gets 13,266
       lines, and ports 1 and 3 about 3,000 against 6,250. Seed 1 shows the
       same pattern in that phase (port 3 13,285 lines, ports 1 and 2 about
       3,000) and in the reservation phase, where port 1 is granted 172
       lines in 4,000 cycles against at least 200 while port 0 wins every
       contested grant through group 1. The DEF_CLASS values of seed 1 were
       not printed. The guaranteed-first phase passes at both seeds and the
       held-write assertion no longer fires after a WR_MAX write.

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
     - Missed: 61.5% (8 Gb) and 59.5% (16 Gb), ``test_perf_stream``. The
       best figures so far are 68.3% and 66.7% (direction-only scheduler)
       and 73.5% (an earlier attempt not kept).
     - Missed with rank batches: 61.5% (8 Gb) and 59.5%
       (16 Gb), ``test_perf_stream``. The direction-only scheduler gave 68.3%
       and 66.7%, and the best figure of an earlier attempt not kept is 73.5%.
   * - Random utilization 55%
     - Met: 63.2% (8 Gb) and 62.1% (16 Gb), ``test_perf_random``.
   * - 95% of the guaranteed share under a port-0 flood
     - Met: 108.9% (8 Gb) and 107.0% (16 Gb) for full lines,
       ``test_perf_share``, 110.8% and 109.4% while port 0 floods write row
       misses, ``test_perf_share_write``, and 0.172 lines a cycle against
       0.119 for partial writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met with little margin at 16 Gb: worst 189 cycles against 204 (8 Gb)
       and 260 against 284 (16 Gb) under the flood, 153 and 245 for a read of
       a line just written on rank 0, ``test_perf_latency``. With a row
       conflict on the read's bank timed against a forced refresh, 194
       against 204 (8 Gb) and 275 against 284 (16 Gb),
       ``test_refresh_row_conflict``. ``test_zq_top_class`` misses it in the
       short timing set, see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Met, ``make coverage`` (figures in the README). Eight cover point bins
       are reached by no passing test and are listed with their reasons in
       ``dv/cov/exclusions.txt``: raw storage (the profiler) with write or
       read DBI on, an exclusive failure on a read, which cannot exist, and
       the DFI init handshake with a command pending.
   * - CI time: 30 minutes on eight cores
     - Missed: a fresh clone took 44.6 minutes of wall time on a machine
       loaded by other work (load average 13 to 17), with 120 minutes of CPU
       time, which meets the 180-minute aim. ``make test COVERAGE=1`` took
       25 minutes of it and ``make formal`` 11.

Features not built or limited
=============================

The features and limits below are not yet as the specification or the
requirements ask.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - Limit
   * - Rank batching
     - Rank batches, the guaranteed-rate batch exit, next-batch preparation
       by ACT and PRE and admission's preference for the heads of the
       current and next batch are built. The streaming target is still
       missed, and rows prepared for a next batch that changes are closed
       before use, see the failing tests above.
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
     - The margin does not hold when the programmed timings are short.
       ``age_small_bmc`` (``make formal-prove``) finds a trace at ENTRIES 2,
       every rule of the margin at 1 nCK and AGE_THRESH 1 in which an entry
       waits 53 cycles against a cap of 52. An urgent class-3 scrub holding
       its bank for its write loses it to an urgent class-3 read two cycles
       after its write batch ended, one cycle short of its CAS, and the
       read's PRE closes the row. The specification says urgent and class-3
       entries never take a bank from each other. At ENTRIES
       8 (cap 112) ``age-short-sim`` fails, and seeds 1 to 30 waited 127 to
       275 cycles with bank owners and batch-length alternation. A slot
       counted with the pick pipeline's spacing (cap at most 202) is still
       exceeded by 13 of those seeds, so the fault lies in the scheduler's
       row and batch rules, not in the margin formula. No DDR4 speed grade
       has timings this short.
   * - Completion proof
     - The requirement is proved by parts (formal/README, section
       Completion by parts). The chain, the scheduler entries, the write
       buffer and the data path are proved by k-induction. The port front end
       is not: its read order and data are checked only to a bounded depth
       that ends before the port's queues can fill, and its write side (W
       beats into the buffer, write lines, B order) has no harness. Two
       rules that the data path assumes are not proved of a neighbour: that a
       port writes no buffer line between its write CAS and its release, and
       that a line keeps its region attributes. Admission
       (``tdmc_admit``) is in no part, so that it grants only with a free
       entry and grants each accepted request once is not proved. That every
       accepted transaction is answered (the liveness half of the
       requirement) is not proved, as the age cap is not.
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
     - ``make synth`` times the netlist before placement, with ideal clocks
       and no wire load, and found a worst slack of +3.0 ps, from a port's
       write request through admission's batch match into the profiler's
       outstanding count. That run predates the power-down pick fix, the late
       grant of a withdrawn maintenance request, the second ACT guard of the
       timing engine, the command park at the DFI merge and the APB bridge
       reset change, which have not been synthesized. With so little margin
       before placement, the admission path may fail once placed. No
       ``make pnr`` run has finished routing, see the layout row below.
   * - Review rows without a full top-level run
     - The 16 Gb runs of rows R10 and S5 are not written. In
       ``test_excl_at_admission`` every trial saw the read admitted before the
       other write, so its EXOKAY branch never ran (``test_exclusive`` and
       ``test_excl_replace`` cover that outcome). In
       ``test_same_line_storm`` the scrubber passes only the row-0 storm lines
       within a run.
   * - Layout
     - No ``make pnr`` run has finished, so no unit is shown to route without
       DRC violations or to meet 2,500 ps at the slow and fast corners. The
       timing engine and read path runs reached detailed routing after about
       2 h 17 min and 2 h 30 min on a shared machine and had not finished it,
       and the other runs had not started. The
       timing engine had +13.1 ps of setup slack after global routing. The
       scheduler run is at 16 of 48 entries, and its cell count at that size
       has not been measured.
   * - Gate-level simulation
     - ``make gate`` runs at ENTRIES=16, not 48. There ``test_smoke`` and the
       reset check from X in all three reset orders pass. The full-size
       netlist has not been synthesized from the current RTL, so neither
       check has run at full size.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
