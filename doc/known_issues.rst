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
       (seed 25, 64,000-cycle windows). Rows are opened for about 2.7 CAS each
       and rank switches cost about 9% of the slots. Closing rows only when
       another queued entry needs the bank was tried and gave 68.2% and 67.3%,
       so it was not kept.
   * - ``test_dr11_partial_share``
     - Port 1 gets 0.073 partial lines a cycle against 95% of its guaranteed
       0.125 while port 0 floods partial row misses. By the quota rule port 1
       holds 8 entries, and port 0's queued reads and slow writes keep each
       read or write phase over 100 cycles, so each partial write takes longer
       than the 67-cycle round trip the share needs. A fix needs a rule for
       ending a phase while another port waits in the other direction.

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
     - Missed after two attempts. Best figure 68.3% (8 Gb), measured by
       ``test_perf_stream``.
   * - Random utilization 55%
     - Met: 62.2% (8 Gb) and 61.4% (16 Gb), measured by ``test_perf_random``.
   * - 95% of the guaranteed share under a port-0 flood
     - Missed for partial writes (``test_dr11_partial_share``). No test yet
       measures it for full-line traffic.
   * - Latency-class bound
     - Not established. ``test_rc5_refresh_latency_bound`` saw a worst
       top-class read of 215 cycles, but its unloaded reference of 130 cycles
       includes waits behind refreshes that an idle rank pulls in, so the
       bound it checks (400 cycles) is looser than the requirement means.

Features not built or limited
=============================

The features and limits below are not yet as the specification or the
requirements ask.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - Limit
   * - ``dfi_dram_clk_disable``
     - Held low. Stopping the DRAM clock in self-refresh needs an early wake
       signal from the refresh unit to the DFI unit, which meets tCKSRX.
   * - PHY master in self-refresh
     - A PHY master request with ``dfi_phymstr_state_sel`` 1 is served like
       one with 0, and ``dfi_phymstr_cs_state`` and ``dfi_phymstr_type`` are
       not used.
   * - ZQCS deferral
     - ZQCS can be put off for as long as a top-class request keeps waiting for
       the rank. Paired refresh windows are not steered to a read/write
       turnaround.
   * - Controller update
     - Gives up after 1023 cycles without ``dfi_ctrlupd_ack``. An
       initialization started during PHY mastership drops the acknowledge.
   * - Age cap
     - The margin in the specification is derived by reasoning and checked by
       a simulation assertion. ``make formal-prove`` leaves the age-cap proof
       undecided at its 900-second limit.
   * - Timing proof
     - ``make formal`` proves every scheduler timing rule to depth 32 at the
       proof size. Unbounded, 11 of the 20 rules are proved and 9 are
       undecided at 1500 seconds (``make formal-prove``). At two banks in one
       bank group and one rank, the bank-group and rank-switch paths are not
       exercised by the proof.
   * - Pulled-in refresh
     - A read to an idle rank can wait up to one tRFC behind a refresh the rank
       pulled in, which raises the latency of isolated reads to about 130
       cycles.
   * - Clock target
     - No unit has been synthesized or timed on ASAP7, so 400 MHz is not
       confirmed. ``make synth`` and ``make pnr`` do not exist yet.
   * - Read return latency
     - The port takes four cycles from the read result to RVALID, against the
       two cycles the architecture budgets.
   * - Scrubber rate
     - The scrubber issues at most one request every two cycles, even with
       SCRUB_INTERVAL 0 or 1.
   * - Retention profiler
     - Tested at unit level only, against stand-ins for admission, the data
       paths and the queue status. No top-level test runs it.
   * - DBI enables
     - CTRL.WR_DBI_EN and CTRL.RD_DBI_EN are read at the encode and decode
       stages, so they must only change with no traffic.
   * - Exclusive reservations
     - Replacing the oldest reservation when all four are in use is built but
       not exercised by any test.
   * - Coverage, synthesis, layout
     - ``make coverage``, ``make synth`` and ``make pnr`` are not yet targets.
       ``make formal`` runs outside CI.
   * - Test build time
     - Each unit testbench takes one to three minutes to build on a loaded
       machine, against the one minute aimed at.
