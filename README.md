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
  and 16 writes outstanding per port, per-ID read reordering, exclusive access
  monitor.
- Admission with per-port token buckets (guaranteed and maximum rate), latency
  classes from AxQOS, per-port queue quotas, one line a cycle.
- Programmable address map with bank hashing, 16 regions with cell polarity and
  coding mode, same-line ordering chain across ports.
- Scheduler with two-stage pipelined selection, row-hit-first with an age cap,
  bank-group alternation, write-drain watermarks and read/write batching.
- Timing engine for every DDR4 constraint, programmed in DRAM clocks.
- Per-rank refresh with postponement and pull-in, ZQ calibration, power-down and
  self-refresh, initialization with a firmware MR table, PHY handshakes.
- Write and read paths with Hsiao (72,64) SEC/DED, per-byte inversion and
  64-bit inversion with SEC (72,65), write and read DBI, read-modify-write.
- Error log, per-region counters, patrol scrubber and retention profiler.
- APB4 register file across a clock-domain bridge, C header `sw/tdmc_regs.h`.

The specification is `doc/interface.rst`. Known issues are listed in
`doc/known_issues.rst`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang` and Python 3.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, ASAP7-macro and proof builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Every unit testbench and top-level test in `dv/tests.list` and `dv/tests/top.list` |
| `make mutants-ci` | The deliberate test bugs of `dv/mutants/mutants.csv` for the units named in its header |
| `make formal` | Coding proof, scheduler timing proof to depth 32, and the same rules as SVA in simulation |
| `make model` | Murphi ordering models (rumur) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and
`make mutants-ci`. `make formal`, `make formal-prove` and `make model` run
outside CI. `make test` ends with a line `N passed, M failed`, where M counts
unexpected failures. Failing tests listed in `doc/known_issues.rst` are counted
on the line above it.

## Measured results

The figures below were measured by the top-level tests (`make test`) on the
Verilator testbench, with DDR4-3200 22-22-22 timings, two ranks, read and write
DBI on and refresh running. The requirement's target is given beside each.

| Figure | Measured | Target | Test |
| --- | --- | --- | --- |
| Utilization, four ports streaming 2 KB bursts | 68.3% (8 Gb), 66.7% (16 Gb) | 85% | `test_perf_stream` |
| Utilization, random 64-byte accesses, 70% reads | 62.2% (8 Gb), 61.4% (16 Gb) | 55% | `test_perf_random` |
| Partial-write share of port 1 under a port-0 flood | 0.073 lines a cycle | 0.119 | `test_dr11_partial_share` |
| Worst top-class read under forced refresh | 215 cycles | see known issues | `test_rc5_refresh_latency_bound` |

The streaming and share targets are missed. `doc/known_issues.rst` lists them
with every other failing test and every feature not yet built. No figure for
clock frequency or area exists yet, because nothing has been synthesized.
