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
| `make elab` | Yosys reads both builds and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit and top-level cocotb test, on Verilator, with assertions on and random initial state |
| `make mutants` | the planted-fault table, each fault against the test named in its row |
| `make cover` | merges the functional coverage of the last `make test` run and lists the holes |
| `make safe-histogram` | the timing-safe use case with the mode on and off, printing the victim's largest bin difference for each build |
| `make synth` | ORFS synthesis at ASAP7 of the whole small build (`make synth-small`) and of the large build unit by unit (`make synth-large`), then OpenSTA at the slow and fast corners (not part of CI) |
| `make model` | the Murphi models of same-line memory order (needs Debian's `rumur`; not part of CI) |
| `make formal` | SymbiYosys proofs of the one-expression checker properties of `vt_refm` and `vt_qos` (not part of CI, results in `dv/formal/README.rst`) |

The test command is `make lint elab mutants test`. CI runs it through
`bash .ci/run`, which installs what it needs, builds the Python venv from
`dv/requirements.txt`, runs lint of both builds and the small build's
elaboration, then the large build's elaboration, the mutants and the tests
side by side, and prints the wall and CPU time of the whole run as its last
line.

Verification uses cocotb 2.1 with cocotbext-axi and cocotbext-apb on
Verilator 5.052. The testbench (`dv/tb`) has a transaction model of the
controller, a DDR5 device model per subchannel that checks every timing rule
of the specification independently, keeps PRAC counters and the refresh debt
per rank, and counts the ACTs between its ALERT_n and the first RFM, and a
PHY model. Unit testbenches cover the hardest units (`vt_txq`, `vt_sched`,
`vt_tcheck`, `vt_port`, `vt_rdret`, `vt_refm`, `vt_actgov`, the slot engine)
and several smaller ones. Bound checker modules in `dv/checkers` are
compiled into every simulation. The test plan's functional cover points
(`doc/test_plan.rst`) are sampled with cocotb-coverage in every top-level
run. Each top-level case is its own pytest item on one simulation build per
configuration, and the longest items start first. Top-level builds make only
the top's ports visible to cocotb (`dv/common/vt_top.vlt`), so Verilator can
optimize across the design. A test that needs an internal signal names it
there. Cases that fail on the
current design are listed in `dv/tests/known_failures.txt` and run as
expected failures.

The mutation table `dv/mutants/mutants.tsv` holds 30 deliberate one-line RTL
faults (test bugs, never switches in the product), drawn by
`dv/mutants/draw.sh` with `shuf` on a fixed random source, half in control
logic. Each row names the smallest pytest item shown to kill its fault.
`dv/mutants/run.py` applies each fault to a copy of the repository and runs
that test. A build error or a wall-clock time-out is never counted as a kill.
Rows m14 and m15 were moved onto the same kind of expression in the
restructured admission arbiter when its old lines went away.

## Synthesis

`make synth` runs OpenROAD-flow-scripts at ASAP7 (config `syn/asap7/config.mk`,
constraints `syn/asap7/constraint.sdc`) up to the synthesized netlist, then
OpenSTA with the slow corner for setup and the fast corner for hold, before
placement and with ideal clocks. The netlist step stops on any driver
conflict in the flow log.

By default each design is elaborated flat with Yosys `read_slang` first and
handed to the flow as one netlist. With `SYNTH_SOURCES=direct` the flow reads
the build's file list itself, and its slang front end keeps the hierarchy
until synthesis flattens it. That route needs every modport to list as
outputs only what its module drives, because the front end gives a listed
output that the module leaves undriven an X driver of its own, and the
flow's `opt_clean` then resolves the conflict in favour of the constant.
`vt_sched_maint` (which drives only `lat_wait`) and `vt_sched_slot` (only
`slot_err`) take their own views of `vt_maint_if`, `vt_tcheck_if` and
`vt_safe_if`, and a hierarchical read of either build reports no conflicting
driver. Both routes give the same unit results within the noise of
technology mapping:

| unit (large parameters) | cells, flat / direct | area (um^2), flat / direct | setup WNS (ps), flat / direct |
|---|---|---|---|
| `vt_port` | 23,676 / 24,063 | 3,401.4 / 3,404.8 | +395.2 / +414.5 |
| `vt_init` | 35,639 / 35,617 | 4,911.6 / 4,885.2 | +126.4 / +174.7 |
| `vt_ecc_log` | 2,614 / 2,621 | 431.4 / 431.3 | +1,185.4 / +1,188.8 |

Flat stays the default because the small build has not been compared on
both routes. Its direct synthesis was stopped by the out-of-memory killer in
technology mapping (`yosys-abc` at 5.0 GB) while other jobs shared the
machine.

`make synth-small-units` synthesizes the small build hierarchically through
the direct route (`SYNTH_HIERARCHICAL=1`, ASAP7's minimum keep size of 1,000
NAND2 equivalents) and adds up the kept modules by unit instance. The flow
dissolves smaller modules into their parents, so the own logic of
`vt_subch`, `vt_pwr` and `vt_safe_ctrl` counts as top glue. Nothing is
optimized across a kept module's ports, so these 344,927 cells cannot be
compared directly with the earlier flat count of 238,667, which was taken on
the design before this release's features.

| unit instance (small build) | cells | area (um^2) |
|---|---|---|
| `vt_sched` | 163,248 | 17,118.0 |
| `vt_txq` | 40,134 | 8,889.5 |
| `vt_init` | 35,770 | 4,639.9 |
| `vt_actgov` | 25,311 | 3,398.1 |
| `vt_rdret` | 21,328 | 9,124.0 |
| `vt_port` (port 0) | 18,893 | 2,609.2 |
| `vt_port` (port 1) | 18,718 | 2,598.3 |
| `vt_ecc` | 8,255 | 1,476.8 |
| `vt_qos` | 6,748 | 888.2 |
| `vt_refm` | 3,176 | 357.0 |
| `vt_ecc_log` | 1,272 | 212.3 |
| top glue (`vt_dmc`, own logic of `vt_subch`, `vt_pwr`, `vt_safe_ctrl`) | 2,074 | 292.0 |
| total | 344,927 | 51,603.3 |

The subchannel (`vt_sched`, `vt_txq`, `vt_ecc`, `vt_refm`) holds 214,813 of
these cells, and the scheduler alone 47%.

The large build does not fit next to the simulations on a 24 GB machine, so
`make synth-large` synthesizes one unit at a time at the large build's
parameters from the same config and SDC. A whole `vt_subch` ran abc out of
memory (10 GB after 57 minutes), so the subchannel is synthesized as its
units (`vt_sched`, `vt_txq`, `vt_refm`, `vt_ecc`, `vt_pwr`), and `make
synth-large-subch` remains for a machine with more room. Every unit port gets
the SDC's input and output budget (40% of the period outside), so a path
that crosses units is timed in two halves. `vt_init`, `vt_actgov` and
`vt_ecc_log` make up the top glue. Results for one instance of each unit, at
the slow corner:

| unit | instances | cells | RAM macros | area (um^2) | setup WNS (ps) | worst path |
|---|---|---|---|---|---|---|
| `vt_sched` | 2 | 323,200 | 0 | 34,150.7 | -430.9 | `q.wq_waits_on_read` from the queues to the write-drain state, 53 cells, and the configuration to the maintenance pick register, 51 cells |
| `vt_txq` | 2 | 103,909 | 17 | 16,777.9 | -1,595.8 | `cfg` through the unit to `admit.wq_release_port`, 32 cells |
| `vt_refm` | 2 | 3,291 | 0 | 379.8 | -249.6 | `cfg` through the unit to `maint.ref_close`, 23 cells |
| `vt_ecc` | 2 | 7,300 | 0 | 1,388.8 | +376.1 | `cfg` to `scrub_valid` |
| `vt_pwr` | 2 | 760 | 0 | 85.1 | +142.0 | `cfg` to `maint.pwr_req` |
| `vt_qos` | 1 | 45,003 | 0 | 5,144.9 | +21.0 | port 5's `wr_valid` to port 7's `rd_ready`, 12 cells |
| `vt_rdret` | 1 | 181,880 | 162 | 61,571.9 | +476.1 | read data queue `out_tag` to `mrr.tag`, 3 cells |
| `vt_port` | 8 | 23,676 | 0 | 3,401.4 | +395.2 | `cfg` to `s_axi_arready` |
| `vt_init` | 1 | 35,639 | 0 | 4,911.6 | +126.4 | `maint.row_issued` to `maint.tbl_req`, 10 cells |
| `vt_actgov` | 1 | 108,920 | 8 | 15,736.5 | +475.7 | `act.act_port` to the ACT-cap counters of `vt_actgov_cap`, 25 cells |
| `vt_ecc_log` | 1 | 2,614 | 0 | 431.4 | +1,185.4 | `clear` to `ue_addr` |

Every failing path of `vt_sched`, `vt_txq` and `vt_refm` starts at a unit
input. Paths from register to register meet timing inside each of them
(+465.9 ps in `vt_sched`, +786.5 ps in `vt_txq`, timed with OpenSTA on the
same netlists). A path from an input to an output gets only 20% of the
period under the budgets, so `cfg`, which comes from registers and changes
only at a timing commit, sets most of these figures. Whether they fail in
the whole design depends on where each input starts in the neighbouring
unit, which only a synthesis of the whole large build can show.

`vt_qos` now keeps its own copy of the queues' free counts and registered
copies of the configuration it reads, and works out the ACT-token hold for
every possible count of the cycle's ACTs in advance, so its grants leave as
the ports' ready within the cycle (it was at -868.5 ps before). The reorder
buffer of `vt_rdret` keeps its lowest free slot in a register and links each
slot to its predecessor instead of writing a successor pointer (it was at
-828.8 ps, 146,974 cells). `vt_actgov` has grown sevenfold since its
previous run, because `vt_actgov_cap` holds an ACT counter for every port and
bank (13,562 of its cells are flip-flops). Hold at the fast corner is met in
every finished unit. The tightest is `vt_actgov` at +1.4 ps, from the ACT
counter read stage into the counter RAM tiles. The RAM arrays of the plan
are all behind `vt_ram_1r1w`, which maps an array over 4,096 bits to
`fakeregfile_64x64` tiles: the write data buffer, the reorder buffers and
their descriptors, the read data queues and the ACT counters.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hammering tenant (large): bandwidth of each of ports 1 to 7 while port 0 hammers, against port 0 sending row hits at the same request rate | at least 85% | 88.7% to 91.1% (table below) | `make test` (`top_abo::hammering_tenant`) |
| ACTs per rank / per bank between ALERT_n at the device and the first RFM (`ABO_MAX_RANK` / `ABO_MAX_BANK`), reset settings | at most 7 / 1 (bound below) | worst 3 / 1 on both builds, equal to the device model's count in every `top_abo` case | `make test` (`top_abo::max_with_one_rfm`, `max_with_two_rfms`, `max_with_four_rfms`) |
| timing-safe use case, largest difference of a latency bin's share (8-cycle bins) between attacker idle and hammering | at most 2 points | 0.00 points on both builds, every bin equal (400 reads per run); with the mode off 18.75 points (small) and 6.00 points (large) | `make safe-histogram` (`top_safe::use_case_histogram`, `top_safe::mode_off_histogram`) |
| row-hit read streams across bank groups, data-bus use per subchannel, one rank, refresh excluded | at least 90% | 99.6% on both builds (92.9% with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same with streams on both ranks (large) | at least 90% | 96.5% on both subchannels | `make test` (`top_perf::row_hit_streams_two_ranks`) |
| latency-class worst read under full mixed load, REFab | 120 cycles plus one recovery (474 small, 475 large) | 700 (small), 1153 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refab`) |
| the same, REFsb | 120 cycles plus one recovery (474 small, 475 large) | 358 (small), 451 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refsb`) |
| starved port (quantum 64) against row-hit streams: AR to RD, last W to B, B to WR, in cycles | at most 897, 65, 1344 (large), 849, 17, 1344 (small) | 2497, 24, 1063 (large), 740, 8, 1051 (small) | `make test` (`top_qos::starvation_bound_at_minimum_weight`) |
| partial-write stream against the same lines sent as a full-line read and a full-line write | at least 95% | 102% (small), 97% (large) | `make test` (`top_review::dr16_partial_write_stream`) |
| refresh debt across self-refresh, counted by the device model outside self-refresh | never above `REF_CFG.POSTPONE` | within the limit on every rank of both builds | `make test` (`top_power::no_refresh_debt_lost_across_self_refresh`) |
| timing commit with every rank in self-refresh | the commit bound (161 cycles) | 81 (large), 80 (small) | `make test` (`top_power::timing_commit_in_self_refresh`) |
| timing violations seen by the device model | zero | zero in every passing test | `make test` |
| controller clock, small build, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | +273.9 ps, on the design before this release's features | `make synth-small` |
| controller clock, large build by unit | 400 MHz (2.5 ns) | `vt_txq` -1,595.8 ps, `vt_sched` -430.9 ps and `vt_refm` -249.6 ps on paths from their inputs (register to register met); `vt_qos` +21.0 ps, `vt_rdret` +476.1 ps, `vt_ecc`, `vt_pwr`, the top glue and the ports met | `make synth-large` |
| `bash .ci/run` on 8 cores: lint, elab and test, and the whole run | about 10 minutes, at most 30 minutes and 150 CPU minutes | 18.8 minutes wall and 108.8 CPU minutes for the whole run | `bash .ci/run` |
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
| 0 | 256 | 1.35 | 1.35 | 100.0% |
| 1 | 128 | 3.53 | 3.20 | 90.7% |
| 2 | 256 | 6.69 | 6.09 | 91.1% |
| 3 | 384 | 10.09 | 9.10 | 90.1% |
| 4 | 512 | 12.95 | 11.80 | 91.1% |
| 5 | 128 | 3.57 | 3.23 | 90.5% |
| 6 | 256 | 6.81 | 6.08 | 89.3% |
| 7 | 512 | 13.00 | 11.53 | 88.7% |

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

- The latency-class target is missed under full mixed load in REFab mode
  (700 cycles in the small build and 1153 in the large, against 474 and
  475). After an urgent REFab closes a rank, the postponed due REFab follow
  one after another while the rank stays closed, and in the large build a
  latency-class read's row can be opened and closed again with no column
  command. REFsb mode meets the target.
- In the large build a read of a port at the smallest quantum, sent while
  the other ports keep both queues full of row hits, waited 2497 cycles from
  its AR to its RD against the specified 897. Other ports' aged row hits
  keep the bank's column path busy, so the aged miss finds no cycle for its
  precharge. The small build and every write meet their bounds.
- In the large build `top_review::latency_read_without_act_token` does not
  finish within its watchdog since ACT tokens are reserved from the pick: a
  latency-class port with almost no ACT tokens, reads queued behind another
  port's writes of the same lines, and that other port's row misses to the
  same bank. The small build finishes the case in under 4,000 cycles.
- The 400 MHz clock is not shown for the whole design. In unit synthesis of
  the large build `vt_txq` (-1,595.8 ps), `vt_sched` (-430.9 ps) and
  `vt_refm` (-249.6 ps) miss setup on paths that start at their inputs. The
  worst are `cfg` through `vt_txq` to the write-queue release port (32
  cells), `q.wq_waits_on_read` into the scheduler's write-drain state (53
  cells, a count over every write-queue entry), and `cfg` through `vt_refm`
  to its close requests (23 cells). Register-to-register paths meet timing in
  all three. None of these paths has been pipelined, a whole `vt_subch` ran
  abc out of memory, and no placement or routing (`make pnr`) exists yet.
- Unit synthesis times each unit port against a fixed 40% budget, so a path
  that crosses units, such as the ACT-token hold from the reservation sum of
  `vt_qos` into the scheduler's stage 1, is timed only in two halves.
- `vt_actgov` meets hold at the fast corner by only 1.4 ps, from the ACT
  counter read stage into the counter RAM tiles, before clock tree
  synthesis.
- The scrubber is admitted only in cycles in which no port is eligible, so
  ports that keep admission busy in every cycle hold scrub requests back
  without bound, as the specification states. No test measures how long a
  scrub waits under such load.
- The hammering target is met with a small margin, and port 0 is held as
  much by its own read latency as by the floor.
- No line or branch coverage is measured and there is no `coverage`
  target. `make formal` fails: of the one-expression properties of `vt_refm`
  and `vt_qos` some are proved, several are undecided within their time
  limit, and the write-queue admission property of `vt_qos` has a
  counterexample in bounded model checking (`dv/formal/README.rst`).
- The bound checker of admission (`vt_qos_chk`) takes the build's number of
  subchannels at its default of two, so in the small build its latency-class
  budget is 64 bytes looser than the specification gives. Its wait counters
  are 16 bits wide, so a wait of over 65,535 cycles would wrap and hide a
  violation of a long latency-class bound.
- The elaboration check does not find an undriven internal signal, because
  `read_slang` ties it to x before `check` runs.
- `bash .ci/run` has been timed on 8 cores only. Its CPU time (below) puts
  it at about an hour on a 2-core machine, inside CI's limit but over the
  half-hour aim. The longest items are the large build's timing-safe
  histogram cases (up to 14 minutes each) and the two-rank timing checker
  unit bench (about 7 minutes, most of it per-cycle Python).
