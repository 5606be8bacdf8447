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
                  |                     |       +--> WDB --> vt_ecc_enc --> write data
 AXI R/B <--- vt_rdret <------- RDQ <-- vt_ecc_dec <-------------------------- read data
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
- Hsiao (72,64) SEC-DED over each burst, with an error log and interrupt.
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
| `make safe-histogram` | the timing-safe use case with the mode on and off, printing the victim's largest bin difference for each build |
| `make synth` | ORFS synthesis of the small build at ASAP7 and OpenSTA at the slow and fast corners (not part of CI; about 20 minutes) |
| `make model` | the Murphi models of same-line memory order (needs Debian's `rumur`; not part of CI) |

The test command is `make lint elab mutants test`. CI runs it through
`bash .ci/run`, which builds the Python venv from `dv/requirements.txt`.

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
half in control logic, each with the test that must catch it.
`dv/mutants/run.py` applies each fault to a copy of the repository and runs
that test. A build error or a wall-clock time-out is never counted as a kill.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| row-hit read streams across bank groups, data-bus use per subchannel, one rank, refresh excluded (large) | at least 90% | 99.6% on both subchannels (92.9% with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same, small build | at least 90% | 99.6% (92.9% with refresh time counted) | `make test` (`top_perf::row_hit_streams_one_rank`) |
| the same with streams on both ranks (large) | at least 90% | 96.5% on both subchannels (92.2% with refresh time counted) | `make test` (`top_perf::row_hit_streams_two_ranks`) |
| partial-write stream, lines per cycle per subchannel | 0.5 | 0.265 (small), 0.466 (large) | `make test` (`top_review::dr16_partial_write_stream`) |
| latency-class worst read under REFsb ABO recovery | 120 cycles plus one recovery | 657 cycles against 752 (small), 1207 against 1312 (large) | `make test` (`top_review::refsb_alert_recovery`) |
| timing-safe use case, victim read latency in 8-cycle bins, largest difference of a bin's share between attacker idle and hammering | at most 2 points | mode on: 0.00 points on both builds (400 reads per run, every bin equal). Mode off, for comparison: 18.75 points (small), 5.00 points (large) | `make safe-histogram` (`top_safe::use_case_histogram`, `top_safe::mode_off_histogram`) |
| functional cover bins of the test plan hit, both builds | every bin | 308 of 423 | `make test cover` |
| controller clock, small build, setup slack at the ASAP7 slow corner after synthesis | 400 MHz (2.5 ns) | +273.9 ps (hold at the fast corner -2.3 ps before placement) | `make synth` |
| timing violations seen by the device model | zero | zero in every passing test | `make test` |
| planted faults killed | 30, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Murphi line-protocol model | no error, under 5 minutes | 3,639,815 states, 49 s, no error | `make model` |
| Murphi queue-pipeline model | no error, under 5 minutes | 296,454 states, 84 s, no error | `make model` |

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
- The patrol scrubber is not built. Its admission and return ports are open.
- ACT tokens are debited when the ACT reaches the command slot, so a port can
  overshoot its ACT hold by up to three ACTs.
- The refresh-debt and ABO properties of `vt_refm` and the starvation bound of
  `vt_qos` are written as one-expression assertions for SymbiYosys but have
  not been proved, and there is no `formal` or `coverage` target yet.
