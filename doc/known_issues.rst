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
   * - ``test_phy_handshakes``
     - A REF, ZQCS or the PREA ahead of them can reach the DFI while
       ``dfi_ctrlupd_req`` waits for ``dfi_ctrlupd_ack`` to fall (seed 42,
       DFI command in cycle 39356 during a controller update). Every PHY
       master request before that point, of each type and state_sel, was
       granted within its bound with no refresh deadline missed.
   * - ``test_zq_top_class``
     - The worst top-class read is 104 cycles against a bound of 88 in the
       short timing set (seed 44). ZQCS is issued within its limit, but a
       ZQCS that falls due is issued soon after, not held back by the
       top-class stream until the limit.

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
       ``test_perf_share``, and 0.073 of 0.119 lines a cycle for partial
       writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met: worst 185 cycles against 202 (8 Gb) and 254 against 282 (16 Gb)
       under the flood, 167 and 247 for a read of a line just written on rank
       0, ``test_perf_latency``. ``test_zq_top_class`` misses it in the short
       timing set, see above.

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
     - The scheduler batches by direction only. SCHED_BATCH.RANK_BATCH and
       GUAR_FLOOR are held but have no effect (review rows R13 and R14).
   * - Paired refresh windows
     - Refreshes of both ranks are issued in one window, but the window is
       not steered to a read/write turnaround.
   * - PHY master refresh gap
     - With PHYMSTR_MAX at 8, the gap between refreshes across a mastership,
       (P + 1) x T_REFI plus the acknowledge latency, can exceed the nine
       T_REFI that DDR4 allows. tphymstr_resp has no register and is not
       checked.
   * - DBI switch and refresh
     - The DBI switch holds refresh commands during its precharge and MR
       writes, so a forced REF that falls due then is late by up to that
       length. Found by reasoning and not measured.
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
       rank and direction batches. On the batch
       scheduler the random simulation of the scheduler harness, part of
       ``make formal``, fails ``a_age_cap`` on every seed (seed 1 at cycle
       1085, seed 2 at 895, seed 4 at 621, against a cap of 554 cycles),
       so ``make formal`` fails. Before the batches all three seeds ran
       200,000 cycles without a failure. The cause has not been analysed.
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
       placement will load. A unit with interface ports cannot be synthesized
       alone, so ``make pnr`` does not exist yet.
   * - Review rows without a full top-level run
     - The 16 Gb runs of rows R10 and S5 are not written. In
       ``test_excl_at_admission`` every trial saw the read admitted before the
       other write, so its EXOKAY branch never ran (``test_exclusive`` and
       ``test_excl_replace`` cover that outcome). In
       ``test_same_line_storm`` the scrubber passes only the row-0 storm lines
       within a run.
   * - Coverage and layout
     - ``make coverage`` and ``make pnr`` are not yet targets. ``make
       formal``, ``make model``, ``make synth`` and ``make residual`` run
       outside CI.
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
