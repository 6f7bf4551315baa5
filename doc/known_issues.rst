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
   * - ``test_coding_dbi``
     - 27 scoreboard mismatches (seed 46), all on lines of the per-byte
       inversion region with anti-cell polarity. The reference model expects
       SLVERR, for reads and for the merge of partial writes, where the
       controller answers OKAY. Which of the two is wrong is not yet analysed.
       The DBI switch test notes that an unwritten anti-cell line of this mode
       reads as contradicted only while read DBI is on.
   * - ``test_zq_top_class``
     - The worst top-class read is 104 cycles against a bound of 88 in the
       short timing set (seed 44). ZQCS is issued within its limit, but a
       ZQCS that falls due is issued soon after, not held back by the
       top-class stream until the limit.
   * - ``test_phymstr_refresh_gap``
     - PHYMSTR_RESP (0x0D4) is not mapped and answers PSLVERR, so the
       acknowledge limit cannot be checked. PHYMSTR_MAX keeps 0xF in every
       field, and a mastership of 15 T_REFI with both ranks loaded leaves
       47,604 nCK between REFs against the 28,080 nCK (nine T_REFI) that
       DDR4 allows (seed 46). The acknowledge came 453 to 486 cycles after
       the request.
   * - ``test_ctrlupd_due``
     - REF, ZQCS, the PREA ahead of them and the CKE edges of power-down
       entry and exit reach the DFI while a controller update holds the
       commands (seed 51). The first is a ZQCS to rank 0 in cycle 4489 and
       the first CKE edge is in cycle 4537. Over 12 updates the PHY model
       counted 13 REF, 12 ZQCS, 4 PREA and 14 CKE edges inside updates.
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
       ``test_perf_share``, and 0.073 of 0.119 lines a cycle for partial
       writes, ``test_dr11_partial_share``.
   * - Latency-class bound
     - Met: worst 185 cycles against 202 (8 Gb) and 254 against 282 (16 Gb)
       under the flood, 167 and 247 for a read of a line just written on rank
       0, ``test_perf_latency``. With a row conflict on the read's bank timed
       against a forced refresh, 187 against 202 (8 Gb) and 282 against 282
       (16 Gb), ``test_refresh_row_conflict``. ``test_zq_top_class`` misses
       it in the short timing set, see above.
   * - Coverage: 90% of lines and branches, every cover point
     - Lines 99.9% and branches 99.4% are met, ``make coverage``. Missed bins:
       ZQCS on either rank and the PHY update and controller update handshakes
       with a command pending, whose tests (``test_zq_top_class``,
       ``test_phy_handshakes``) fail and stop before Verilator writes their
       data, the init handshake with a command pending, and a refresh
       postponed up to POSTPONE_MAX. Fourteen combinations of coding mode,
       polarity and DBI pair are missed because ``test_coding_dbi``, which
       runs traffic in every mode and polarity under each DBI pair, fails.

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
   * - Admission batch preference
     - The scheduler's batch hint is still the direction of its mode on the
       rank of the last CAS, with the other direction as the next batch.
       With that hint the preference lowers ``test_perf_stream`` from 68.3%
       and 66.7% to 62.0% (8 Gb) and 60.6% (16 Gb), seed 25, and the worst
       share of ``test_perf_share`` from 86.4% and 85.8% to 83.5% and 81.5%
       (seed 32) and from 88.5% and 85.6% to 85.2% and 83.0% (seed 33).
       ``test_dr11_partial_share`` is unchanged (0.0724 against 0.0726 lines
       a cycle, seed 18).
   * - Paired refresh windows
     - Refreshes of both ranks are issued in one window, but the window is
       not steered to a read/write turnaround.
   * - PHY master refresh gap
     - With PHYMSTR_MAX at 8, the gap between refreshes across a mastership,
       (P + 1) x T_REFI plus the acknowledge latency, can exceed the nine
       T_REFI that DDR4 allows. PHYMSTR_MAX takes values up to 15, and
       ``test_phymstr_refresh_gap`` measures 47,604 nCK (15.3 T_REFI)
       between REFs across a mastership of 15 T_REFI. tphymstr_resp has no
       register and is not checked.
   * - DBI switch and refresh
     - The DBI switch holds refresh commands during its precharge and MR
       writes, so a forced REF that falls due then is late by up to that
       length. Found by reasoning. In ``test_dbi_switch_refresh`` (seed 47)
       36 switches start with rank 0 at its postponement limit, and in each
       the forced REF went during the drain, 12 to 112 cycles after the CTRL
       write, so none fell due in the precharge and MR writes and none was
       late.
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
   * - Simulation speed
     - The top-level testbench is compiled at -O1 for a short build, which
       costs about 12% simulation time on the long performance tests. Unit
       watchdog limits were measured at the seeds CI runs only.
