"""Control outputs of the netlist leave reset known, from an all-X start."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb.vt_env import DmcEnv

CHECKED_CYCLES = 200


def control_outputs(dut, env):
    names = ["pready", "irq", "dram_reset_n"]
    for n in range(env.port_count):
        names += [f"s{n}_axi_{name}" for name in ("awready", "wready", "bvalid", "arready", "rvalid")]
    for k in range(env.subchannel_count):
        names += [f"phy{k}_{name}_valid" for name in ("row", "col", "wr")]
    return {name: getattr(dut, name) for name in names}


def unknown(outputs):
    return [name for name, handle in outputs.items() if not handle.value.is_resolvable]


@cocotb.test()
async def reset_known(dut):
    env = DmcEnv(dut)
    outputs = control_outputs(dut, env)
    dut._log.info("checking %d control outputs: %s", len(outputs), " ".join(outputs))
    await env.start(seed=5)

    # Every cycle after both resets are released, with the PHY idle
    for cycle in range(CHECKED_CYCLES):
        await FallingEdge(dut.clk)
        bad = unknown(outputs)
        assert not bad, f"cycle {cycle} after reset: X or Z on {' '.join(bad)}"
    await ClockCycles(dut.clk, 1)
