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
  one entry per other port free. Every QoS field may be rewritten under
  traffic, and the specification gives what each write does to deficits,
  buckets, caps and queued latency-class reads, and from which cycle.
- Per-subchannel read and write queues with a tail-only line CAM and a
  single predecessor pointer per entry (memory order is admission order on
  every line), row-hit tracking against the bank's next state, and age
  matrices.
- A three-stage FR-FCFS scheduler issuing one row and one column command per
  cycle on DRAM-clock phases, with write-drain watermarks that count only
  the writes a drain can issue, the drain and
  promotion rules of the specification, bank ownership by the oldest aged
  read, drains that close rows held only by reads they cannot serve while an
  aged read waits, one latency-class reservation per bank that follows its
  holder's same-line chain, bank turns between ports behind `ROW_TURN` (off
  at reset), and a timing checker for every constraint at tCK resolution.
- Refresh in REFab or REFsb mode with postpone and pull-in, ALERT_n handling
  with 1, 2 or 4 RFMs per alert, a refresh debt held within the postpone
  limit for any alert spacing and across a change of the refresh mode (the
  owed refreshes of the old kind go first), the first RFM of every rank
  within the ALERT_n window also when an alert meets a timing-safe RFM
  window, power-down and self-refresh. A refresh below the urgent level
  waits once for the latency-class reservations it found when it was first
  wanted, and REFsb takes a free bank index of its set first. Under traffic a refresh is forced at
  a level that leaves one ABO recovery's worth of headroom below critical,
  and in REFsb mode a soft REFsb goes earlier, closes only its bank index
  and waits while a latency-class read of the rank is queued. In timing-safe
  mode a critical rank's REFab inside a recovery goes without waiting for
  the next REF window.
- An ACT governor that counts ACTs per port and bank in epochs, charges each
  ABO's recovery time to the ports that built the hot row, steps their ACT
  token rate down to a floor (and back up after quiet epochs), and measures
  the ACTs that reach each rank and bank between ALERT_n and the first RFM
  (`ABO_MAX_RANK`, `ABO_MAX_BANK`). ACT tokens are reserved from the
  scheduler's pick, so a port never issues an ACT without one. A miss
  that another port's entry waits on may take its ACT on that port's
  token, so an empty bucket holds only its own port's misses.
- Timing-safe mode: a fixed-service slot schedule per subchannel from a
  software-loaded slot table, refresh and cadence RFMs in fixed windows,
  per-port admission cycles and queue shares, a per-port, per-bank ACT cap,
  and its own entry and exit sequence (entry closes every open row before
  the first slot, and exit hands the requests that no slot serves to normal
  scheduling).
- Hsiao (72,64) SEC-DED over each burst, with an error log and interrupt,
  and a patrol scrubber per subchannel that writes corrected lines back. A
  scrub that has waited `SCRUB_INTERVAL` cycles goes ahead of the ports, so
  a pass ends under any load, and ports holding write-queue entries leave a
  waiting scrub its room from half that interval on.
- APB4 registers on their own clock, shadowed timing registers with a commit
  that makes its own quiescent point, and software-loaded init and ZQ tables
  (a ZQ run wakes the resting ranks of its mask).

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
| `make gls` | the small build's synthesized netlist on Icarus with the ASAP7 cell models: reset from X, and the smoke case on two seeds of random start values; `GLS_SIM=verilator` runs the smoke case on Verilator instead (not part of CI) |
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
`dv/tests/known_failures.txt` with a pattern of their listed miss, and run
as expected failures only while they fail on that miss. Any other failure of
a listed case fails the run. Seeded cases take
their seeds from `dv/tests/cases/`.

The mutation table `dv/mutants/mutants.tsv` holds 32 deliberate one-line RTL
faults (test bugs, never switches in the product): 30 drawn by
`dv/mutants/draw.sh` with `shuf` on a fixed random source, half in control
logic, and two written for the bank-turn and reservation rules. Each row names the smallest pytest item shown to kill its fault.
`dv/mutants/run.py` applies each fault to a copy of the repository and runs
that test. Only a failing check or the testbench's cycle watchdog counts as a
kill, never a build error or a wall-clock time-out, and a row whose old text
no longer matches its line fails the run. Rows that follow a line that moved
keep their fault on the same expression. Each test's unmutated run goes
first, and its mutants build through ccache, so a mutant recompiles only the
C++ that its one-line change touches.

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

The constraints (`syn/asap7/constraint.sdc`) keep 50 ps of setup uncertainty,
for the jitter of the 400 MHz clock source and for the skew and on-chip
variation that the ideal clocks of synthesis and the two library corners do
not model, and 20 ps of hold uncertainty, for the skew between the clock
trees of units laid out on their own. The paths between `clk` and `pclk` are
bounded to one period of the capturing clock with clock latency ignored, and
are not checked for hold, because the APB bridge captures its payload one
cycle after the synchronized request rises and holds it around that edge.
Every synthesis and layout figure under Measured results was taken with
these constraints, except the whole large build's timing, which is of
earlier RTL without uncertainty and with the crossings cut.

The whole design is far past the 40,000 cells that the stock flow takes in
one layout, so `make pnr` places and routes each unit on its own at reduced
sizes (about 30,000 cells or less, the scheduler with its timing checker
about 43,000), from one `config.mk` and one SDC parameterized by unit, with every RAM over 4,096 bits kept as ASAP7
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
| `vt_sched` with `vt_bank` and `vt_tcheck` | `NUM_PORTS=2 NUM_RANKS=1 RQ_DEPTH=8 WQ_DEPTH=8 TCHECK_KEPT_BANKS=4` (timing counters for 4 of the 32 banks, 43,003 cells after synthesis) |
| `vt_tcheck` | `NUM_RANKS=1 KEPT_BANKS=8` (counters for 8 of the 32 banks of a rank, 25,910 cells after synthesis) |

## Measured results

Simulation figures come from runs of the cases named (`make test`). The
latency-class figures were taken on the chained reservation and the
refresh hold before they were merged with bank turns, which are off at
reset, and the deep-attacker figures with turns off on the release
scheduler. The 2-deep hammering-tenant, starvation, row-hit and
partial-write figures are from earlier RTL, and those cases pass on the
current RTL (final `bash .ci/run`) without their figures being taken again.
The CI, coverage and mutant figures come from the `bash .ci/run` named in
their rows.

| figure | target | measured | make target |
|---|---|---|---|
| hammering tenant (large): bandwidth of each of ports 1 to 7 while port 0 hammers, against port 0 sending row hits at the same request rate | at least 85% | lowest 86.8% (port 2), and 89.0%, 87.7% and 89.7% on the three seeds of `dv/tests/cases/hammer_seeds.txt`. With port 0 keeping 32 reads in flight 77.3% (port 4), and 68.1%, 73.4%, 62.9%, 75.3%, 78.9%, 83.6% and 71.8% on the seven seeds of `dv/tests/cases/hammer_deep_seeds.txt` (final `bash .ci/run`), with `ROW_TURN` at its reset value 0 (bank turns off), a miss (known issues); every end check of these cases passes | `make test` (`top_abo::hammering_tenant`, `hammering_tenant_seed_<n>`, `hammering_tenant_deep_attacker`, `hammering_tenant_deep_attacker_seed_<n>`) |
| ACTs per rank / per bank between ALERT_n at the device and the first RFM (`ABO_MAX_RANK` / `ABO_MAX_BANK`), reset settings | at most 7 / 1 (bound below) | worst 3 / 1 on both builds, equal to the device model's count in every case | `make test` (`top_abo::max_with_one_rfm`, `max_with_two_rfms`, `max_with_four_rfms`) |
| timing-safe use case, largest difference of a latency bin's share (8-cycle bins) between attacker idle and hammering | at most 2 points | 0.00 points on both builds (400 reads per run); with the mode off 14.25 points (small) and 6.00 points (large) | `make test`, `make safe-histogram` (`top_safe::use_case_histogram`, `top_safe::mode_off_histogram`) |
| row-hit read streams across bank groups, data-bus use per subchannel, one rank, refresh excluded | at least 90% | 97.6% on both builds | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same with streams on both ranks (large) | at least 90% | 94.7% on both subchannels | `make test` (`top_perf::row_hit_streams_two_ranks`) |
| latency-class worst read under full mixed load, REFab, worst over the base case and every seed of `dv/tests/cases/latency_seeds.txt`, `latency_seeds_drawn.txt` and, on the large build, `latency_seeds_large.txt`, with 5 to 9 hammer alerts in each measured window | 120 cycles plus one recovery (474 small, 475 large) | 437 (small, 9 runs), 441 (large, 13 runs), on the reservation and refresh-hold RTL before the merge with bank turns; every one of these cases passes in the final `bash .ci/run` of this release, the large build's base case again since drains count only the writes they can issue (485 before, a miss); the figures of this run were not recorded | `make test` (`top_latency::worst_read_under_mixed_load_refab`, `_seed_<n>`, `_drawn_seed_<n>`, `_large_seed_<n>`) |
| the same, REFsb | 474 small, 475 large | 401 (small, 9 runs), 463 (large, 13 runs), as above; the large build's seed 4 takes 424 (493 before the chained reservation) and its seed 6 raises 7 hammer alerts in the window | `make test` (`top_latency::worst_read_under_mixed_load_refsb`, `_seed_<n>`, `_drawn_seed_<n>`, `_large_seed_<n>`) |
| latency-class worst read with the latency-class port reading one bank index, and across a change of `CTRL.REFSB_MODE` | 474 small, 475 large, debt never above `REF_CFG.POSTPONE` | one bank index: REFsb 418 (small), 381 (large); REFab 402 (small), and the large build passes on this release's RTL; mode change 353 (small), 381 (large), and 413 (small) on the reservation mends; with the change written inside recoveries 406 (large, `top_latency_refmode`) and 353 to 430 on its five seeds (`top_latency_refmode_seeds`), 572 and 489 to 542 before the owed refreshes took the latency-class hold; debt within the limit in each | `make test` (`top_latency_refresh::*`, `top_latency_refmode::*`, `top_latency_refmode_seeds::*`) |
| starved port (quantum 64) against row-hit streams: AR to RD, last W to B, B to WR, in cycles | at most 897, 65, 1344 (large), 849, 17, 1344 (small) | 637, 29, 493 (large); 575, 7, 1055 (small) | `make test` (`top_qos::starvation_bound_at_minimum_weight`) |
| shares of admitted bytes with every port backlogged and both queues full | each port within 2 points of its quantum's share | a miss on both builds (known issues). Every port sending four-line row-hit bursts, half of them writes, with 48 outstanding: worst 1.7 points at quanta 384, 128, 256, 128, 384, 256, 128, 256 (large, port 4), and 32.3% and 67.7% against 28.6% and 71.4% at quanta 128 and 320 (small, 3.7 points). With every port sending one- to four-line reads and writes instead (half of each, both queues full, runs outside the suite over six seeds), the large build was 2.1 to 5.7 points off at random multiples of 64 as quanta, and the small build 6.0 to 10.5 points off at 128 and 320 | `make test` (`top_qos_full::shares_under_full_queues`) |
| write drain from `WATERMARK.HIGH` | exactly `HIGH - LOW` WRs | 16 WRs and 8 left (large), 8 and 4 (small) at reset watermarks | `make test` (`top_queue::drain_bursts_*`) |
| patrol scrub under full port load: wait of a line, bound of "Patrol scrub" in the specification | 1,350 cycles at `SCRUB_INTERVAL` 2 | worst 1,061 cycles (small, row-hit streams, port shares 1.5 points further from the weights than with the scrubber off, limit 2), every line of a whole pass within the bound on both builds | `make test` (`top_scrub::*`) |
| partial-write stream against the same lines sent as a full-line read and a full-line write | at least 95% | 101.4% (small), 112.0% (large) | `make test` (`top_review::dr16_partial_write_stream`) |
| refresh debt across self-refresh and across changes of `CTRL.REFSB_MODE`, counted by the device model | never above `REF_CFG.POSTPONE` | within the limit on every rank of both builds | `make test` (`top_power::no_refresh_debt_lost_across_self_refresh`, `top_refmode::*`) |
| timing commit with every rank in self-refresh | the commit bound (161 cycles) | 82 (large), 81 (small) | `make test` (`top_power::timing_commit_in_self_refresh`) |
| timing violations seen by the device model | zero | zero in every passing test | `make test` |
| code coverage of `rtl/` over every simulation of `make test` | at least 90% of lines and of branches | 98.8% of lines (1,054 of 1,067), 99.2% of branches (1,364 of 1,375), 24 exclusions, in the final `bash .ci/run` (commit 8793c75) | `make coverage` |
| functional cover points of the test plan | every point hit | 50 of 50 points, 374 of 452 bins, in the final `bash .ci/run` | `make coverage` |
| formal proofs | every property proved or held to its stated depth | every property of the 17 tasks passed in the final `bash .ci/run` (commit 8793c75, 775 results), the `vt_qos` tasks with quanta of 0, 32, 64 and 128 bytes free in every cycle (`dv/formal/README.rst`) | `make formal` |
| controller clock, small build, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | not measured on this release's RTL: `make synth-small` on it was stopped when abc was killed for memory beside other runs. On commit 8598983 (earlier RTL): +425.2 ps setup (+957.8 ps at the fast corner) with 50 ps of setup uncertainty, 339,864 cells, and hold -22.3 ps at the fast corner before clock tree synthesis with 20 ps of hold uncertainty, on the flop-to-RAM paths between units, a miss (known issues) | `make synth-small` |
| controller clock, large build by unit | 400 MHz (2.5 ns) | with the stated uncertainty, on this release's RTL: `vt_ecc` +326.1 ps (7,300 cells), `vt_rdret` +426.9 ps (179,833), `vt_port` +349.3 ps (27,636), `vt_init` +102.0 ps (35,816), `vt_actgov` +473.2 ps (104,127), `vt_ecc_log` +1,135.4 ps (2,614), `vt_pwr` +96.4 ps (766), `vt_qos` +61.3 ps (61,512; -5.7 ps before its grant terms were registered), `vt_txq` +215.0 ps (166,118). Hold before clock tree synthesis at the fast corner: -12.8 ps (`vt_rdret`, `vt_txq`) and -18.6 ps (`vt_actgov`) on RAM and input paths, met in each unit's layout that was run. `vt_sched` was not synthesized on this release's RTL (stopped, known issues) and `vt_refm` misses setup by 128.1 ps (5,928 cells) on the input-to-output path from the issued row command (`maint.row_issued`) to the refresh request (`maint.ref_req`, 14 cells), against +7.7 ps on the RTL before this release's RFMab credit, a miss (known issues) | `make synth-large-<unit>` |
| controller clock, whole large build from the unit netlists | 400 MHz (2.5 ns) | not run on this release's RTL or constraints. On the unit netlists of commit 637a4a4 without uncertainty: setup +146.8 ps (slow corner), +847.4 ps (fast), 1,569,959 cells; hold -2.3 ps at the fast corner before clock tree synthesis on 2,036 flop-to-RAM endpoints between units, a miss (known issues) | `make synth-large-top` |
| layout of each unit at reduced sizes | routed, no DRC, no negative slack at WC and BC | with the stated uncertainty, on this release's RTL of each unit (WC / BC): `vt_ecc` 11,087 cells, setup +209.4 / +339.6 ps, hold +24.1 / +5.0 ps; `vt_port` 28,941 cells, setup +206.0 / +340.0 ps, hold +27.9 / +5.9 ps; `vt_actgov` 18,961 cells, setup +176.7 / +840.1 ps, hold +52.5 / +8.4 ps; `vt_init` 34,897 cells, setup +122.4 / +302.2 ps, hold +72.1 / +2.6 ps (these four on commit 850ed7e); `vt_qos` 38,203 cells, setup +17.4 / +246.1 ps, hold +66.4 / +8.1 ps; `vt_tcheck` 27,905 cells, setup +47.1 / +292.9 ps, hold +47.4 / +9.1 ps; `vt_pwr` 785 cells, setup +29.4 / +255.2 ps, hold +77.8 / +13.2 ps; each 0 DRC and 0 unrouted nets. `vt_rdret` was stopped in detailed routing, and `vt_txq`, `vt_refm` and `vt_sched` were not laid out on this release, a miss (known issues) | `make pnr-<unit>`, `make pnr-report` |
| gate-level small build | reset from X leaves every control output known; one top-level test passes | all three items pass on Icarus with the ASAP7 cell models on the small build's netlist of commit 8598983 (every mend of this release but the issue-stage drop of late ABO drain columns): the reset case from X (212 s) and the smoke case on two seeds of random start values for the flops without reset (766 s and 530 s), whose X the cell models would otherwise keep (`doc/synthesis.rst`). The Verilator route of the smoke case (`GLS_SIM=verilator`) was not run | `make gls` |
| `bash .ci/run` on 8 cores | at most 30 minutes and 150 CPU minutes, lint, elab and test near ten minutes | 23.8 minutes wall and 179.3 CPU minutes on commit 8793c75 (752 passed, 20 expected failures, no failure; 31 of 32 planted faults killed and 1 waived; every proof passed), within the wall-time aim and over the CPU aim (known issues) | `bash .ci/run` |
| `bash .ci/run` on 2 cores | within CI's 120 minutes | not measured; 179.3 CPU minutes on 8 cores put it at about 90 to 100 minutes on 2 | `bash .ci/run` |
| planted faults killed | 30, at most two waived | 31 of 32 killed (the 30 drawn and two written for the bank-turn and reservation rules), 1 waived as equivalent (m30), in the final `bash .ci/run` (commit 8793c75) | `make mutants` |
| Murphi line-protocol model | no error, under 5 minutes | 3,639,815 states, no error, 381 s on the loaded machine (49 s on an idle one before) | `make model` |
| Murphi queue-pipeline model, with the scheduler's write count a cycle late | no error, under 5 minutes | 418,262 states, no error, 536 s on the loaded machine (154 s of CPU) | `make model` |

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

In `top_abo::hammering_tenant_deep_attacker` port 0 keeps 32 reads of its
two rows in flight instead. The case measures, per victim, the reads past
their AR handshake, the AR-to-R latency and the latency of reads to the
hammered bank apart from the others, all at the AXI ports. The figures below
are from the base case on the current scheduler. A victim's AR channel waited
in under 0.05% of the cycles in both runs, and its mean latency barely moved,
but its reads to the hammered bank took five to eight times as long. The
testbench's victims refill only when their oldest read returns, so one such
read holds a port's window for about 300 cycles, and the reads in flight fall.
Bandwidth is reads in flight over mean latency in every row (port 4: 11.0
over 70.6 cycles gives 0.156 reads per cycle, 0.155 measured).

| port | in flight, baseline / hammering | AR to R (cycles), baseline / hammering | hammered bank (cycles), baseline / hammering | share |
|---|---|---|---|---|
| 1 | 3.6 / 3.4 | 63.5 / 59.6 | 61.5 / 411.6 | 101.5% |
| 2 | 7.0 / 6.4 | 64.2 / 60.9 | 58.9 / 309.0 | 96.1% |
| 3 | 10.3 / 8.5 | 67.0 / 64.3 | 83.2 / 359.9 | 84.8% |
| 4 | 13.5 / 11.0 | 66.4 / 70.6 | 58.2 / 343.4 | 76.1% |
| 5 | 3.6 / 3.3 | 62.4 / 59.9 | 65.2 / 325.1 | 95.8% |
| 6 | 6.9 / 6.5 | 64.0 / 59.3 | 59.5 / 495.7 | 102.2% |
| 7 | 13.6 / 11.6 | 66.4 / 67.0 | 61.8 / 321.4 | 84.7% |

Port 0's own reads to that bank took 228 cycles on average. FR-FCFS serves
its row hits to the open row and then its older misses to the other row, so
a victim's miss there waits behind many of them.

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

- With port 0 keeping 32 hammering reads in flight instead of two, the
  victims miss the 85% target: lowest 77.3% (port 4) in
  `top_abo::hammering_tenant_deep_attacker`, and 68.1%, 73.4%, 62.9%,
  75.3%, 78.9%, 83.6% and 71.8% on its seven seeds
  (`dv/tests/cases/hammer_deep_seeds.txt`), with 1 or 2 alerts in each
  window. Every end check of these cases passes (one response per request,
  the device and PHY timing checks, the RFMs per alert, `ABO_MAX_RANK` and
  `ABO_MAX_BANK` within 7 and 1, `QOS_ABO_COST`), and they fail only on the
  share. The loss is in the victims' reads to the hammered bank. Bank turns between
  ports (the specification's rule, with the opener's ACT order and one turn
  per ACT token) are built behind `ROW_TURN`, but they made the case worse:
  65.1% at `ROW_TURN` 4 and 78.6% at 8 on the base case, 42.6% to 68.4% on
  seeds 1 to 3, and 56.0% to 65.1% on the four new seeds at 8. So
  `ROW_TURN` resets to 0, which leaves the scheduler as it was. Row turns
  without the ACT order had given 81.2% on the base case and 42.3% to
  53.9% on the seeds, and holding the opener's ACTs alone broke the
  latency-class bound. Why turns lower the figure was not traced. These
  were the two attempts at the figure.
- With turns on (`ROW_TURN` 8), `top_turns::misses_at_every_bank_against_row_hits`
  (one port with a miss queued at every bank, the others streaming row
  hits) leaves the streaming ports 27.5% to 29.5% of their bandwidth, and
  the missing port makes 1,823 ACTs in 8,000 cycles. The specification
  gives no bandwidth figure for this case, and the test checks the 85% of
  the first use case. Turns are off at reset.
- In REFab mode every refresh under traffic is urgent, so the latency-class
  hold of a refresh below the urgent level reaches REFab only while the rank
  has no queued entry, and an urgent REFab after a recovery can close a
  reserved bank inside its holder's chain.
  `top_latency_refresh::one_bank_index_refab` on the large build passes on
  this release's RTL, but no rule keeps that REFab out of the chain.
- `top_refresh_load::levels_under_traffic_refsb` on the large build passed
  before the latency-class refresh hold and fails with it: a REFsb goes at
  debt 1 against the soft level 2. A trace showed that such a refresh went
  while its rank had no queued entry, which the specification allows (a
  rank with no queued entry takes a refresh as soon as one is due), because
  the two ports loading that rank stopped sending for about 80 cycles. The
  test takes its traffic to keep every queue busy and cannot see the
  queues, so it counts these as faults. Why the ports stop was not traced.
  It is a known failure. Its REFab twin passes again on this release's
  RTL.
- The latency-class figures have little margin (worst 463 against 475 on
  the large build's REFsb seeds), and they move with single cycles of
  refresh timing. The family's hammer now runs on every subchannel with one
  read of each row in flight, because with port 0's hammer on one
  subchannel the large build saw one to three alerts a run and some runs
  none.
- With both queues of a subchannel kept full, the quanta do not set the port
  shares: a release admits one line of whichever port can use the freed
  entry, and a port that is not eligible when its turn ends loses its
  deficit, so the shares sit between the quanta's and an even split (66.6%
  and 33.4% against 75% and 25% on the small build), against the 2 points
  that the rule for full queues asks. Turns kept for queue room (a port held
  back only by a full queue keeps its turn and deficit, and the entries it
  cannot use go to the next ports against their next quantum) were built in
  two forms and proved against a restated starvation bound in `vt_qos`, and
  the arbiter met the shares grant by grant in its unit bench. At the top
  level the shares still missed on the small build (31.9% and 68.1% against
  28.6% and 71.4% in `top_qos_full::shares_under_full_queues`, best large
  figure 1.4 points), and the large build's quantum-write starvation case
  (1,338 cycles against its bound of 995) and a latency-class case (REFsb
  seed 8, 525 cycles against 475) missed their bounds, so the rule was taken
  out again. The share cases of `top_qos_writes` and `top_qos_full` that
  check the 2-point figure fail as listed in `dv/tests/known_failures.txt`.
  Both builds miss the rule: in `top_qos_full::shares_under_full_queues`
  (four-line row-hit bursts, half writes, 48 outstanding per port) the large
  build is 5.5 points off at quanta 384, 128, 256, 128, 384, 256, 128, 256
  (1.7 points, within the rule, before drains left out the write misses
  they cannot issue, a known failure now) and the small build 3.7 points at
  128 and 320, and in runs outside the
  suite with one- to four-line reads and writes, half of each, over six
  seeds the large build was 2.1 to 5.7 points off at random multiples of 64
  and the small build 6.0 to 10.5 points off at 128 and 320. The top-level
  cases measure shares from completed bytes, so a port's share can be off by the reads it holds
  queued at either end of a window (0.14 to 0.75 points in these runs).
- Two ranks that both take a REFab first at a new alert are served side by
  side in the `vt_refm` unit bench (`refab_both_critical_at_new_alert`,
  `refsb_both_critical_at_new_alert`), but the top level never reaches that
  state: the later rank's critical REFab issues in the cycle its own tRFM
  ends, so an alert finds it either inside its RFMab or running that REFab.
  `top_refab_first::two_ranks_refab_first_side_by_side` sweeps the alert
  around that cycle and fails on its precondition (known failures), so the
  specification's 5- and 6-cycle REFab bounds are not checked at the top
  level. Its neighbour, `refab_first_beside_refab_issued_at_alert`, passes
  with the first RFMs of rank 1 and rank 0 inside the window.
- In timing-safe mode the first REF window must come within one `T_REFI` of
  entry (`SAFE_REF_WIN.OFFSET` plus its `LENGTH` at most `T_REFI`, rules for
  the windows), or a rank's debt can reach two at `POSTPONE` 1. The rule is
  software's. The hardware does not check it and sets no `CONFIG_ERR`.
- In REFab mode every refresh under traffic is an urgent one that closes the
  rank, which the row-hit stream figure (97.6%) pays for. After a refresh
  issues, the other rank's refresh request follows one cycle later.
- Layout (`make pnr`) has not finished for `vt_sched`, a miss of the
  requirement that every unit goes through layout. The run keeps
  `vt_tcheck` inside with 4 banks kept (43,003 cells), so the paths from the
  checker through the pick stay flop-to-flop. Its latest run (commit
  45a658b, before the scheduler mends of the last two releases) ended
  global routing at +12.2 ps of setup slack and +10.1 ps of hold slack, and
  its detailed routing grew to 15.6 GB by a tenth of the first iteration,
  beside simulations, and was stopped. Earlier runs were killed at 16.6,
  11.6 and 9.7 GB or stopped at 16.0 GB. No layout of this release's
  scheduler was made.
- Sign-off on this release's RTL is incomplete. Layouts with the stated
  uncertainty ran clean for `vt_qos`, `vt_tcheck` and `vt_pwr` (Measured
  results), and those of `vt_ecc`, `vt_port`, `vt_actgov` and `vt_init` are
  of the same RTL. `vt_rdret`'s layout was stopped in its first
  detailed-routing iteration at 12.7 GB after 40% of it (the first attempt
  was killed at 14.0 GB), because the machine was swapping with the
  simulations beside it. The layouts of `vt_txq` and `vt_refm`, whose RTL
  changed, were not run. The large-build synthesis of `vt_sched` was
  stopped twice (its abc reached 15.5 GB after 37 minutes) to leave room
  for the final CI run, so the scheduler of this release, with the drain
  count and the slot engine's waiting heads, has been timed in no
  synthesis. `make synth-small`, `make synth-large-top` and `make gls` were
  not run on this release's RTL, and their figures are of earlier RTL.
  There are no ECO or metal-change scripts in the tree.
- `vt_refm` at the large build's sizes misses setup by 128.1 ps at the
  slow corner with 50 ps of uncertainty (`make synth-large-refm`), on the
  combinational path from the issued row command (`maint.row_issued`) to
  the refresh request (`maint.ref_req`), which the unit budgets give 500 ps
  less the uncertainty. The RTL before this release's RFMab credit of an
  alert met by 7.7 ps on the same path (12 cells against 14 now). The credit
  logic was not restructured for timing.
- The small build's synthesis fails hold by 22.3 ps at the fast corner
  before clock tree synthesis (2.3 ps without the 20 ps hold uncertainty),
  on flop-to-RAM paths between units: `vt_qos`'s admission data into the
  write data buffer of `vt_txq`, and `vt_ecc`'s read line into the read data
  queues of `vt_rdret`. A flop's clock-to-Q of 47.7 ps is below the tile's
  hold time of 50 ps with no cell between. In the earlier layouts without
  uncertainty the `vt_qos`, `vt_ecc`, `vt_txq` and `vt_rdret` units met hold
  on their ends of these paths after clock tree synthesis (`vt_txq`'s admit
  inputs by 9.4 ps at the fast corner, every path of `vt_rdret` by 14.0 ps),
  which is less than the 20 ps now kept for skew.
- The latency-class reservation misses its progress bound in one of the 24
  drawn runs of `top_resv_random` (large build, seed 167899,
  `a_resv_progress` on subchannel 1, a known failure). A holder's chain can
  wait behind promoted writes of other lines of its open row, which hold
  the younger reads, other banks' holders among them, through
  `behind_chain`, and a chain that starts with a partial write gets no
  priority for its read-modify-write read. Two mends were built and
  neither was taken, because each kept the progress bound but moved
  latency-class cases that pass over 120 cycles plus one recovery. The
  first (a chain's next step found by bank, row and column, first place
  among WQ entries, a registered `behind_chain`) gave 486 cycles against
  474 on the small build's `top_latency::worst_read_under_mixed_load_refab`
  and 481 against 475 on its large seed 3. The second, on this release's
  RTL before the drain count below, took as the chain's next step the WQ
  entry at the holder's bank, open row and column that waits on no
  predecessor, put that step ahead of every other entry in the column pick
  in place of `behind_chain`, and let read steps (read-modify-write reads
  among them) hold their rank's writes as a latency-class hit does. Both
  seed 167899 cases passed and the large REFab base case took 465, but the
  large seeds 3 and 7 took 500 and 504 against 475 and the small base case
  486 against 474. In each of the three the read waits behind three or four
  same-line partial writes of other ports, whose read-modify-write pairs
  run at the device's rate (about 27 cycles a pair), an alert comes while
  the last pair runs, and in two of them an urgent REFab follows the
  recovery. The budget counts one refresh claimed when the read was
  queued, and in REFab mode every refresh under traffic is urgent and does
  not wait for the holder, so a REFab after a recovery comes on top of R.
  `behind_chain` stays a combinational AND-OR over the read queue's age
  matrix into the column pick.
- While an aged read is eligible but cannot get its RD (no read data queue
  credit because a port stalls R, say), `HIGH` starts no drain, so writes
  drain only by `WR_AGE_CAP`, promotion or the rule for no eligible read. A
  miss that waits on a same-line write is left out of the drain count even
  when that write can issue, so chain tails count late toward `HIGH`.
- In read mode a read miss stays eligible while a queued write hits its
  bank's open row, so with fewer than `HIGH` writes queued the miss may not
  precharge the bank, the write is not written and no drain starts. In
  `top_drain_stall` on the small build, seed 485969 left the subchannel
  without a command for up to 474 cycles in read mode, until the read
  passed `AGE_CAP`. The issue bound held (543 cycles against 845), and the
  case does not check for such a gap, because the specification allows it.
- With `T_RAS` below `T_RCD` every request is answered, but a row opened for
  an entry can still be closed before its column command when a read's ACT
  lands as a drain starts, a write's ACT lands as its drain ends, or a
  promoted read miss closes a read's row (11 rows in
  `top_drain::slow_rcd_rows_stay_open_for_their_writes`, a known failure).
  A table run's claim can likewise close a row between an ACT and its column
  command. A guard that kept every opened row for its opener and held the
  claim's PREab for it was built, but it made a drain from `HIGH` write past
  `HIGH - LOW` for its openers and broke `top_queue::drain_bursts_*`, so it
  was not taken.
- Leaving timing-safe mode hands the requests still queued to normal
  scheduling once a whole frame of slots has started without a pick, so a
  request that a slot could serve but that its port's ACT cap or a missing
  ACT token held back for a frame is also served after off, not in a slot.
- A port with an empty ACT bucket still holds its own misses in the queues.
  When its held writes fill the write queue up to the admission reserve, an
  overdue scrub can find no room, because the scrub bound of the
  specification takes every queued write to be written within the issue
  bound, which such a port's writes are not. In timing-safe mode a slot
  also serves the head of a line chain on which an entry of its owner
  waits, on the owner's token, but when the owner has no slot of the
  head's direction (read or write) at that rank and bank group, its
  entries behind a token-less port's head still wait for that port's
  tokens.
- A ZQ run keeps the claim of a rank taken for an earlier table entry while
  a later entry wakes its resting ranks.
- The admission starvation bound covers every port whose own quantum is at
  least 64 bytes, whatever the other quanta are. A port with a quantum of 1
  to 63 bytes needs several of its own turns per line, and no bound is
  stated or checked for it.
- The scheduler bench's queue model promotes a write only when a read
  directly follows it, while the queue and the specification pass promotion
  down the whole chain. The reservation cases use a model that follows the
  chain, the older cases do not.
- `bash .ci/run` misses its CPU aim: the final run took 179.3 CPU minutes
  and 23.8 minutes wall on 8 cores, against 150 CPU minutes and 30
  minutes, which puts a 2-core machine at about 90 to 100 minutes, within
  CI's 120 but not measured there. The queues' age matrices, which the
  large model evaluated as one block per cell and which took 30% of its
  time, are now one vector per row with the same next state, and the model
  runs about 1.7 times faster. The waiting-port logic of the previous
  release was measured and did not slow the model. No test was shortened
  or dropped for time.
- The proofs are at small sizes (`dv/formal/README.rst`). `vt_refm` is proved
  with shortened refresh timing (tRFC and tRFM of 8 tCK, a refresh interval
  of 64 cycles), power states and timing commit off, and `REF_CFG.POSTPONE`
  free from 1 to 15 for the ABO gate and the window (`gates` with one rank,
  `window` with two) and for the debt bound (`debt_postpone_all`, one rank,
  also where the scheduler starts a refresh or RFM inside a running tRFC or
  tRFM). In timing-safe mode only one window setup is inside the harness
  (a REF window at offset 56 of length 24, `T_REFI` 80), in two bounded
  tasks: 120 cycles with one rank (`safe`), which hold exactly one REF
  window, and 50 with two (`safe_two_ranks`), which end before the first
  REF window and the first refresh tick. So `POSTPONE` 1 and 2 in the mode
  are checked only to those depths, 3 to 15 in the mode not at all, and two
  ranks that are critical at an alert in the mode, the reset window setup
  and a second REF window are in no task. The unit cases
  `safe_refresh_first_postpone_*` and `safe_window_rfm_to_*` and the
  top-level cases `top_refresh_load::safe_both_ranks_critical_at_alert_*`
  simulate some of those states.
  `vt_qos` is the admission arbiter alone with
  two ports and 8-entry queues, with every field it reads written from a
  legal set in any cycle. The whole `vt_rdret` unit and `vt_txq` at RQ 4 are
  checked to a bounded depth only (12 and 11 cycles). The scrub bound of
  "Patrol scrub" is derived, not proved.
- Of the cover points, every point is hit but some bins are not (MRW at odd
  phases, MRR at phases other than 0, PDE and PDX off phase 0). The runs of
  known failures leave no coverage data and are left out of the figures.
  The WRLAT below 3 arm of `vt_txq_wdb` is not reached, because the
  specification gives no behaviour for it. Verilator 5.052 does not count an
  `if` or `case` arm that ends in `return`; the functions of `vt_tcheck_pkg`,
  `vt_txq`, `vt_refm` and the scheduler now return once, except a three-arm
  `case` in `vt_sched_maint`, whose arms show as missed although they run.
- With Verilator 5.052, `$past` of a signal declared inside a generate block
  reads the first block's copy, so a checker must keep such a previous value
  in its own register.
- `make model` took over its five minutes on the loaded machine (381 s and
  536 s), against 49 s and 154 s of CPU on an idle one.
