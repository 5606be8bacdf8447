# vetiver-dmc

vetiver-dmc is an eight-port, two-subchannel DDR5-6400 memory controller in
SystemVerilog. It takes AXI4 traffic from tenants that do not trust each
other, queues it per subchannel, schedules it against every DRAM timing rule
with SEC-DED ECC, refresh and PRAC alert back-off (ABO), and hands decoded
commands to the PHY through a command-slot interface. The specification is
`doc/interface.rst`.

```
 AXI s0..s7 --> vt_port (x P) --> vt_qos --> vt_txq (x S) --> vt_sched (x S) --> row/col command slots
                  |                 ^   ^       |   ^          |  (vt_tcheck, vt_bank, slot engine)
                  |      vt_actgov -+   |       |   |          +<-- vt_refm, vt_pwr (x S), vt_init
                  |                     |       +--> WDB --> vt_ecc encode --> write data
                  |                     +------------------- vt_ecc scrubber (x S)
 AXI R/B <--- vt_rdret <------- RDQ <-- vt_ecc decode <------------------------ read data
 APB --> bridge (pclk) ==CDC==> vt_init registers (clk) --> configuration to every unit
```

## Builds

| build | top | ports | subchannels | ranks | RQ / WQ per subchannel | reorder lines per port |
|---|---|---|---|---|---|---|
| large | `vt_dmc_large` | 8 | 2 | 2 | 64 / 32 | 64 |
| small | `vt_dmc_small` | 2 | 1 | 1 | 32 / 16 | 32 |

File lists are `rtl/vt_dmc_large.f` and `rtl/vt_dmc_small.f`. The C register
header is `sw/vt_dmc_regs.h`.

## Features

- AXI4 slave ports with 256-bit data, 40-bit address and 8-bit ID, 32 reads
  and 16 writes outstanding, INCR, WRAP and FIXED bursts of every size,
  narrow and unaligned transfers, per-ID order and line-granular read
  interleaving, DECERR above the configured capacity.
- Bank-group and XOR address hashing, write staging into 64-byte lines with
  strobe masks, read-modify-write for partial lines.
- Admission by weighted deficit round-robin with byte quanta, a
  strict-priority latency-class port within its byte rate, per-port byte and
  ACT token buckets, per-port queue caps and an admission reserve that keeps
  one entry per other port free.
- Per-subchannel read and write queues with a tail-only line CAM and a
  single predecessor pointer per entry (memory order is admission order on
  every line), row-hit tracking against the bank's next state, and age
  matrices.
- A three-stage FR-FCFS scheduler issuing one row and one column command per
  cycle on DRAM-clock phases, with write-drain watermarks, the drain and
  promotion rules of the specification, and a timing checker for every
  constraint at tCK resolution.
- Refresh in REFab or REFsb mode with postpone and pull-in, ALERT_n handling
  with 1, 2 or 4 RFMs per alert, a refresh debt held within the postpone
  limit for any alert spacing, power-down and self-refresh.
- An ACT governor that counts ACTs per port and bank in epochs, charges each
  ABO's recovery time to the ports that built the hot row, steps their ACT
  token rate down to a floor (and back up after quiet epochs), and measures
  the ACTs that reach each rank and bank between ALERT_n and the first RFM
  (`ABO_MAX_RANK`, `ABO_MAX_BANK`). ACT tokens are reserved from the
  scheduler's pick, so a port never issues an ACT without one.
- Timing-safe mode: a fixed-service slot schedule per subchannel from a
  software-loaded slot table, refresh and cadence RFMs in fixed windows,
  per-port admission cycles and queue shares, a per-port, per-bank ACT cap,
  and its own entry and exit sequence.
- Hsiao (72,64) SEC-DED over each burst, with an error log and interrupt,
  and a patrol scrubber per subchannel that writes corrected lines back.
- APB4 registers on their own clock, shadowed timing registers with a commit
  that makes its own quiescent point, and software-loaded init and ZQ tables.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads both builds and checks for latches, combinational loops, multiply driven nets and undriven nets that are read |
| `make test` | every unit and top-level cocotb test, on Verilator, with assertions on, random initial state and line coverage |
| `make coverage` | merges the line and branch coverage of `rtl/` and the functional cover points of the last `make test`, and fails below 90% or on a cover point of `doc/test_plan.rst` that no test hit |
| `make formal` | SymbiYosys on every task of every `dv/formal/*.sby` (`vt_refm`, `vt_qos`, `vt_txq`, `vt_rdret`), each limited to ten minutes of CPU, failing unless every property passed (`dv/formal/README.rst`) |
| `make mutants` | the planted-fault table, each fault against the test named in its row |
| `make safe-histogram` | the timing-safe use case with the mode on and off, printing the victim's largest bin difference for each build |
| `make synth` | ORFS synthesis at ASAP7 of the whole small build (`make synth-small`) and of the large build unit by unit (`make synth-large`), then OpenSTA at the slow and fast corners (not part of CI) |
| `make synth-large-top` | OpenSTA of the whole large build from the unit netlists of `make synth-large` and a synthesized glue netlist (not part of CI) |
| `make pnr` | place and route of every unit at reduced sizes through the OpenROAD flow, two at a time, and `make pnr-report` for the table of figures (not part of CI) |
| `make gls` | the small build's synthesized netlist: reset from X on Icarus with the ASAP7 cell models, and the smoke case on Verilator (not part of CI) |
| `make model` | the Murphi models of same-line memory order (needs Debian's `rumur`; not part of CI) |

The test command is `make lint elab test coverage formal mutants`. CI runs it
through `bash .ci/run`, which installs what it needs, builds the Python venv
from `dv/requirements.txt`, runs lint of both builds and the small build's
elaboration, then the large build's elaboration, the proofs, the mutants and
the tests side by side, then the coverage report, and prints the wall and CPU
time of the whole run as its last line.

Verification uses cocotb 2.1 with cocotbext-axi, cocotbext-apb and
cocotb-coverage on Verilator 5.052. The testbench (`dv/tb`) has a transaction
model of the controller, a DDR5 device model per subchannel that checks every
timing rule of the specification independently, keeps PRAC counters and the
refresh debt per rank (across changes of the refresh mode too), and counts the
ACTs between its ALERT_n and the first RFM, and a PHY model. Unit testbenches
cover the hardest units (`vt_txq`, `vt_sched`, `vt_tcheck`, `vt_port`,
`vt_rdret`, `vt_refm`, `vt_actgov`, `vt_qos`, the slot engine) and several
smaller ones. Bound checker modules in `dv/checkers` are compiled into every
simulation, including the concurrent forms of every property that `make
formal` proves. Each top-level case is its own pytest item on one simulation
build per configuration, and items start in the order of their measured
durations (`dv/tests/durations.txt`). Top-level builds make only the top's
ports visible to cocotb (`dv/common/vt_top.vlt`), so Verilator can optimize
across the design. Cases that fail on the current design are listed in
`dv/tests/known_failures.txt` and run as expected failures. Seeded cases take
their seeds from `dv/tests/cases/`.

The mutation table `dv/mutants/mutants.tsv` holds 30 deliberate one-line RTL
faults (test bugs, never switches in the product), drawn by
`dv/mutants/draw.sh` with `shuf` on a fixed random source, half in control
logic. Each row names the smallest pytest item shown to kill its fault.
`dv/mutants/run.py` applies each fault to a copy of the repository and runs
that test. Only a failing check or the testbench's cycle watchdog counts as a
kill, never a build error or a wall-clock time-out, and a row whose old text
no longer matches its line fails the run. Rows that follow a line that moved
keep their fault on the same expression.

## Synthesis and layout

`make synth` runs OpenROAD-flow-scripts at ASAP7 up to the synthesized
netlist and times it with OpenSTA at the slow corner (setup) and the fast
corner (hold), before placement. The large build does not fit next to the
simulations on a 24 GB machine in one run, so `make synth-large` synthesizes
each unit at the large build's parameters, and `make synth-large-top` times
the whole large build from those unit netlists and a synthesized netlist of
the glue. The whole build's figures are under Measured results. The flow, the
per-unit table and the small build's cells by unit are in
`doc/synthesis.rst`.

The whole design is far past the 40,000 cells that the stock flow takes in
one layout, so `make pnr` places and routes each unit on its own at reduced
sizes (about 30,000 cells or less), from one `config.mk` and one SDC
parameterized by unit, with every RAM over 4,096 bits kept as ASAP7
`fakeregfile_64x64` tiles. The units and their parameters:

| unit | parameters |
|---|---|
| `vt_ecc` | `NUM_SUBCH=2 NUM_RANKS=2 SUBCH_INDEX=0 WQ_DEPTH=32` |
| `vt_qos` | `NUM_PORTS=4 NUM_SUBCH=2 RQ_DEPTH=32 WQ_DEPTH=16` |
| `vt_txq` | `RQ_DEPTH=16 WQ_DEPTH=16 NUM_RANKS=1` |
| `vt_rdret` | `NUM_PORTS=2 NUM_SUBCH=1 ROB_DEPTH=32` |
| `vt_port` | `NUM_SUBCH=2 NUM_RANKS=2 PORT_INDEX=0` |
| `vt_actgov` | `NUM_PORTS=2 NUM_SUBCH=1 NUM_RANKS=1` |
| `vt_init` | the small build's (no parameter shrinks it, about 36,000 cells) |
| `vt_refm` | `NUM_RANKS=2` |
| `vt_pwr` | `NUM_RANKS=2` |
| `vt_sched` with `vt_bank`, without `vt_tcheck` | `NUM_PORTS=2 NUM_RANKS=1 RQ_DEPTH=8 WQ_DEPTH=8` |
| `vt_tcheck` | `NUM_RANKS=1` (84,000 cells, not run) |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hammering tenant (large): bandwidth of each of ports 1 to 7 while port 0 hammers, against port 0 sending row hits at the same request rate | at least 85% | 86.8% to 91.9% (table below) | `make test` (`top_abo::hammering_tenant`) |
| ACTs per rank / per bank between ALERT_n at the device and the first RFM (`ABO_MAX_RANK` / `ABO_MAX_BANK`), reset settings | at most 7 / 1 (bound below) | worst 3 / 1 on both builds, equal to the device model's count in every `top_abo` case | `make test` (`top_abo::max_with_one_rfm`, `max_with_two_rfms`, `max_with_four_rfms`) |
| timing-safe use case, largest difference of a latency bin's share (8-cycle bins) between attacker idle and hammering | at most 2 points | 0.00 points on both builds, every bin equal (400 reads per run); with the mode off 16.00 points (small) and 5.50 points (large) | `make safe-histogram` (`top_safe::use_case_histogram`, `top_safe::mode_off_histogram`) |
| row-hit read streams across bank groups, data-bus use per subchannel, one rank, refresh excluded | at least 90% | 97.6% on both builds (91.9% large, 91.6% small with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same with streams on both ranks (large) | at least 90% | 94.7% on both subchannels | `make test` (`top_perf::row_hit_streams_two_ranks`) |
| latency-class worst read under full mixed load, REFab | 120 cycles plus one recovery (474 small, 475 large) | 406 (small), 392 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refab`) |
| the same, REFsb | 120 cycles plus one recovery (474 small, 475 large) | 366 (small), 432 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refsb`) |
| starved port (quantum 64) against row-hit streams: AR to RD, last W to B, B to WR, in cycles | at most 897, 65, 1344 (large), 849, 17, 1344 (small) | 2286, 27, 1048 (large), 601, 8, 1057 (small) | `make test` (`top_qos::starvation_bound_at_minimum_weight`) |
| partial-write stream against the same lines sent as a full-line read and a full-line write | at least 95% | 99.6% (small), 110.5% (large) | `make test` (`top_review::dr16_partial_write_stream`) |
| refresh debt across self-refresh, counted by the device model outside self-refresh | never above `REF_CFG.POSTPONE` | within the limit on every rank of both builds | `make test` (`top_power::no_refresh_debt_lost_across_self_refresh`) |
| timing commit with every rank in self-refresh | the commit bound (161 cycles) | 82 (large), 81 (small) | `make test` (`top_power::timing_commit_in_self_refresh`) |
| timing violations seen by the device model | zero | zero in every passing test | `make test` |
| controller clock, small build, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | +273.9 ps, on the design before this release's features | `make synth-small` |
| controller clock, large build by unit | 400 MHz (2.5 ns) | every unit met: worst `vt_qos` +31.0 ps, `vt_refm` +45.3 ps, `vt_init` +120.2 ps, `vt_sched` +196.2 ps, `vt_txq` +305.0 ps | `make synth-large` |
| controller clock, whole large build from the unit netlists | 400 MHz (2.5 ns) | setup +190.6 ps (from `phy0_alert_n` through `vt_refm` into `vt_sched`); hold -2.3 ps before clock tree synthesis on flop-to-RAM paths between units | `make synth-large-top` |
| `bash .ci/run` on 8 cores: lint, elab and test, and the whole run | about 10 minutes, at most 30 minutes and 150 CPU minutes | 19.0 minutes wall and 109.8 CPU minutes for the whole run (433 passed, 5 expected failures, 29 of 30 planted faults killed and 1 waived) | `bash .ci/run` |
| `bash .ci/run` on 2 cores (`taskset -c 6,7` on the shared 8-core machine, load 8 to 31) | within CI's 120 minutes | 82.4 minutes wall and 95.2 CPU minutes, before the timing checker bench got faster | `bash .ci/run` |
| planted faults killed | 30, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Murphi line-protocol model | no error, under 5 minutes | 3,639,815 states, 49 s, no error | `make model` |
| Murphi queue-pipeline model | no error, under 5 minutes | 296,454 states, 84 s, no error | `make model` |

## Hammering tenant

In `top_abo::hammering_tenant` port 0 keeps one read of each of two rows of
one bank in flight, so every read is an ACT, against a device model with
alert threshold 32 and 2 RFMs per alert. Ports 1 to 7 read random lines with
a quantum and a number of reads in flight that follow their weight.
Bandwidth is bytes of completed reads per cycle over 14,000 cycles, measured
once the throttle holds port 0 at its floor (`THROTTLE` at reset, floor
0x0480). In the baseline port 0 sends row hits at the request rate it got
while hammering. Four alerts were raised in the measured 14,000 cycles.

| port | weight (bytes) | baseline (B/cycle) | hammering (B/cycle) | share |
|---|---|---|---|---|
| 0 | 256 | 1.28 | 1.28 | 100.0% |
| 1 | 128 | 3.69 | 3.33 | 90.1% |
| 2 | 256 | 7.12 | 6.18 | 86.8% |
| 3 | 384 | 10.27 | 9.09 | 88.5% |
| 4 | 512 | 13.13 | 11.93 | 90.8% |
| 5 | 128 | 3.72 | 3.28 | 88.2% |
| 6 | 256 | 6.95 | 6.22 | 89.5% |
| 7 | 512 | 12.98 | 11.92 | 91.9% |

## The Max bound

The controller decides Max in the condition N + Max < T. After the device
drives ALERT_n in cycle d, the controller sees it in cycle a = d + ALERT_LAT,
ACTs already past the pick can still be driven up to cycle a + 4, and none is
driven from a + 5 until the RFMs complete. So every ACT that reaches a rank
before its first RFM is driven in a span of ALERT_LAT + 5 cycles, which is
W = 8 (ALERT_LAT + 5) tCK. ACTs to one rank are at least tRRD_S apart and at
most four fit in any tFAW, and ACTs to one bank are at least tRC apart, so

- per rank: Max <= min(ceil(W / tRRD_S), 4 ceil(W / tFAW)),
- per bank: Max <= ceil(W / tRC).

With the test settings at reset (ALERT_LAT 2 cycles, W = 56 tCK, tRRD_S 8,
tFAW 32 and tRC 167 tCK) that is min(7, 8) = 7 ACTs per rank and 1 per bank.

## Known issues

- In the large build a read of a port at the smallest quantum, sent while
  the other ports keep both queues full of row hits, waited 2286 cycles from
  its AR to its RD against the specified 897. Other ports' aged row hits
  keep the bank's column path busy, so the aged miss finds no cycle for its
  precharge. The small build and every write meet their bounds.
- A write drain started at `WATERMARK.HIGH` issues one WR more than
  `HIGH - LOW` and leaves `LOW - 1` writes queued (9 against 8 in the small
  build and 17 against 16 in the large build at reset, the same with other
  watermarks), because the pick under way when the count reaches `LOW` can
  still take a write. The issue bound counts at most `HIGH - LOW` writes per
  drain. The four `top_queue::drain_bursts_*` cases fail on this.
- The latency-class figures meet their bounds with little margin (432
  against 475 in the large build in REFsb mode). Under steady traffic a
  rank's refresh debt now sits one refresh below the critical level, so an
  alert recovery that sees the debt rise has to fit a refresh of its own.
  In other runs of the large build a latency-class read's row was closed by
  another entry's precharge right after a same-line predecessor's RD, before
  the read's own RD, which the bank reservation does not prevent (511 cycles
  in REFab mode).
- Postponed refreshes are no longer requested while the rank has queued
  entries, so every refresh under traffic is an urgent one that closes the
  rank, which the row-hit stream figure (97.6%) pays for.
- The specification says every rank's refresh timer restarts when
  `CTRL.REFSB_MODE` changes, but `vt_refm` keeps it running. A change of the
  mode with more than `REF_CFG.POSTPONE / 4` REFab owed restates the debt
  above `POSTPONE`. `make formal` finds the latter at `POSTPONE` 1.
- The whole large build meets setup at 400 MHz from its unit netlists, but
  fails hold by 2.3 ps at the fast corner on 2,036 endpoints before clock
  tree synthesis, where a flop in one unit drives a RAM tile's data input in
  another (`vt_qos` into the write data buffer, `vt_ecc` into the read data
  queues). No placement, clock tree or routing (`make pnr`) exists yet, and
  the small build's whole synthesis is from the design before this release's
  features. The whole large build cannot be synthesized in one run on this
  machine; its timing comes from separately mapped unit netlists, and port
  0's netlist stands for all eight ports.
- `vt_refm` meets setup by 45.3 ps and `vt_qos` by 31.0 ps in their unit
  runs, and abc's area mapping moved `vt_refm` by about 40 ps between small
  edits. `vt_actgov` meets hold by only 1.4 ps, before clock tree synthesis.
- The scrubber is admitted only in cycles in which no port is eligible, so
  ports that keep admission busy in every cycle hold scrub requests back
  without bound, as the specification states. No test measures how long a
  scrub waits under such load.
- The hammering target is met with a small margin (86.8% for port 2), and
  port 0 is held as much by its own read latency as by the floor.
- No line or branch coverage is measured and there is no `coverage`
  target. `make formal` fails: of the one-expression properties of `vt_refm`
  and `vt_qos` some are proved, several are undecided within their time
  limit, the write-queue admission property of `vt_qos` has a
  counterexample in bounded model checking, and so has the refresh debt
  bound of `vt_refm` at `POSTPONE` 1 (`dv/formal/README.rst`).
- The bound checker of admission (`vt_qos_chk`) takes the build's number of
  subchannels at its default of two, so in the small build its latency-class
  budget is 64 bytes looser than the specification gives. Its wait counters
  are 16 bits wide, so a wait of over 65,535 cycles would wrap and hide a
  violation of a long latency-class bound.
- With Verilator 5.052, `$past` of a signal declared inside a generate block
  reads the first block's copy, so a checker must keep such a previous value
  in its own register.
- The elaboration check does not find an undriven internal signal, because
  `read_slang` ties it to x before `check` runs.
- The Murphi queue-pipeline model does not model the scheduler's write count
  being a cycle late for a new write or a chain change. It has not been run
  since.
- The 2-core CI time was measured once, on a shared machine under load, as
  an upper bound. The longest items are the large build's timing-safe cases.
