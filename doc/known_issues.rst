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
     - Utilization below the 85% target in both attempts with rank batches
       and next-batch preparation (seed 25, 64,000-cycle windows). The first
       attempt, the scheduler alone, reached 65.4% at 8 Gb and 63.7% at
       16 Gb. The second added the urgent-first pressing exit, guaranteed-rate
       exits aimed at the cheaper rank and admission's batch preference, and
       reached 59.7% and 58.4%. In the first attempt, against the
       direction-only scheduler, row misses fell from 12.8% to 1.7% and rank
       switches from 8.0% to 3.3%, but the batch exits cost turnarounds
       (9.2% in all), waits after a direction change (6.2%) and slots with a
       ready CAS outside the batch (8.9%). Its losses are listed in section
       1.1.
   * - ``unit_sched_prep``
     - 370 of 2,335 ACTs (15.8%) in a class-0 random mix are closed by a PRE
       before any CAS to their row (seed 1), against a target near zero. Rows
       opened for the next batch lose their guard when the expected next
       batch changes, and urgent entries may close any row.
   * - ``test_phy_handshakes``
     - No command reaches the DFI during a controller or PHY update any
       more, and every PHY master request is granted within its bound with
       no refresh deadline missed (seed 42). The run fails two other checks.
       The two ranks never owe POSTPONE_MAX refreshes at once (most owed
       4 and 4, at different times): after one rank alone leaves
       self-refresh its refresh interval restarts, so its ticks no longer
       coincide with the other rank's, and the paired window then refreshes
       both ranks whenever one reaches the limit. The refresh monitor also
       reports an SRE of rank 1 in cycle 9312 with one refresh owed. The
       controller gives up an SRE whenever its own count shows a refresh
       owed, so the two counts differ there; the cause is not yet found.
   * - ``test_zq_top_class``
     - The worst top-class read is 136 cycles against a bound of 88 in the
       short timing set (seed 44). Every ZQCS is now held by the top-class
       stream until ZQ_LIMIT and issued 3,069 to 3,077 cycles after the
       previous one, none inside the guard after a REF. Which command
       sequence gives the 136-cycle read has not been traced; the
       simultaneous forced ZQCS of both ranks and the read queue that
       builds up behind it are the first suspects.
   * - ``test_dbi_switch_refresh``
     - Rank 1 owes 9 refreshes at one REF against POSTPONE_MAX 8 (seed 47),
       although its longest gap, 24,999 nCK, stays inside nine T_REFI. The
       switch lets a REF pass only once the rank has marked it forced, and a
       REF that started before its window opened is not marked, so the
       switch still holds it.
   * - ``test_perf_share_write``
     - Ports 1 to 3 get 34.6% of their guaranteed 0.125 lines a cycle at
       8 Gb and at 16 Gb while port 0 floods write row misses into one bank
       group, against 95% (seed 50). Row misses with no other CAS lose
       54.9% of the CAS slots.

Streaming losses of the first attempt
-------------------------------------

The CAS slots that ``test_perf_stream`` lost with the scheduler alone (seed
25), as a share of the window, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Cause
     - 8 Gb
     - 16 Gb
   * - Read-to-write turnaround
     - 4.6
     - 4.6
   * - Write-to-read turnaround
     - 4.6
     - 4.7
   * - Rank switch
     - 3.3
     - 3.2
   * - Same bank group (tCCD_L)
     - 0.6
     - 0.7
   * - Row miss, no other legal CAS
     - 1.7
     - 1.6
   * - tFAW and tRRD
     - 1.4
     - 1.3
   * - Refresh and ZQ
     - 3.4
     - 5.5
   * - No queued work
     - 0.0
     - 0.0
   * - Mode-switch wait
     - 6.2
     - 6.3
   * - Other
     - 8.9
     - 8.6
   * - Used
     - 65.4
     - 63.7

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
     - Missed after two attempts with rank batches: 65.4% (8 Gb) and 63.7%
       (16 Gb) for the scheduler alone, 59.7% and 58.4% with admission's
       batch preference, ``test_perf_stream``.
   * - Random utilization 55%
     - Met: 60.1% (8 Gb) and 59.4% (16 Gb), ``test_perf_random``.
   * - 95% of the guaranteed share under a port-0 flood
     - Met: 103.6% (8 Gb) and 98.9% (16 Gb) for full lines,
       ``test_perf_share``, and 0.213 lines a cycle against 0.119 for partial
       writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met: worst 185 cycles against 202 (8 Gb) and 248 against 282 (16 Gb)
       under the flood, 171 and 243 for a read of a line just written on rank
       0, ``test_perf_latency``. With a row conflict on the read's bank timed
       against a forced refresh, 187 against 202 (8 Gb) and 282 against 282
       (16 Gb), ``test_refresh_row_conflict``. ``test_zq_top_class`` misses it in the short
       timing set, see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Lines 99.9% and branches 99.4% are met, ``make coverage``. Missed bins:
       ZQCS on either rank and the PHY update and controller update handshakes
       with a command pending, whose tests (``test_zq_top_class``,
       ``test_phy_handshakes``) fail and stop before Verilator writes their
       data, the init handshake with a command pending, and a refresh
       postponed up to POSTPONE_MAX. Fourteen combinations of coding mode,
       polarity and DBI pair were missed because ``test_coding_dbi``, which
       runs traffic in every mode and polarity under each DBI pair, failed at
       the time. It now passes, and ``make coverage`` has not been run since.

Features not built or limited
=============================

The features and limits below are not yet as the specification or the
requirements ask.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - Limit
   * - Rank batches
     - Rank batches and next-batch preparation are built, but streaming stays
       below its target (see above). The rank-batch and preparation logic has
       not been through ``make synth`` or ``make formal``, so its timing at
       400 MHz and the scheduler proofs are not yet checked against it. The
       unit testbench checks the length, idle and pressing rank exits at
       product size only, because the proof size has one rank. The top-level
       figures were measured before the ACT and PRE order among pressing
       entries of equal key was made to favour the current batch. Only the
       scheduler unit testbench has run with that order.
   * - Refresh ahead of a row change
     - The refresh unit has no rule that lets the REF go first for a
       top-class read that needs a row change on a rank whose forced-refresh
       window is open (review row R19).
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
       ``a_age_cap`` in simulation. It is not proved, bounded or unbounded.
       The cap at the proof size is at least 112 cycles, beyond the 32
       cycles that bounded checking of the scheduler reaches in 8 minutes,
       and no invariant for an unbounded proof has been written. The
       unbounded task (``make formal-prove``) is undecided at 900 seconds
       (timeout, no counterexample), before and after the scheduler gained
       rank and direction batches. The random simulation of the scheduler
       harness, part of ``make formal``, holds ``a_age_cap`` for 200,000
       cycles on seeds 1 to 56.
   * - Completion proof
     - Completion and per-ID order of AXI transactions with their data have
       no formal proof, and no proof harness has been written. Completion
       and order are concurrent assertions in simulation
       (``tdmc_axi_order_chk``, bound into every port), and the read data is
       checked by the testbench scoreboard.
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
       and no wire load, and finds a worst slack of +253.3 ps. The path from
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
   * - Coverage
     - ``make coverage`` is not yet a target. ``make formal``, ``make
       model``, ``make synth``, ``make pnr`` and ``make residual`` run
       outside CI.
   * - Layout
     - No ``make pnr`` run has finished, so no unit is shown to route without
       DRC violations or to meet 2,500 ps at the slow and fast corners. The
       scheduler run is at 16 of 48 entries, and its cell count at that size
       has not been measured. The ``sched``, ``admit`` and ``maint`` runs
       take units that are being changed.
   * - Gate-level simulation
     - ``make gate`` runs at ENTRIES=16, not 48, and even there the Verilator
       build of the testbench with the netlist was stopped after 51 minutes
       without finishing, so ``test_smoke`` has not run on any netlist. At both
       sizes the reset check from X fails when the core is reset while the APB
       side is still unreset and the APB reset comes last: the DFI control
       outputs and the AXI readies stay X in every one of the 400 checked
       cycles (27 unknown fields a cycle). As soon as the core leaves reset,
       the bridge's access valid into the register file (``acc_valid``) is X,
       driven by the unreset APB side, and the registers take X through that
       unknown write. The APB reset that follows does not undo it. The other
       two reset orders pass.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
