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
     - Utilization 68.3% at 8 Gb and 66.7% at 16 Gb against the 85% target
       (seed 25, 64,000-cycle windows). The largest losses are row misses
       with no other legal CAS (12.8%) and rank switches (8.0%). Rank
       batching with a guaranteed-rate exit was built and tried twice. The
       better attempt reached 73.5% and 71.9%, but it lowered
       ``test_perf_random`` to 51.8% and made ``test_rc5_refresh_latency_bound``
       fail (229 cycles against 204), so it was not kept.
   * - ``test_dr11_partial_share``
     - Port 1 gets 0.073 partial lines a cycle against 95% of its guaranteed
       0.125 while port 0 floods partial row misses. Each read or write phase
       lasts over 100 cycles, so a partial write takes longer than the
       67-cycle round trip the share needs. The rank-batching attempt above,
       which may end a phase for a port below its rate, gave 0.18.
   * - ``test_perf_share``
     - The worst of ports 1 to 3 gets 86.4% (8 Gb) and 85.8% (16 Gb) of its
       guaranteed 0.125 lines a cycle while port 0 floods row misses into one
       bank group, against 95% (seed 32). The guaranteed-rate batch exit is
       not in the scheduler.
   * - ``test_zq_top_class``
     - The worst top-class read is 136 cycles against a bound of 88 in the
       short timing set (seed 44), worse than the 104 cycles measured before
       ZQCS was held back by the top-class stream. Every ZQCS is now held
       until ZQ_LIMIT and none falls inside the guard after a REF. Which
       command sequence gives the 136-cycle read has not been traced.
   * - ``test_perf_share_write``
     - Ports 1 to 3 get 34.6% of their guaranteed 0.125 lines a cycle at
       8 Gb and at 16 Gb while port 0 floods write row misses into one bank
       group, against 95% (seed 50). Row misses with no other CAS lose
       54.9% of the CAS slots.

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
     - Missed after two attempts. 68.3% (8 Gb) and 66.7% (16 Gb),
       ``test_perf_stream``. The best figure of an attempt not kept is 73.5%.
   * - Random utilization 55%
     - Met: 62.2% (8 Gb) and 60.7% (16 Gb), ``test_perf_random``.
   * - 95% of the guaranteed share under a port-0 flood
     - Missed: 86.4% (8 Gb) and 85.8% (16 Gb) for full lines,
       ``test_perf_share``, 34.6% at both densities while port 0 floods
       write row misses, ``test_perf_share_write``, and 0.073 of 0.119 lines
       a cycle for partial writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met: worst 185 cycles against 202 (8 Gb) and 254 against 282 (16 Gb)
       under the flood, 167 and 247 for a read of a line just written on rank
       0, ``test_perf_latency``. With a row conflict on the read's bank timed
       against a forced refresh, 187 against 202 (8 Gb) and 282 against 282
       (16 Gb), ``test_refresh_row_conflict``. ``test_zq_top_class`` misses
       it in the short timing set, see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Lines and branches are met (``make coverage``, figures in the
       README). Seven cover point bins are reached by no passing test and
       are listed with their reasons in ``dv/cov/exclusions.txt``: raw
       storage (the profiler) with write or read DBI on, and the DFI init
       handshake with a command pending. The three batch-end causes of rank
       batching are listed there too, because the scheduler does not form
       rank batches.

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
     - The scheduler batches by direction only. Rank batches, the
       guaranteed-rate batch exit, next-batch preparation by ACT and PRE and
       admission's preference for the heads of the current and next batch
       (review rows R13, R14 and R18 to R22) are not in the design, and
       SCHED_BATCH.RANK_BATCH and GUAR_FLOOR are held with no effect.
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
       a simulation assertion. It is not proved. ``make formal-prove`` leaves
       the unbounded age-cap proof undecided at its 900-second limit, and
       the cap at the proof size (at least 112 cycles) lies beyond any depth
       that bounded checking of the scheduler reaches in minutes.
   * - Completion proof
     - Completion and per-ID order of AXI transactions with their data have
       no formal proof. They rest on the simulation tests only.
   * - Timing proof
     - ``make formal`` proves every scheduler timing rule to depth 32 with
       two banks of one bank group, and to depth 20 with one bank in each of
       two bank groups and with one bank in each of two ranks. Unbounded, 11
       of the 20 rules are proved in the first layout and 9 are undecided at
       1500 seconds (``make formal-prove``). The unbounded runs of the other
       two layouts have not been made, and no strengthening invariant has
       been added.
   * - Clock target
     - ``make synth`` times the netlist before placement, with ideal clocks
       and no wire load, and found a worst slack of +253.3 ps. That run
       predates the controller-update hold, the PHYMSTR clamp, the DBI switch
       yield and the ZQCS deferral in the refresh, PHY handshake and DBI
       switch units, which have not been synthesized since. The path from
       the scheduler's registered CAS (+300.3 ps) drives a fanout of 231 that
       placement will load. No ``make pnr`` run has finished routing, see
       the layout row below.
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
       timing engine and read path runs were stopped in detailed routing, and
       the other runs have not been started. The scheduler run is at 16 of 48
       entries, and its cell count at that size has not been measured.
   * - Gate-level simulation
     - ``make gate`` runs at ENTRIES=16, not 48. There ``test_smoke`` and the
       reset check from X in all three reset orders pass. The full-size
       netlist has not been synthesized from the current RTL, so neither
       check has run at full size.
   * - CI run time
     - ``.ci/run`` took 42 minutes of wall time and 217 minutes of CPU time on
       eight cores, above the aims of 30 minutes and about 180 minutes. Tests
       built with coverage take about 20 minutes of it.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
