# vetiver-dmc

vetiver-dmc is an eight-port, two-subchannel DDR5-6400 memory controller in
SystemVerilog. It takes AXI4 traffic from tenants that do not trust each
other, queues it per subchannel, schedules it against every DRAM timing rule
with SEC-DED ECC, refresh and PRAC alert back-off (ABO), and hands decoded
commands to the PHY through a command-slot interface. The specification is
`doc/interface.rst`.

```
 AXI s0..s7 --> vt_port (x P) --> vt_qos --> vt_txq (x S) --> vt_sched (x S) --> row/col command slots
                  |                 ^   ^       |   ^          |  (vt_tcheck, vt_bank)
                  |      vt_actgov -+   |       |   |          +<-- vt_refm, vt_pwr (x S), vt_init
                  |                     |       +--> WDB --> vt_ecc encode --> write data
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
  ACT token buckets, per-port queue caps and reserved entries.
- Per-subchannel read and write queues with a tail-only line CAM and a
  single predecessor pointer per entry (memory order is admission order on
  every line), row-hit tracking against the bank's next state, and age
  matrices.
- A three-stage FR-FCFS scheduler issuing one row and one column command per
  cycle on DRAM-clock phases, with write-drain watermarks and the drain rules
  of the specification, and a timing checker for every constraint at tCK
  resolution.
- Refresh in REFab or REFsb mode with postpone and pull-in, ALERT_n handling
  with 1, 2 or 4 RFMs per alert, power-down and self-refresh.
- An ACT governor that counts ACTs per port and bank in epochs, charges each
  ABO's recovery time to the ports that built the hot row, steps their ACT
  token rate down to a floor (and back up after quiet epochs), and measures
  the ACTs that reach each rank and bank between ALERT_n and the first RFM.
  ACT tokens are reserved from the scheduler's pick, so a port never issues
  an ACT without one.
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
| `make mutants` | the planted-fault table against the units listed in `dv/mutants/ci_units.txt` |
| `make cover` | merges the functional coverage of the last `make test` run and lists the holes |
| `make synth` | ORFS synthesis at ASAP7 of the whole small build (`make synth-small`) and of the large build unit by unit (`make synth-large`), then OpenSTA at the slow and fast corners (not part of CI) |
| `make safe-histogram` | the timing-safe use case with the mode on and off, printing the victim's largest bin difference for each build |
| `make synth` | ORFS synthesis of the small build at ASAP7 and OpenSTA at the slow and fast corners (not part of CI; about 20 minutes) |
| `make model` | the Murphi models of same-line memory order (needs Debian's `rumur`; not part of CI) |

The test command is `make lint elab mutants test`. CI runs it through
`bash .ci/run`, which installs what it needs, builds the Python venv from
`dv/requirements.txt`, runs lint and elaboration of both builds in parallel
(`make -j4 lint elab`), then the mutants and the tests, and prints the wall
and CPU time of the whole run as its last line.

CI must stay within 30 minutes on 8 cores, with lint, elab and test near ten
of them, and within 150 CPU minutes in all. `.ci/run` keeps the cores busy
as follows:

- Lint and elaboration of the two builds run as four parallel jobs.
- Every mutant runs against the one pytest item that kills it (one build of
  one unit testbench), so it compiles one model instead of a folder's two.
- The mutants run beside the tests, and their builds fill the cores that the
  last long top-level cases leave idle.
- Each simulation is compiled once per run (`dv/common/vt_sim.py` shares one
  build between the workers that use it). The items that run longest start
  first (`dv/tests/conftest.py`): the top-level cases of the large build,
  the `vt_tcheck` and `vt_sched` unit tests, then the small build's cases.
- `build/sim/build_seconds.txt` records how long every build step took.

A test is never shortened or left out to save time. A long test stays, and
its time has to be found elsewhere.

Verification uses cocotb 2.1 with cocotbext-axi and cocotbext-apb on
Verilator 5.052. The test plan's functional cover points
(`doc/test_plan.rst`) are sampled with cocotb-coverage in every top-level run,
and `make cover` merges them after `make test`. The testbench (`dv/tb`) has a transaction
model of the controller, a DDR5 device model per subchannel that checks every
timing rule of the specification independently and keeps PRAC counters, and a
PHY model. Unit testbenches cover the hardest units (`vt_txq`, `vt_sched`,
`vt_tcheck`, `vt_port`, `vt_rdret`, `vt_refm`) and several smaller ones.
Bound checker modules in `dv/checkers` are compiled into every simulation.
Each top-level case is its own pytest item, run on one simulation build per
configuration. Cases that fail on the current design are listed in
`dv/tests/known_failures.txt` and run as expected failures.

The mutation table `dv/mutants/mutants.tsv` holds 30 deliberate one-line RTL
faults, drawn by `dv/mutants/draw.sh` with `shuf` on a fixed random source,
half in control logic, each with the test that must catch it. That test is
the smallest pytest item shown to kill the fault (one build of one unit
testbench). `dv/mutants/run.py` applies each fault to a copy of the
repository and runs that test. A build error or a wall-clock time-out is never counted as a kill.

## Synthesis

`make synth` runs OpenROAD-flow-scripts at ASAP7 (config `syn/asap7/config.mk`,
constraints `syn/asap7/constraint.sdc`) up to the synthesized netlist, then
OpenSTA with the slow corner for setup and the fast corner for hold, before
placement and with ideal clocks. Each design is elaborated flat with Yosys
first and handed to the flow as one netlist. We can't let the flow read the
sources itself, because its slang front end keeps the hierarchy, and there a
modport output that a submodule lists but does not drive gets an X driver of
its own, which synthesis prefers to the real driver. `vt_sched_maint` has two
such ports (`maint` and `tc`), so the scheduler would lose its issued
commands. The netlist step stops on any driver conflict in the flow log.

The small build is synthesized whole (`make synth-small`). The large build
is about 6.5 times larger and does not fit next to the simulations on a
24 GB machine, so `make synth-large` synthesizes one unit at a time at the
large build's parameters, from the same config and SDC. Each unit's
interface ports become plain ports, and every unit port gets the SDC's
input and output budget (40% of the period outside). A path that crosses
units is therefore timed in two halves, each with that budget. `vt_port`
is synthesized for port 0, which stands for all eight, and `vt_subch` once
for both subchannels. `vt_init`, `vt_actgov` and `vt_ecc_log` make up the top
glue, and the logic of `vt_dmc` itself is left out.

Results of `make synth-large` for one instance of each unit (setup slack at
the slow corner):

| unit | instances | cells | RAM macros | area (um^2) | setup WNS (ps) | worst path |
|---|---|---|---|---|---|---|
| `vt_port` | 8 | 23,676 | 0 | 3,401.4 | +395.2 | `cfg` to `s_axi_arready`, 2 cells |
| `vt_qos` | 1 | 34,980 | 0 | 3,997.7 | -756.9 | `cfg` to `scrub_ready` and each port's `wr_ready`, 37 cells |
| `vt_subch` | 2 | not finished | | | | |
| `vt_rdret` | 1 | 147,293 | 162 | 58,398.4 | -692.8 | reorder buffer `busy` to `succ` in `vt_rdret_rob`, 86 cells |
| `vt_init` | 1 | 27,982 | 0 | 3,830.3 | +143.3 | `maint.row_issued` to `maint.tbl_req`, 10 cells |
| `vt_actgov` | 1 | 15,237 | 8 | 3,693.2 | +617.6 | ACT counter read stage `s2_counter` to `counted` in `vt_actgov_subch`, 11 cells |
| `vt_ecc_log` | 1 | 2,614 | 0 | 431.4 | +1,185.4 | `clear` to `ue_addr`, 9 cells |

Hold at the fast corner is met in every finished unit. A unit marked not
finished had not completed its run on the shared machine when these figures
were taken, so the large build's clock is not yet shown to close.

`vt_qos` fails by 756.9 ps (TNS -20.2 ns). All of its 20 worst paths go
from the configuration input through the queue caps, the eligibility and
the deficit round-robin pick of `vt_qos_arb` to the grant, which leaves the
unit combinationally as the ports' `rd_ready` and `wr_ready` and as
`scrub_ready`. About 1.25 ns of that is logic inside `vt_qos`. In the whole
build the configuration comes straight from a register, so the unit budget
of 1 ns for it is pessimistic there. The port's `rd_valid` and `wr_valid`
enter the same cone, though, so the same logic lies on a path from a
register in `vt_port` through `vt_qos` and back into `vt_port` in one cycle.
If that path fails in the whole build, the grant has to be registered, with
the port holding its request until the registered grant comes back.

`vt_rdret` fails by 692.8 ps (TNS -2,105.5 ns, spread over the successor
links of every reorder buffer). Its worst path runs in one cycle from the
`busy` flags through the round-robin pick of a sendable slot, the
comparison of the encoded pick with every slot in the search for the new
line's same-ID tail, and that tail's encoding into the write of its `succ`
link, whose data is the free-slot encoder's output. Carrying the pick as a
one-hot vector into the tail search, driving each `succ` entry's write from
its own match bit, and registering the next free slot a cycle ahead would
take out the encoders in series.

The RAM arrays of the plan are all behind `vt_ram_1r1w`, which maps an array
over 4,096 bits to `fakeregfile_64x64` tiles: the write data buffer
(`vt_txq_wdb`), the reorder buffers and their descriptors (`vt_rdret_rob`),
the read data queues (`vt_rdret_rdq`) and the ACT counters
(`vt_actgov_subch`, flops in the small build, where they stay under 4,096
bits). The tiles show up in the table for `vt_rdret` and `vt_actgov`, and
the write data buffer's in `vt_subch` once its run is complete. Synthesis
refuses any other inferred array over that size.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| row-hit read streams across bank groups, data-bus use per subchannel, one rank, refresh excluded (large) | at least 90% | 99.6% on both subchannels (92.9% with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same, small build | at least 90% | 99.6% (92.9% with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same with streams on both ranks (large) | at least 90% | 96.5% on both subchannels (92.2% with refresh time counted) | `make test` (`top_perf::row_hit_streams_two_ranks`) |
| partial-write stream, line rate against the same lines sent as a full-line read and a full-line write | at least 95% | 102% (small, 0.378 against 0.369 lines per cycle per subchannel), 97% (large, 0.441 against 0.454) | `make test` (`top_review::dr16_partial_write_stream`) |
| latency-class worst read under full mixed load, REFab | 120 cycles plus one recovery (474 small, 475 large) | 700 (small), 1153 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refab`) |
| the same, REFsb | 120 cycles plus one recovery (474 small, 475 large) | 338 (small), 711 (large) | `make test` (`top_latency::worst_read_under_mixed_load_refsb`) |
| starved port (quantum 64) against row-hit streams, AR to RD, last W to B, B to WR, in cycles | at most 897, 65, 1344 (large), 849, 17, 1344 (small) | 2497, 24, 1063 (large), 740, 8, 1051 (small) | `make test` (`top_qos::starvation_bound_at_minimum_weight`) |
| single writer port, write-queue entries held | the whole queue less one entry per other port | 25 of 32 (large), 15 of 16 (small) | `make test` (`top_qos::single_writer_fills_write_queue_to_cap`) |
| refresh debt across self-refresh, counted by the device model against each rank's time outside self-refresh | never above `REF_CFG.POSTPONE` | within the limit on every rank of both builds (6 or 7 entries per rank) | `make test` (`top_power::no_refresh_debt_lost_across_self_refresh`) |
| timing commit with every rank in self-refresh | the commit bound (161 cycles) | 81 (large), 80 (small) | `make test` (`top_power::timing_commit_in_self_refresh`) |
| latency-class worst read under REFsb ABO recovery | 120 cycles plus one recovery | 699 cycles against 752 (small), 1420 against 1312 (large) | `make test` (`top_review::refsb_alert_recovery`) |
| partial-write stream, lines per cycle per subchannel | 0.5 | 0.265 (small), 0.466 (large) | `make test` (`top_review::dr16_partial_write_stream`) |
| latency-class worst read under REFsb ABO recovery | 120 cycles plus one recovery | 657 cycles against 752 (small), 1207 against 1312 (large) | `make test` (`top_review::refsb_alert_recovery`) |
| timing-safe use case, victim read latency in 8-cycle bins, largest difference of a bin's share between attacker idle and hammering | at most 2 points | mode on: 0.00 points on both builds (400 reads per run, every bin equal). Mode off, for comparison: 18.75 points (small), 5.00 points (large) | `make safe-histogram` (`top_safe::use_case_histogram`, `top_safe::mode_off_histogram`) |
| functional cover bins of the test plan hit, both builds | every bin | 308 of 423 | `make test cover` |
| controller clock, small build, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | +273.9 ps (hold at the fast corner -2.3 ps before placement) | `make synth` |
| ACTs per rank / per bank between ALERT_n at the device and the first RFM (`ABO_MAX_RANK` / `ABO_MAX_BANK`), reset settings | at most 7 / 1 (bound below) | worst 3 / 1 on both builds, equal to the device model's count in every `top_abo` case | `make test` (`top_abo::max_with_one_rfm`, `max_with_two_rfms`, `max_with_four_rfms`) |
| hammering tenant (large): bandwidth of each of ports 1 to 7 with port 0 hammering, against port 0 sending row hits at the same request rate | at least 85% | 86.4% to 90.9% (table below) | `make test` (`top_abo::hammering_tenant`) |
| controller clock, large build by unit, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | `vt_port` +395.2 ps, `vt_qos` -756.9 ps, the other units not finished | `make synth-large` |
| controller clock, large build by unit, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | `vt_port` +395.2 ps, `vt_qos` -756.9 ps, `vt_rdret` -692.8 ps, `vt_ecc_log` +1,185.4 ps, `vt_actgov` +617.6 ps, `vt_init` +143.3 ps, `vt_subch` not finished | `make synth-large` |
| timing violations seen by the device model | zero | zero in every passing test | `make test` |
| planted faults killed | 30, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Murphi line-protocol model | no error, under 5 minutes | 3,639,815 states, 49 s, no error | `make model` |
| Murphi queue-pipeline model | no error, under 5 minutes | 296,454 states, 84 s, no error | `make model` |

## Hammering tenant

In `top_abo::hammering_tenant` port 0 keeps one read of each of two rows of
one bank in flight, so every read is an ACT, against a device model with
alert threshold 32 and 2 RFMs per alert. Ports 1 to 7 read random lines
with a quantum and a number of reads in flight that follow their weight.
Bandwidth is bytes of completed reads per cycle over 14,000 cycles, measured
once the throttle holds port 0 at its floor (0x0600). In the baseline port 0
sends row hits at the request rate it got while hammering (0.0219 requests
per cycle). Five alerts fell in the hammering window and none in the
baseline.

| port | weight (bytes) | baseline (B/cycle) | hammering (B/cycle) | share |
|---|---|---|---|---|
| 0 | 256 | 1.40 | 1.40 | 100.0% |
| 1 | 128 | 3.52 | 3.20 | 90.9% |
| 2 | 256 | 6.93 | 6.06 | 87.5% |
| 3 | 384 | 10.10 | 9.08 | 89.9% |
| 4 | 512 | 13.30 | 11.81 | 88.8% |
| 5 | 128 | 3.60 | 3.11 | 86.4% |
| 6 | 256 | 6.99 | 6.13 | 87.6% |
| 7 | 512 | 13.19 | 11.81 | 89.5% |

The margin is small. Port 0 is held as much by its own read latency (0.022
requests per cycle) as by the floor (0.0234 ACT per cycle), and each
recovery with 2 RFMs on two interleaved ranks stalls its subchannel for at
least two tRFM (280 cycles).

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
`ABO_MAX_RANK` and `ABO_MAX_BANK` report the measured figures (see the ACT
governor paragraph of the specification).

## Known issues

- The 400 MHz clock is met only as far as synthesis can tell. `make synth`
  on the small build (238,667 cells, ASAP7 slow corner, before placement,
  with ideal clocks and no wire parasitics) leaves 273.9 ps of setup slack, and
  its worst paths run from the PHY configuration register into the
  admission arbiter's queue counts. Hold at the fast corner misses by
  2.3 ps at the register file macros' write-data pins, which placement
  would normally fix with hold buffers. The large build has not been
  synthesized (its elaboration alone is about 6.5 times the small one's),
  and no placement or routing (`make pnr`) exists yet.
- The flow's slang front end refuses `vt_subch` because its `maint` port is
  an interface port without a modport, so `make synth` first elaborates each
  build flat with Yosys and hands that netlist to the flow.
- The latency-class target is missed under full mixed load in three of the
  four cases (700 cycles with REFab in the small build, 1153 and 711 with
  REFab and REFsb in the large build, against 474 and 475). Slow reads follow
  another port's read of the same line, or wait while the row they hit is
  opened and closed again with no column command. In REFab mode every
  postponed REFab is also paid after the RFMs before ACTs resume, six of them
  in the small build's worst case.
- In the large build a read of a port at the smallest quantum, sent while
  the other ports keep both queues full of row hits, waited 2497 cycles from
  its AR to its RD against the specified 897
  (`top_qos::starvation_bound_at_minimum_weight`).
- The 400 MHz clock is met only as far as synthesis can tell, before
  placement, with ideal clocks and no wire parasitics. The large build is
  timed unit by unit, so a path that crosses units is only covered by the
  SDC's 40% input and output budgets at each end. No placement or routing
  (`make pnr`) exists yet.
- The small build's last whole synthesis (238,667 cells) left 273.9 ps of
  setup slack, with its worst paths from the PHY configuration register into
  the admission arbiter's queue counts, and missed hold at the fast corner by
  2.3 ps at the register file macros' write-data pins, which placement would
  normally fix with hold buffers.
- A stream of partial writes moves 0.265 lines per cycle per subchannel in
  the small build and 0.466 in the large build, against the specified 0.5.
  Each partial line needs a read and a write burst, so 0.5 is the data-bus
  peak, and the read-to-write turnarounds of a sustained stream keep it
  below that. The small build's single writer port is also held to 8 write
  queue entries by the reset value of its queue cap.
- In REFsb mode the refresh debt stays within the postpone limit only if
  the next alert comes after the previous recovery's catch-up REFsb have
  been paid. A catch-up REFsb waits for latency-class reads to its bank
  index while the debt is below the limit, so an alert that follows within
  that time can take the debt one or more refreshes past the limit (a
  random unit test of `vt_refm` with unconstrained alert times reached 9
  against 8). The debt assertion would fire in that case.
- The latency-class bound under REFsb ABO recovery holds on the test's fixed
  seed with about 8% margin in the large build (1207 against 1312 cycles).
  It is not proved, and scheduling changes elsewhere have moved this figure
  by more than that margin.
- Timing-safe mode and its per-port ACT cap are not built, and the
  timing-safe histogram test does not exist yet.
- The ACT-token hold is now formed in the same cycle from the bucket level and
  the ACTs past the pick (about ten gate levels in `vt_qos`) and feeds the
  scheduler's stage 1. That path has not been through `make synth` yet.
- `top_review::refsb_alert_recovery` fails in the large build since the
  admission reserve and refresh-debt changes were merged: its worst
  latency-class read is 1420 cycles against the case's bound of 1312 (it was
  1207). The small build passes with 699 against 752.
- The ACT governor counts ACTs per port and bank, but the ABO Max
  measurement (`ABO_MAX_RANK`, `ABO_MAX_BANK` read zero), ABO attribution
  and throttling (`QOS_ABO_COST` reads zero) are not built. The
  hammering-tenant test does not exist yet. The timing-safe cases
  (`top_safe`) have all been run against the mode's RTL on the small build,
  and on the large build the use case, entry and exit and the alert cases.
  Every histogram case that ran passes with no bin differing. Entry with the
  refresh debt at 6 of 8 took 635 cycles against the bound of 2678 (small)
  and 999 against 6036 (large). The spread-out hammering raised no alert,
  but its stimulus took a shadow of one RFM per window only to 16 of 32, so
  it does not yet show that an undersized setting would alert. The cases not
  yet run are listed as known failures.
- No line or branch coverage is measured yet. Of the 423 functional cover
  bins, 308 are hit over both builds. The holes and their reasons are listed
  in `doc/test_plan.rst`.
- `bash .ci/run` takes 31 minutes on 8 cores (15 of them in `make test`)
  and 150 CPU minutes in all, well above the ten minutes CI aims at. On a
  2-core machine it would take over an hour.
- A scrub entry carries port 0 in its port field, so its ACTs are counted for
  port 0 and wait for port 0's ACT tokens.
- CI time is not yet shown to fit its budget. Before the changes above,
  `bash .ci/run` took 31 minutes on 8 cores (15 of them in `make test`)
  and 150 CPU minutes. Since then only parts have been measured, on a shared
  machine under a load of about 25 on 8 cores, so the wall times below are
  inflated. `make test` with 3 workers ran 294 of its 330 items (all but 36
  top-level cases of the large build) in 1 hour 47 minutes and 82.6 CPU
  minutes. The large build's top-level model took 21.6 minutes to compile
  there and the small one's 5.3 minutes, and every top-level case waits for
  its model. The 30 mutants, now one build each instead of two for 26 of
  them, took 27 minutes with 2 jobs. The full `.ci/run` figures have to be
  taken again on an idle 8-core machine.
- The patrol scrubber is not built. Its admission and return ports are open.
- ACT tokens are debited when the ACT reaches the command slot, so a port can
  overshoot its ACT hold by up to three ACTs.
- The refresh-debt and ABO properties of `vt_refm` and the starvation bound of
  `vt_qos` are written as one-expression assertions for SymbiYosys but have
  not been proved, and there is no `formal` or `coverage` target yet.
