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
     - Utilization 62.6% at 8 Gb and 60.5% at 16 Gb against the 85%
       target (seed 25, 64,000-cycle windows) with rank batches, next-batch
       preparation and the admission batch preference. The largest losses at
       8 Gb are mode-switch waits (9.8%), other slots (7.1%) and
       read-to-write turnarounds (4.9%). The direction-only
       scheduler reached 68.3% and 66.7%, and two earlier rank-batching
       attempts 65.4% and 63.7%, and 59.7% and 58.4%.
   * - ``test_zq_top_class``
     - The worst top-class read is 201 cycles against a bound of 88 in the
       short timing set (seed 44). It starts in cycle 6280 on rank 1, with no
       REF or ZQCS of the rank near it. The DRAM command trace shows the
       queued top-class reads of one bank (rank 1, bank group 0, bank 3)
       needing different rows. Each row is activated and then precharged
       again at tRAS before its read CAS issues, row 0x16 four times, while
       the bus carries row hits of ports 0 and 1 and their write batches.
       Reads that meet a forced ZQCS reach 144 cycles, of which the ZQCS
       itself (block, PREA, tRP and tZQCS) accounts for about 45. By the
       architecture's arithmetic a ZQCS costs a top-class read at most tZQCS
       + the precharge + the read, 16 + 19 + 29 = 64 cycles, within the
       bound, so the excess lies in the scheduler's precharge and batch
       choices, not in the ZQCS placement. Letting no pressing entry close
       the row of a pressing hit that ranks above it brought the worst read
       to 159 cycles, but raised the worst top-class read under the flood in
       ``test_perf_latency`` (16 Gb) to 460 cycles against 282 and stopped
       the batch stress test at seed 309 (16 Gb) on the age cap, so it was
       not kept.
   * - ``unit_sched_prep``
     - In the class-0 random mix 15.8% of the ACTs are closed by a PRE
       before any CAS to their row, against a limit of 2%. A row opened for
       the expected next batch loses its guard when that expectation
       changes, and an urgent entry may close any row. Keeping the guard on
       a row until its first CAS lowered the share in ``test_perf_random``
       from 1.6% to 0.3%, but the same build raised the worst top-class
       read after a write in ``test_perf_latency`` (16 Gb) from 250 to 338
       cycles against 282, so it was not kept. The cause of that rise was
       not traced.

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
     - Missed after two attempts with rank batches: 62.6% (8 Gb) and 60.5%
       (16 Gb), ``test_perf_stream``. The direction-only scheduler gave 68.3%
       and 66.7%, and the best figure of an earlier attempt not kept is 73.5%.
   * - Random utilization 55%
     - Met: 59.9% (8 Gb) and 58.5% (16 Gb), ``test_perf_random``.
   * - 95% of the guaranteed share under a port-0 flood
     - Met: 103.8% (8 Gb) and 98.7% (16 Gb) for full lines,
       ``test_perf_share``, 107.8% and 107.0% while port 0 floods write row
       misses, ``test_perf_share_write``, and 0.202 lines a cycle against
       0.119 for partial writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met with little margin at 16 Gb: worst 177 cycles against 202 (8 Gb)
       and 277 against 282 (16 Gb) under the flood, 170 and 242 for a read of
       a line just written on rank 0, ``test_perf_latency``. With a row
       conflict on the read's bank timed against a forced refresh, 201
       against 202 (8 Gb) and 281 against 282 (16 Gb),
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
     - The margin does not hold when the programmed timings lie below the
       spacing of the scheduler's pick pipeline. In the scheduler proof
       harness at ENTRIES 8, with every rule of the margin at 1 nCK (the
       margin is then 112 cycles at AGE_THRESH 1), random simulation saw
       entries wait 144 to 170 cycles (seeds 1, 2 and 4). The margin has no
       floor for the spacing of the pick pipeline, which is the likely cause,
       not yet shown. In the seed 1 run every batch is one CAS long, with
       16 CASs in the 113 cycles the failing read waits. No DDR4 speed grade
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
       at one timing profile (two for the layout with one bank group). Four-bank interactions, tXS, tXSDLL, tXP, tCKE,
       tMOD, tMRD and the ZQ times are not covered by the proof.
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
