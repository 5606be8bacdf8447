# Timing of the whole large build

The large build does not fit this machine as one synthesis, so `make synth-large` maps each unit on its own and times every unit port against the SDC's fixed budget (40% of the period outside the unit). Those budgets don't add up. When an output of one unit feeds an input of the next, each side assumes the other takes only 40%, so a path that crosses units is never timed whole. `make synth-large-top` closes that gap. It links the unit netlists under a synthesized netlist of the glue and runs OpenSTA over the whole of `vt_dmc_large`, with the same SDC and the same summary as the unit runs.

## How the netlist is put together

The glue is everything in `vt_dmc_large`, `vt_dmc` and `vt_subch` that is not a unit instance. That is the reset synchronizers, `vt_safe_ctrl`, the queue-empty and status logic and the flop in `vt_subch` that detects a new stuck alert. We get it in three steps.

1. Yosys elaborates `vt_dmc_large` with `read_slang --keep-hierarchy` (`syn/top_glue.tcl`). slang refuses to black-box a module that has interface ports, so the whole build is elaborated and the unit modules are emptied afterwards. read_slang makes one module per instance, and every instance of a unit is pointed at a single black box `vt_large_<unit>`. The glue is then flattened and written out as `elab.v`, with the black boxes in `units.v`.
2. The flow synthesizes `elab.v` like any other design, with the black boxes passed in `SYNTH_BLACKBOXES`. It stops at the Yosys netlist (`glue.v`) because the flow's database step wants a LEF view of every instance.
3. OpenSTA reads `glue.v` and the eleven unit netlists, links `vt_dmc_large` and times it at WC (setup) and BC (hold), using `syn/sta_top.tcl`.

When read_slang keeps a module that has interface ports, it names the ports exactly as the unit netlists name them. An interface port becomes one port per modport signal (`admit.rq_release`), an interface array gets an index (`req[0].rd_valid`, `wcommit[1].tag`), and `cfg` stays one vector. No renaming is needed, and `syn/top_ports.py` checks the match instead of assuming it.

| Unit netlist | Instances | Stands for |
|---|---:|---|
| `vt_large_port` | 8 | every port. The ports differ only in `PORT_INDEX`, and port 0's netlist is used for all eight. |
| `vt_large_sched`, `vt_large_txq`, `vt_large_refm`, `vt_large_pwr` | 2 each | both subchannels |
| `vt_large_ecc` | 2 | both subchannels. `SUBCH_INDEX` only sets the subchannel bit of the scrub address, and the netlist of subchannel 0 is used for both. |
| `vt_large_qos`, `vt_large_rdret`, `vt_large_init`, `vt_large_actgov`, `vt_large_ecc_log` | 1 each | themselves |

## Checks

The target fails, and never skips, in each of these cases:

- a unit netlist is missing from `$(BUILD)/synth/vt_large_<unit>/netlist.v`,
- a unit netlist's ports differ from the current RTL's black box in name, direction or width (a stale netlist shows up here),
- an instance port is left unconnected or is connected at the wrong width. The only exception is an output that the RTL itself leaves open, which today means `scrub_status` and `scrub_data` of `u_rdret`,
- OpenSTA prints any warning while it reads and links the netlists. A port name that doesn't match only gives a warning at link time,
- the summary is missing a field or has fewer than 20 setup paths.

The unit netlists are not rebuilt by this target, because `vt_sched` alone takes about 90 minutes. After an RTL change, run `make synth-large-<unit>` for the units that changed first.

## Running it

```
make synth-large-top BUILD=<build> SYNTH_CORES=1
```

The reports are placed in `<build>/synth/vt_large_top/`.

| File | Contents |
|---|---|
| `ports.txt` | unit netlists, instances and port counts, and the outputs that the RTL leaves open |
| `sta/summary.txt` | cells, area, RAM macros, setup and hold WNS and TNS, the 20 worst setup paths, run times and OpenSTA's peak memory |
| `sta/units.txt` | cells and area by unit instance |
| `sta/across.txt` | failing setup and hold endpoints by unit, the worst setup slack for every pair of connected units, the 20 worst paths through the worst crossings and the 20 worst hold paths, each with the units it runs through |
| `sta/setup_wc.txt`, `sta/across_wc.txt`, `sta/hold_bc.txt` | full path reports |

A crossing is a leaf input pin whose driver sits in another unit instance or in the glue. Its slack is the worst slack of any path through it, so the table in `across.txt` comes straight from the slacks of the main timing run. We don't use `-through` every unit port for this, because that search took about 20 minutes on the whole build. Nets driven by a top-level port are left out of the crossings, since their input budget is the same as in the unit runs. Note that a path from one unit through glue logic into another counts twice, once into the glue and once out of it.

## Results

These figures come from one run on the unit netlists of the last unit runs. The sched, txq, refm, ecc and pwr netlists are from the subchannel runs, and the others are from the qos, rdret and interface runs. Some of them were synthesized from slightly older RTL, but every port list matches the current RTL.

| Figure | Value |
|---|---:|
| cells | 1,441,004 |
| area | 220,652.6 um^2 |
| RAM macros | 204 |
| glue cells | 620 (80.4 um^2) |
| setup WNS (WC) | -80.6 ps |
| setup TNS (WC) | -1,347.2 ps |
| failing setup endpoints | 41 |
| hold WNS (BC) | -2.3 ps |
| hold TNS (BC) | -4,634.4 ps |
| failing hold endpoints | 2,036 |
| glue elaboration | 90 s |
| glue synthesis | 10 s |
| OpenSTA | 349 s, 6.4 GB peak |

The cells by unit add up to the unit runs' own counts, plus the glue.

### Setup

All 41 failing setup endpoints are in `u_qos`, and every one of the 20 worst paths crosses units. Each starts at `u_regfile.phy_cfg_q[0]` in `u_init` and runs through a `cfg` input of `u_txq`, combinationally to `admit.wq_release_port`, and into `u_qos`, where it ends at a `g_arb[*].u_arb.wq_count` flop. Subchannel 1 gives the worst path (-80.6 ps, 44 cells) and subchannel 0 is next (-68.9 ps). Inside `u_txq` the path contains an inverter that drives 22 loads (88 fF) with a 1.2 ns slew. That is a sizing problem of the unit netlist, not of the stitching.

| Crossing | Worst slack | Failing loads |
|---|---:|---:|
| `u_init` -> `g_subch[1].u_txq` | -80.6 ps | 7 |
| `g_subch[1].u_txq` -> `u_qos` | -80.6 ps | 12 |
| `u_init` -> `g_subch[0].u_txq` | -68.9 ps | 5 |
| `g_subch[0].u_txq` -> `u_qos` | -68.9 ps | 8 |
| `g_subch[1].u_txq` -> `g_subch[1].u_sched` | 41.5 ps | 0 |
| `u_rdret` -> `g_subch[1].u_txq` | 41.5 ps | 0 |
| `g_subch[0].u_txq` -> `g_subch[0].u_sched` | 47.1 ps | 0 |
| `u_rdret` -> `g_subch[0].u_txq` | 47.1 ps | 0 |
| `refm` -> `sched`, both subchannels | 158.7 ps | 0 |

Every other crossing has more than 380 ps of slack.

The failing chain is the same path that the `vt_txq` run reported as its worst (`cfg[2187]` -> `admit.wq_release_port`, -1,595.8 ps). There it had only the 0.5 ns that the budgets leave for a path from an input straight to an output. Whole, `cfg` leaves its flop after about 100 ps and `u_qos` needs about 390 ps after the `u_txq` output, so the path fails by 80.6 ps. The budgets were pessimistic for `vt_sched` too. It reported -430.9 ps on its own, from inputs such as `q.wq_waits_on_read`, while in the whole build every crossing into it has at least 41.5 ps of slack and none of the 20 worst paths ends in it.

### Hold

Hold fails by up to 2.3 ps at BC in three unit instances. In each of them the worst path starts at a flop in another unit that drives the data input of a RAM tile with no logic between.

| Endpoint unit | Failing endpoints | TNS | Driver |
|---|---:|---:|---|
| `g_subch[0].u_txq` | 512 | -1,165.7 ps | `admit[0].data` flops in `u_qos`, into `wdata_in` of `u_wdb.u_adm_ram` |
| `g_subch[1].u_txq` | 512 | -1,165.7 ps | `admit[1].data` flops in `u_qos`, into its own `u_wdb.u_adm_ram` |
| `u_rdret` | 1,012 | -2,303.0 ps | `rdline.data` flops in `u_ecc` (the worst from subchannel 0), into `wdata_in` of the `g_rdq[*].u_rdq.u_line_ram` tiles |

The unit runs didn't see this because every input there arrives 50 ps after the edge. The clocks are ideal and nothing is placed, so this is for the hold fixing after placement to take care of.

## Limits

The run is before placement, like the unit runs. The clocks are ideal and there are no wire loads. Nets between units are not buffered, because each netlist was mapped alone. A net such as `cfg` or the synchronized reset drives loads in every unit from a single cell, which makes its delay pessimistic. The unit netlists are used as they are, so a unit's logic is never optimized across its ports.
