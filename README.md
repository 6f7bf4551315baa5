# Talitha-DMC

Talitha-DMC is a DDR4-3200 memory controller IP in SystemVerilog for one 72-bit
ECC channel of up to two ranks of x8 devices. Four 256-bit AXI4 ports share the
channel through a 48-entry, bank-group-aware reordering scheduler with
guaranteed bandwidth per port. Data is coded per address region for DRAM
retention: Hsiao SEC/DED, per-byte inversion, or 64-bit inversion with SEC. The
controller and its 1:4 DFI run at 400 MHz, so one controller cycle carries one
BL8 burst.

```
  AXI p0..p3
      |
  +---v--------------+   +-----------+   +----------------+   +-------------+
  | port front end x4 |-->| QoS and   |-->| address map,   |-->| scheduler   |
  | split, buffers,   |   | admission |   | regions,       |   | 48 entries  |
  | ROB, excl monitor |   +-----^-----+   | same-line chain|   +--+------+---+
  +---^-----------^---+         |         +----------------+      |      ^
      |           |        scrubber, profiler              cmd    |      | legality
      |           |                                               v      |
      |      +----+--------+   +------------+   +------------+  +-+------+--+
      |      | write path  |<--| commands   |-->| DFI phases |  | timing    |
      |      | encode, DBI |   +------------+   | 1:4        |  | engine    |
      |      +------+------+                    +-----+------+  +-----------+
      |             +---------------------------------> DFI <-- PHY
      |      +-------------+                          |
      +------| read path   |<-------------------------+
             | DBI, decode |    refresh/ZQ/power, init, error manager, CSR (APB4)
             +-------------+
```

## Features

- Four AXI4 slave ports: INCR, WRAP and FIXED bursts of every size, 16 reads
  and 16 writes held per port (up to 18 and 17 unanswered on AXI), per-ID read
  reordering, exclusive access monitor with four reservations a port, read data
  two cycles after decode.
- Admission with per-port token buckets (guaranteed and maximum rate), latency
  classes from AxQOS, read and write queue quotas per port, and an order
  without rounds: top-class heads, full guaranteed buckets, heads of the
  current and next batch in turn, then guaranteed tokens, one line a cycle.
- Programmable address map with bank hashing, 16 regions with cell polarity and
  coding mode, same-line ordering chain across ports.
- Scheduler with two-stage pipelined selection, row-hit-first with an age cap,
  bank-group alternation, write-drain watermarks, direction phases of at most
  SCHED_PHASE CAS in which CAS batches of one rank alternate between the
  ranks, an announced next batch, a guaranteed-rate turn, an exit for urgent
  and top-class entries once their row is open, and
  one owner per bank for ACT and PRE, with row runs (ROW_IDLE, ROW_RUN) and
  an idle-timed page close (PAGE_IDLE) under the adaptive page policy.
- Timing engine for every DDR4 constraint, programmed in DRAM clocks.
- Per-rank refresh with postponement and pull-in, ZQCS with a deferral limit,
  power-down and self-refresh with DRAM clock stop, initialization with a
  firmware MR table, PHY master (both state_sel kinds, refresh credit per
  type), PHY update and controller update handshakes.
- Write and read paths with Hsiao (72,64) SEC/DED, per-byte inversion and
  64-bit inversion with SEC (72,65), write and read DBI switchable at run time,
  read-modify-write.
- Error log, per-region counters, patrol scrubber and retention profiler.
- APB4 register file across a clock-domain bridge, C header `sw/tdmc_regs.h`.

The specification is `doc/interface.rst`. Known issues are listed in
`doc/known_issues.rst`.

## Release

Release 1.0 is not yet made. Seven layout runs of nine are signed off under
the present constraints (the port and scheduler runs have not finished), and
the initialization check from X fails on the full-size netlist, where one scheduler register keeps X through the reset in
a four-state simulator although the reset proof shows its mapped logic
resets it. The completion proof is done only in part, the age cap is not
proved, the streaming target is missed, and so is the share of a port that
only writes (see `doc/known_issues.rst`).

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, the OpenROAD
flow for ASAP7, Python 3 and ccache.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, ASAP7-macro and proof builds and the layout wrappers |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Every unit testbench and top-level test in `dv/tests.list` and `dv/tests/top.list` |
| `make coverage` | `make test COVERAGE=1`, then line, branch and cover point figures per unit against 90% (`make coverage-report` alone reports existing data) |
| `make mutants-ci` | The deliberate test bugs of `dv/mutants/mutants.csv` for the units named in its header |
| `make formal` | Coding proofs, scheduler timing proofs by induction and to a bound in three bank layouts, the scheduler's queue invariants, the scheduler rules as SVA in simulation, and the age cap in simulation at the shortest timings |
| `make model` | Murphi ordering models (rumur) |
| `make synth` | OpenROAD flow synthesis of `tdmc_top` (or `SYNTH_TOP=<unit>`) and slow-corner timing |
| `make pnr` | OpenROAD flow layout unit by unit (or `RUN=<run>`), timed at the slow and fast corners |
| `make residual` | Residual error rates per coding mode, polarity and data set |
| `make gate` | The cell functions against the flow's models, and the synthesized netlist in `test_smoke`, `test_refresh_ranks`, a reset check from X and an initialization and refresh check from X (Icarus), and a SAT proof of every mapped reset (Yosys) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make formal`,
`make test COVERAGE=1`, `make coverage-report` and `make mutants-ci`.
`make formal-prove`, `make model`, `make synth`, `make pnr`, `make gate` and
`make residual` run outside CI. The initialization and refresh check from X
also runs in `make test` on the RTL as Yosys elaborates it
(`make -f dv/gate/gate.mk init-check-rtl`, Icarus), because Verilator reads
every value as known. `make test` ends with a line `N passed,
M failed`, where M counts unexpected failures. Failing tests listed in
`doc/known_issues.rst` are counted on the line above it.

`.ci/run` runs one job a core (`nproc`), and `CI_JOBS` sets another count.
`make formal` runs on three cores beside `make test COVERAGE=1`, because its
longest bounded tasks leave most cores idle in their last minutes, and a
failing proof still fails the run. The script prints the wall, user and system time
of each step and the compiler cache hits. The units and the top-level
testbench are compiled once, with coverage, and the mutant copies reuse those
builds from the cache.

A fresh clone ran `.ci/run` with an empty HOME on eight cores in 18.9 minutes
of wall time and 132 minutes of CPU time (user and system, summed over the
steps below), against the aims
of 30 minutes and about 180 minutes. It ran 104 tests that passed, 0
unexpected failures and 7 known failures, `make formal` passed, the coverage
report passed with 99.4% of lines, 98.8% of branches and 144 of 152 bins hit
(8 excluded), and `make mutants-ci` killed 29 of the 30 mutants (m04
survives, as listed). The later commits change only the README, the
documents and the reset proof, which CI does not run. The steps are listed
below.

| Step | Wall s | CPU s (user and system) |
| --- | --- | --- |
| `make lint` | 39 | 134 |
| `make elab` | 48 | 58 |
| `make -f dv/tb.mk tb-lint` | 39 | 39 |
| `make formal` (beside the tests) | 537 | 1,257 |
| `make test COVERAGE=1` | 843 | 5,391 |
| `make coverage-report` | 7 | 6 |
| `make mutants-ci` | 149 | 1,056 |

## Measured results

The performance figures below were measured by `make test` on the Verilator
testbench, with DDR4-3200 22-22-22 timings, two ranks, read and write DBI on and
refresh running. The requirement's target is given beside each.

| Figure | Measured | Target | Test |
| --- | --- | --- | --- |
| Utilization, four ports streaming 2 KB bursts | 67.7% (8 Gb), 67.6% (16 Gb), 3.62 and 3.80 CAS per ACT | 85% | `test_perf_stream` |
| The same with the two ports of each rank a further 32 KB apart, in different banks | 73.4% (8 Gb), 71.9% (16 Gb), 4.89 and 4.97 CAS per ACT | 85% | `test_perf_stream_split` |
| Utilization, random 64-byte accesses, 70% reads | 58.2% (8 Gb), 57.2% (16 Gb) | 55% | `test_perf_random` |
| Worst share of ports 1 to 3 under a port-0 read row-miss flood | 96.3% (8 Gb), 95.1% (16 Gb) of guaranteed | 95% | `test_perf_share` |
| Worst share of ports 1 to 3 under a port-0 write row-miss flood | 103.5% (8 Gb), 99.5% (16 Gb) of guaranteed | 95% | `test_perf_share_write` |
| Share of a port streaming 2 KB reads at a guarantee of 0.2 lines a cycle under a port-0 read row-miss flood | 69.3% (8 Gb), 68.3% (16 Gb) of guaranteed | 95% | `test_dr31_stream_share` |
| Share of a port that only writes, at a guarantee of 0.2 lines a cycle, against three read streams | 60.4% (8 Gb), 58.3% (16 Gb) of guaranteed | 95% | `test_dr26_write_only_share` |
| Partial-write share of port 1 under a port-0 flood | 0.207 lines a cycle | 0.119 | `test_dr11_partial_share` |
| Worst top-class read under the flood | 164 cycles (8 Gb), 254 (16 Gb) | 204, 284 | `test_perf_latency` |
| Worst top-class read of a line just written on rank 0 | 163 cycles (8 Gb), 249 (16 Gb) | 204, 284 | `test_perf_latency` |
| Unloaded top-class read, AR to last R beat, refresh off | 32.0 cycles mean | | `test_perf_latency` |

In both streaming rows each port alternates 2 KB reads and 2 KB writes at
sequential addresses with eight bursts outstanding, ports 0 and 2 on rank 0 and
ports 1 and 3 on rank 1, the two ports of a rank 32 MB apart in the same banks
(or a further 32 KB apart in the split row). In the write-only row port 2, at
RATE_GUAR 51, is offered 0.22 lines a cycle of random full-line writes with up
to 32 outstanding in the testbench, while ports 0, 1 and 3, at RATE_GUAR 32,
each keep eight 2 KB reads outstanding in their own rows of both ranks.

The streaming target is missed, and so are the shares of a streaming port under
the flood and of a port that only writes. `doc/known_issues.rst` lists them
with every other failing test and every limit. The write-only share was
measured on this build by `make -s -f dv/tb.mk sim TEST=dr26_write_only_share
SEED=56`. The rows of the first five tests, the partial-write share and the
two latency rows were measured on the scheduler with direction phases, at the
seeds of `dv/tests/top.list`, through the testbench binary (`make -s -f
dv/tb.mk sim`), the write-flood share on a scratch copy that selects the same
rules by run-time switches.
The other rows, the paragraph below and the lost-slot table are those of the
`.ci/run` below (`make test COVERAGE=1`) on the scheduler before direction
phases.

With direction phases the runs of CAS of one direction hold 24.1 CAS on
average in `test_perf_stream` at 8 Gb, 28.0 in `test_perf_stream_split`, 37.2
in `test_perf_random` and 20.0 in `test_perf_share`, and the CAS batches 10.3,
12.6, 6.0 and 3.7. `test_perf_random` closes 4,554 of 41,775 ACTs (10.9%)
before any CAS at 8 Gb.

`test_perf_random` also counts the ACTs whose row is closed before any CAS
uses it: 5,059 of 45,024 (11.2%) at 8 Gb and 4,848 of 44,239 (11.0%) at
16 Gb. The scheduler monitor of every performance test prints batch lengths,
batch end causes, queue composition and the reason for each cycle without a
CAS as `SCHEDMON` lines (defined in `dv/README.rst`). In `test_perf_stream` at
8 Gb the CAS batches hold 8.7 CAS on average and 4,233 of 4,864 end by the
idle exit, in `test_perf_random` 7.1, in `test_perf_share` 3.8, in
`test_perf_share_write` 3.8, in `test_dr11_partial_share` 4.7 and in
`test_perf_latency` 2.7 under the flood. The same lines give CAS per ACT and
the length of each run of CAS of one direction, both taken from the DRAM
command trace. In `test_perf_stream` at 8 Gb such runs hold 25.3 CAS on
average, and 26.9 in `test_perf_stream_split`.

The CAS slots lost in the measurement windows, by cause, are listed below as a
share of all slots in percent. The causes are derived in the testbench from the
DRAM command trace and the programmed timings.

| Cause | stream 8 Gb | stream 16 Gb | random 8 Gb | random 16 Gb | share 8 Gb | share 16 Gb | share write 8 Gb | share write 16 Gb |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Read-to-write turnaround | 2.9 | 2.8 | 0.8 | 0.9 | 2.6 | 2.1 | 2.2 | 2.7 |
| Write-to-read turnaround | 1.1 | 1.0 | 0.4 | 0.5 | 2.2 | 1.9 | 1.7 | 1.9 |
| Rank switch | 4.8 | 4.6 | 7.9 | 7.7 | 9.6 | 9.7 | 10.2 | 9.6 |
| Same bank group (tCCD_L) | 0.9 | 0.7 | 3.4 | 3.2 | 5.2 | 5.1 | 5.1 | 4.8 |
| Row miss, no other CAS | 3.9 | 3.0 | 5.5 | 5.2 | 14.5 | 13.4 | 14.6 | 14.4 |
| tFAW and tRRD | 0.4 | 0.5 | 5.6 | 5.5 | 4.3 | 4.6 | 4.0 | 4.3 |
| Refresh and ZQ | 3.4 | 5.4 | 3.2 | 4.9 | 3.2 | 4.6 | 2.4 | 3.3 |
| No queued work | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 |
| Mode-switch wait | 4.3 | 4.0 | 1.3 | 1.2 | 3.3 | 2.7 | 2.6 | 3.5 |
| Other | 12.5 | 12.6 | 9.4 | 9.3 | 9.6 | 9.6 | 10.4 | 9.5 |
| Used | 65.8 | 65.4 | 62.4 | 61.5 | 45.5 | 46.4 | 46.8 | 46.1 |

`make coverage` measured 99.4% of the design's lines and 98.8% of its branch
arms against the 90% target. Of the 152 cover point bins, 144 are hit, every
batch-end cause of the scheduler among them, and 8 are listed with their
reasons in `dv/cov/exclusions.txt` (six raw-storage bins with DBI on, one bin
that cannot exist and the init handshake with a command pending). The
functions of `tdmc_pkg` read 0 of 9 lines although admission calls them in
every cycle; why Verilator does not count them was not traced.
`dv/README.rst` defines the figures.

### Formal proofs

The five properties of the requirements stand as listed below. `formal/README.rst`
gives each harness, its abstractions and every task.

| Property | Status | Command |
| --- | --- | --- |
| Every command meets every programmed timing | Proved unbounded by k-induction in three two-bank layouts (21 scheduler rules), and to depth 32 and 20. The maintenance and power rules (tRFC, tXS, tXSDLL, tXP, tXPR, tCKE, tCKESR, tMOD, tMRD, the ZQ times) are proved by k-induction at one and two ranks, with free maintenance sources and with the refresh and initialization units | `make formal`, two-rank unit sources in `make formal-prove` |
| Completion and order of AXI transactions with their data | Proved in part, by parts. The same-line chain (with region attributes), a tagged scheduler entry from insert to retire and the write buffer are proved by k-induction, the data path behind a one-line memory model in four latency sets, and admission (a grant only with a free entry, each request granted once). The port front end is proved by k-induction at 4 transactions and 8 lines: read lines in AR order with their addresses, R beats in per-ID AR order with RLAST on the last and no beat beyond those owed (`port_rd_small_kind`), each beat with the data and response of its line (`port_rd_data_small_kind`), W beats into the buffer and write lines once and in order (`port_wr_small_kind`), and B in AW order per ID after every line of its write is settled, with its response (`port_b_chain_small_kind`, `port_b_small_kind`). At the product size (16 transactions, 32 lines) the port's write lines are proved, its B properties are undecided (`port_b_kind`) and its read side is checked to depth 10. At 2 transactions and 4 lines, with RREADY, BREADY, WVALID and admission's ready never low twice in a row and line answers within 3 and 6 cycles, every accepted AR ends with its last R beat within 555 cycles (`port_rd_live_kind`) and every accepted AW gets its B within 348 cycles (`port_wr_live_kind`), both by k-induction of depth 2 on a count of the work left ahead of the witness. At 4 transactions and 8 lines both are undecided after 3,000 s (`port_rd_live4_kind`, `port_wr_live4_kind`). Behind the port, that every transaction is answered rests on the age cap, which is not proved | `make formal` (chain, entry, buffer, port at 4 transactions and 8 lines, port bounded response at 2 transactions and 4 lines), `make formal-prove` (data path, port read data, product size and bounded response at 4 transactions, admission) |
| Decode of encode is the identity | Proved for every mode, polarity and read DBI setting | `make formal` |
| No stored byte holds a majority of weak values in the inversion modes | Proved | `make formal` |
| No entry waits past the age cap | Not proved, after two attempts. The wait is split at the retirement of each entry ahead, with a bound on the time an entry spends as the oldest queued entry (`a_head_cap`). At two entries with the shortest timings (cap 306 cycles) `age_small_kind` (HEAD_CAP 40, depth 50) fails its base case at step 46 on a reachable trace in which a scrub is the oldest entry for 41 cycles, a wait of 41 against the cap, and its induction step fails on `a_head_cap`. A bounded run at HEAD_CAP 48 found no failure to step 55 and was stopped in step 56 after 37 min. `age_kind` (eight entries, cap 1,174) was not run with the head invariants, and `abc pdr` was undecided after 3,238 s and 2,400 s in earlier runs. `age-short-sim` holds the cap at eight entries. The queue invariants are proved (`age_inv`) | `make formal-prove`, `age-short-sim` and `age_inv` in `make formal` |

### Synthesis

`make synth` synthesizes `tdmc_top` at full size (48 entries, two ranks, four
ports) with the OpenROAD flow for ASAP7 from `syn/config.mk` and
`syn/constraints.sdc`, and OpenSTA times the netlist at the slow corner. The
port buffers map to `fakeregfile_32x46` macros. Timing is before placement,
with ideal clocks and no wire load, on data pins only, and paths from the reset
ports are left out because resets are not yet buffered.

| Figure | Value | Command |
| --- | --- | --- |
| Worst setup slack, `clk` at 2,500 ps, 50 ps uncertainty | +19.8 ps | `make synth` |
| Worst setup slack, `pclk` at 10,000 ps, 100 ps uncertainty | +6,674.6 ps | `make synth` |
| Cells | 710,087 | `make synth` |
| Area | 96,553.7 um2 | `make synth` |
| Run time, peak memory | 39 min beside one layout run, 3.7 GB | `make synth` |

The table gives the RTL before the scheduler registered its configuration,
and `make synth` has not been run on this RTL. Its worst paths ran from the
configuration registers through the scheduler's pick stage into the owner
choice's hold state (`owner_hold`, +19.8 ps, 57 cells). The scheduler now
registers those fields at its boundary, so such paths start at its own copy.
The profiler's refresh hold leaves a register, because decoded from the
profiler's phase it started a path through the refresh and handshake units
into the same state, which `make synth` timed at -162.6 ps before the change.
The largest units are the 48 scheduler entries (83,424 cells), the owner
choice (66,380), the ports' write buffers and read reorder logic (63,036 and
62,990 over four ports) and the pick stage (58,425).

The design is far above the 40,000 cells that one layout run can take on the
build machines, so `make pnr` lays it out unit by unit (see Layout below).

### Layout

`make pnr` takes the design through the stock OpenROAD flow for ASAP7 one run
at a time, from the same `syn/config.mk` and `syn/constraints.sdc`. The top of
each run is a flat-port wrapper from `rtl/tdmc_pnr.f`, whose ports are the unit
ports of `tdmc_top` with each interface split into its signals. Every wrapper
port gets the SDC budget of 30% of the period, and 25 ps for hold, counted
from the clock at one register of the block, because the logic on the other
side of a port hangs on the same clock tree. Every input is driven by a BUFx2
and every output drives 4 fF, and each clock has a setup and a hold
uncertainty (50 and 20 ps at `clk`, 100 and 20 ps at `pclk`). The resets,
which are synchronous, are timed as data once the flow has buffered them. Hold
is repaired to 20 ps rather than to zero, because the parasitics extracted after
detailed routing take a few ps from the estimate that the repair works on. The
maintenance and write path runs, with thousands of output ports, repair hold
to 30 ps, because the maintenance run ended at -18.4 ps at the fast corner
with 20 ps. For the same reason the timing, port and scheduler runs repair
setup to 20 ps, because repair to zero left the first two at +6.3 ps and
+2.1 ps after global routing, and the scheduler's worst path from an input
had +20.1 ps. These settings are per run in the Makefile
(`PNR_UTIL_*`, `PNR_HOLD_*`, `PNR_SETUP_*`, `PNR_PINS_*`), each with its
reason.

`make pnr RUN=<run>` takes one run or a list, and the runs go one after
another (`PNR_JOBS` runs side by side, and `PNR_CORES` threads each, 3 by
default). A run that fails does not stop the others. Each run is checked
when it ends, and `make pnr` then prints one line for every run and fails if
any run failed. When every run is made, it also fails on a unit of
`tdmc_top` that no run holds. Detailed routing takes most of the memory, 19
to 23 GB in the port, write path and scheduler runs, so each of those needs
the 24 GB build machine to itself.

After routing, `syn/pnr_sta.tcl` reads the extracted parasitics and reports, at
the slow (WC) and fast (BC) corners, the worst setup and hold slack of each
clock and of the paths from each reset port. It also reports routed nets, cells
and area, and it reads the constraints back from STA to count the ports that
have a minimum and a maximum delay on both edges, the inputs with a driving
cell, the outputs with a load and each clock's uncertainty. `syn/pnr_report.py` prints one
line per run, with the detailed-route violations and the run time and peak
memory summed over the flow's step logs. It fails on an unrouted net, a DRC
violation, a negative slack, a clock or reset without a timed path, a port
without both delays, an input without a driving cell, an output without a
load, a clock without uncertainty, an unconstrained endpoint, an unfinished step, or a report
that is missing or does not parse.

The register, admission, maintenance, read path, profiler and timing engine
runs are signed off under the present constraints, and so is the write path
run. Each routes every net with no DRC violation and meets setup and hold at
both corners in every clock domain. The hold repair added 1,072 buffers to
the register run, 416 to the admission run, 1,762 to the maintenance run, 173
to the read path run, 826 to the profiler run, 193 to the timing engine run
and 2,747 to the write path run. At the slow corner the resets are timed
with +704.9 ps recovery and +74.3 ps removal slack (`rst_n`) and +6,615.0 ps and +96.2 ps (`presetn`) in the register run,
+470.1 ps and +187.6 ps in the admission run, +803.8 ps and +107.5 ps in the
maintenance run, +1,409.9 ps and +68.7 ps in the read path run, +975.9 ps
and +123.1 ps in the profiler run and +934.5 ps and +74.7 ps in the timing
engine run. In the write path run they are +1,413.0 ps and +84.5 ps. The
register, admission, maintenance, read path and profiler runs were made on
earlier builds and not run again, because neither their RTL
nor their settings have changed since. The read path run was made in two parts
on one copy of the tree, to global routing and then from the saved global
route to the end.

The runs are listed below with their results, slack in ps at `clk` (2,500 ps)
and at `pclk` (10,000 ps, in `regs` only). Every figure in a row comes from
`make pnr RUN=<run>` for the run named in it, on the RTL of this build unless
the row says otherwise. The port front end, four in `tdmc_top`, is laid out
once, and the scheduler at 16 of its 48 entries. A die is sized by its cells
or by its pins, whichever needs more. The 5,570 ports of the profiler run set
its utilization to 15%, and the 4,892 ports of the maintenance run set its
utilization to 10%. The write path's 11,183 ports are placed on M4 to M7 one
track apart at 20% utilization, with free tracks beside the clock pin.

| Run | Units | Size | Cells | Area um2 | WNS/WHS WC | WNS/WHS BC | DRC | Routed nets | Hours | Peak GB |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `timing` | `tdmc_timing` | full | 35,603 | 4,168.8 | +53.2 / +48.1 | +496.0 / +17.5 | 0 | 35,758 of 35,758 | 1.40 | 10.3 |
| `rpath` | `tdmc_rpath` | full | 33,380 | 4,857.8 | +643.2 / +45.9 | +807.3 / +19.2 | 0 | 33,869 of 33,869 | 1.08 | 11.3 |
| `profiler` | `tdmc_profiler` | full | 33,587 | 4,754.9 | +692.8 / +31.1 | +1,251.1 / +14.0 | 0 | 34,294 of 34,294 | 0.90 | 15.8 |
| `regs` | `tdmc_csr`, `tdmc_errmgr`, `tdmc_scrub` | full | 37,203 | 4,784.1 | +397.4 / +37.4 at `clk`, +2,277.7 / +37.9 at `pclk` | +794.8 / +13.5 at `clk`, +2,398.0 / +20.0 at `pclk` | 0 | 38,686 of 38,686 | 4.11 | 14.8 |
| `wpath` | `tdmc_wpath` | full | 40,519 | 4,974.3 | +386.2 / +52.9 | +744.8 / +21.8 | 0 | 44,370 of 44,370 | 1.98 | 17.6 |
| `port` | `tdmc_port` | one of four | not finished, +23.4 ps setup after global routing | | | | | | | |
| `admit` | `tdmc_admit`, `tdmc_addr_map` | full | 25,040 | 3,367.5 | +116.4 / +32.1 | +576.1 / +14.5 | 0 | 26,618 of 26,618 | 3.38 | 8.8 |
| `maint` | `tdmc_refresh`, `tdmc_init`, `tdmc_dfi` | full | 15,955 | 1,881.1 | +118.7 / +40.5 | +566.3 / +21.7 | 0 | 18,102 of 18,102 | 0.72 | 9.2 |
| `sched` | `tdmc_sched` | 16 entries | not finished, +20.2 ps setup after global routing | | | | | | | |

The port run reached global routing with +23.4 ps of setup slack at the slow
corner after 3,551 hold buffers (63,057 cells, 10,514.5 um2 with the macros).
Its detailed routing, with four threads, was down to 2,028 violations at 70%
of its fourth iteration after 1.9 hours at 19.7 GB, when the kernel killed it
for lack of memory because a second job had been started beside it. It was
not run again. The scheduler run at 16 entries reached global routing with
+20.2 ps of setup slack after 796 hold buffers (72,768 cells, 8,217.6 um2).
Its detailed routing, with eight threads, ended its first iteration with
29,356 violations after 22 minutes and had taken 23.0 GB, nearly all of the
build machine, early in the second, where it was stopped.

### Gate-level simulation

`make gate` simulates the synthesized netlist of `tdmc_top`. The port
buffers' `fakeregfile_32x46` macros are simulated by
`dv/macros/fakeregfile_32x46.sv`, which has the LEF pins, one write port and
one read port. Five checks run on the same netlist.

- The cell functions. `dv/gate/gate_cells.py` writes every cell of the ASAP7
  RVT Liberty files as one assignment, or one clocked process for a flop, and
  leaves out latches, clock gates and flops with set or reset, so that a
  netlist using them fails to build. Each of the 185 written cells is compared
  in Icarus with the flow's `*RVT*.v` model over every input combination, and
  each flop over a sequence of clock edges.
- The top-level testbench, built by `dv/tb.mk` with `TB_GATE=1`, runs
  `test_smoke` and `test_refresh_ranks` with the reference model, rank model
  and AXI checks. `test_refresh_ranks` runs 12,888 cycles, three refresh
  limits of each rank, with each rank busy while the other is idle. The bound
  checkers are left out, because they need the RTL hierarchy. Before
  Verilator reads the netlist, `dv/gate/gate_inline.py` replaces every cell
  instance with its cell's function.
- An Icarus Verilog testbench (`dv/gate/tdmc_gate_xcheck.sv`) on the flow's
  `*RVT*.v` and `empty.v` models starts with every flop and macro word at X,
  holds the inputs quiet and applies the resets for 16 cycles of their
  clocks. For 400 `clk` cycles after the last release, every AXI valid and
  ready, `pready`, the DFI chip selects, ACT, CKE, ODT, `dfi_reset_n`, the
  data enables and the PHY handshakes must be known. Address, bank and bank
  group are checked in phases with a chip select asserted. It runs once for
  each order of the resets.
- A second Icarus testbench (`dv/gate/tdmc_gate_init.sv`) also starts from X,
  programs short timings and the MR table over APB, answers the DFI
  initialization handshake and writes to rank 1, and checks that every
  control output stays known and that each rank gets its REF within
  (POSTPONE_MAX + 1) x T_REFI for 2,400 cycles after initialization
  (`make -f dv/gate/gate.mk init-check`). Because Verilator reads every
  value as known, the same testbench also runs in `make test` on the RTL as
  Yosys elaborates it, without mapping or constant X (`make -f
  dv/gate/gate.mk init-check-rtl`).
- A reset proof (`dv/gate/reset_proof.py`, `make -f dv/gate/gate.mk
  reset-proof`). Yosys names each flop after the register it was mapped
  from, and for every flop named with a synchronous reset, module by module,
  its SAT solver proves that the flop's next value is its reset value while
  `rst_n` (`presetn` on the APB side) is low, with every flop, macro and
  submodule output left free. A four-state simulator cannot show this where
  the mapped logic gives the reset value as `a & ~a`. Registers that the RTL
  leaves unreset but that synthesis maps with a reset, because they take a
  constant under some condition, are waived one by one in
  `dv/gate/reset_waivers.txt`, and a waiver that matches no such flop fails
  the proof. It does not see a register that the RTL resets but that
  synthesis maps without a reset in its name.

`make gate` synthesizes the netlist at ENTRIES=16 under `build/gate` and says
so in its output. `make gate GATE_ENTRIES=` takes the full-size netlist of
`make synth` instead.

The netlist columns of the table give the RTL before the scheduler
registered its configuration, and no netlist of this RTL has been simulated.
`make gate` passed on the ENTRIES=16 netlist of that RTL (496,702 cells, 66
minutes of synthesis at 1.7 GB), before the reset proof was added. On the
full-size netlist of
`make synth` (see Synthesis above), `make gate GATE_ENTRIES=` passed the
cell check, `test_smoke`, `test_refresh_ranks` and the reset check from X in
each order, and failed the initialization and refresh check from X, in 27
minutes at 7.0 GB. X reaches the DFI chip selects from cycle 1,097, because
the scheduler's `next_write` register stays X through the reset: its mapped
next value under reset is `q & ~s & s` for an internal net `s`. The reset
proof on the same netlist shows that register, and every other flop mapped
with a reset apart from the 264 waived ones whose RTL has no reset, takes
its reset value (see `doc/known_issues.rst`).

| Check | This RTL | Netlist, ENTRIES=16 | Netlist, full size | Command |
| --- | --- | --- | --- | --- |
| Cell functions against the flow's models | netlist only | passed, 185 cells | same cells | `make -f dv/gate/gate.mk cells-check` |
| `test_smoke`, seed 1 | passed | passed | passed | `make -f dv/tb.mk sim TB_GATE=1` |
| `test_refresh_ranks`, seed 66 | passed | passed, 24 REFs a rank, longest gap 3,172 nCK | passed, 24 REFs a rank, longest gap 3,203 nCK | `make -f dv/tb.mk sim TB_GATE=1 TEST=refresh_ranks SEED=66` |
| Reset from X, each of three reset orders | netlist only | passed | passed | `make -f dv/gate/gate.mk xcheck` |
| Initialization and refresh from X | passed at ENTRIES=16 and at full size | passed, 9 REFs a rank, longest gap 300 of 600 cycles | failed, X on `dfi_cs_n` from cycle 1,097 | `make -f dv/gate/gate.mk init-check-rtl`, `init-check` |
| Reset proof | netlist only | not run | passed: 20,034 of 66,481 flops mapped with a reset, 19,770 reset, 264 waived | `make -f dv/gate/gate.mk reset-proof` |


### Residual error rates

`make residual` (seed 1, 1,024 lines a set) writes each data set to a region
of each mode and polarity with write and read DBI on, leaks charge in the rank
model and reads every line back. A cell holding charge flips with probability
2e-3, and a cell without charge with 5e-5 times that, the share of 0-to-1
errors in true cells given in section 4 (DRAM error model) of the reference
document on DRAM retention errors and DBI coding. Anti cells mirror it. The
data sets are 8-, 16- and 32-bit two's-complement samples, each near-normal
(the sum of four uniforms) with a standard deviation of 8, 256 and 65,536 LSB,
saturated to the type, and uniform random words. The weak fraction is taken
over all 576 stored bits before the flips, and the other columns are per line
read. Silent corruption is an OKAY response with data other than written,
counted against the reference model.

| Mode | Cells | Data | Weak fraction | Raw flips | Corrected | Uncorrectable | Silent corruption |
| --- | --- | --- | --- | --- | --- | --- | --- |
| SEC/DED | true | int8 | 0.4876 | 0.5791 | 0.3945 | 0.0283 | 0.0010 |
| SEC/DED | true | int16 | 0.5009 | 0.5889 | 0.4268 | 0.0205 | 0.0000 |
| SEC/DED | true | int32 | 0.5019 | 0.5752 | 0.4121 | 0.0225 | 0.0000 |
| SEC/DED | true | random | 0.4995 | 0.5576 | 0.3945 | 0.0215 | 0.0000 |
| SEC/DED | anti | int8 | 0.5134 | 0.5996 | 0.4443 | 0.0176 | 0.0000 |
| SEC/DED | anti | int16 | 0.4995 | 0.5938 | 0.4512 | 0.0166 | 0.0010 |
| SEC/DED | anti | int32 | 0.4988 | 0.5566 | 0.3945 | 0.0225 | 0.0000 |
| SEC/DED | anti | random | 0.4993 | 0.6006 | 0.4326 | 0.0215 | 0.0010 |
| Per-byte inversion | true | int8 | 0.2364 | 0.2793 | 0.0000 | 0.0000 | 0.2461 |
| Per-byte inversion | true | int16 | 0.2281 | 0.2871 | 0.0000 | 0.0000 | 0.2490 |
| Per-byte inversion | true | int32 | 0.2186 | 0.2529 | 0.0000 | 0.0000 | 0.2207 |
| Per-byte inversion | true | random | 0.3628 | 0.4062 | 0.0000 | 0.0000 | 0.3408 |
| Per-byte inversion | anti | int8 | 0.2385 | 0.2930 | 0.0000 | 0.0000 | 0.2607 |
| Per-byte inversion | anti | int16 | 0.2428 | 0.2793 | 0.0000 | 0.0000 | 0.2461 |
| Per-byte inversion | anti | int32 | 0.2337 | 0.2490 | 0.0000 | 0.0000 | 0.2256 |
| Per-byte inversion | anti | random | 0.3934 | 0.4688 | 0.0000 | 0.0000 | 0.3662 |
| 64-bit inversion with SEC | true | int8 | 0.4197 | 0.4492 | 0.3584 | 0.0039 | 0.0059 |
| 64-bit inversion with SEC | true | int16 | 0.4079 | 0.4707 | 0.3711 | 0.0049 | 0.0156 |
| 64-bit inversion with SEC | true | int32 | 0.3734 | 0.4287 | 0.3467 | 0.0039 | 0.0068 |
| 64-bit inversion with SEC | true | random | 0.4555 | 0.5137 | 0.3965 | 0.0068 | 0.0088 |
| 64-bit inversion with SEC | anti | int8 | 0.4206 | 0.4600 | 0.3594 | 0.0020 | 0.0078 |
| 64-bit inversion with SEC | anti | int16 | 0.4092 | 0.5156 | 0.3945 | 0.0029 | 0.0088 |
| 64-bit inversion with SEC | anti | int32 | 0.3761 | 0.4258 | 0.3555 | 0.0029 | 0.0078 |
| 64-bit inversion with SEC | anti | random | 0.4562 | 0.5059 | 0.3936 | 0.0039 | 0.0117 |
