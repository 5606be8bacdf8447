"""Init through the tables, then full-line, burst and narrow accesses on every port."""

import random

import cocotb
from cocotbext.axi import AxiResp

from tb.vt_env import PORT_REGION, DmcEnv


async def pipelined_lines(env, port, seed, count=16):
    """Up to `count` full-line writes in flight on one port, then as many reads."""
    rng = random.Random(seed)
    master = env.axi[port]
    base = port * PORT_REGION + (PORT_REGION >> 1)
    addresses = [base + 64 * line for line in rng.sample(range(1 << 14), count)]
    lines = {address: bytes(rng.getrandbits(8) for _ in range(64)) for address in addresses}

    writes = [cocotb.start_soon(master.write(address, data, awid=n % 4)) for n, (address, data) in enumerate(lines.items())]
    for task in writes:
        assert (await task).resp == AxiResp.OKAY
    reads = [cocotb.start_soon(master.read(address, 64, arid=n % 4)) for n, address in enumerate(addresses)]
    for address, task in zip(addresses, reads):
        response = await task
        assert response.resp == AxiResp.OKAY
        assert response.data == lines[address], f"port {port}: line 0x{address:x} read back wrong"


@cocotb.test()
async def smoke(dut):
    env = DmcEnv(dut)
    env.watchdog(400000)
    await env.start(seed=11)
    await env.init()

    tasks = [cocotb.start_soon(env.traffic(port, 24, seed=100 + port)) for port in range(env.port_count)]
    for task in tasks:
        await task
    tasks = [cocotb.start_soon(pipelined_lines(env, port, seed=200 + port)) for port in range(env.port_count)]
    for task in tasks:
        await task

    await env.finish()
    for k in range(env.subchannel_count):
        assert await env.reg_read(f"ECC_CE_COUNT({k})") == 0
        assert await env.reg_read(f"ECC_UE_COUNT({k})") == 0
    written = sum(phy.lines_written for phy in env.phy)
    assert written > 0, "no write reached the device"
