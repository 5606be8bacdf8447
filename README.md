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
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level cocotb test, on Verilator, with assertions on |
| `make model` | the Murphi models of same-line memory order (rumur, outside CI) |
| `make mutants` | the planted-fault table against the units listed in `dv/mutants/ci_units.txt` |

CI runs `bash .ci/run`, which installs the Python packages into a venv and
runs `make lint test elab`.

Verification uses cocotb 2.1 with cocotbext-axi, cocotbext-apb and
cocotb-coverage on Verilator 5.052. The testbench (`dv/tb`) has a
transaction model of the controller, a DDR5 device model per subchannel that
checks every timing rule independently, and a PHY model.

## Measured results

Results are filled in from the make target that measured them.

## Known issues
