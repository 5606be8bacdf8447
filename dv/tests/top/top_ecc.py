"""Single-bit errors injected in the device model are corrected and logged, double-bit errors reported."""

import random

import cocotb
from cocotbext.axi import AxiResp

from tb.vt_ddr5 import decode_line, log_address
from tb.vt_env import DmcEnv


async def write_line(env, address, rng):
    data = bytes(rng.getrandbits(8) for _ in range(64))
    response = await env.axi[0].write(address, data)
    assert response.resp == AxiResp.OKAY
    await env.wait_line(address)
    await env.quiet()
    return data


def stored(env, address):
    subchannel, *line = env.locate(address)
    return subchannel, line, env.dev[subchannel].line(*line)


async def expect_log(env, kind, subchannel, count, address, syndrome):
    """Count, first-line address and syndrome of one ECC log class."""
    base = f"ECC_{kind}"
    assert await env.reg_read(f"{base}_COUNT({subchannel})") == count
    logged = await env.reg_read(f"{base}_ADDR({subchannel})")
    expected = env.regs["ECC_ADDR_VALID"] | log_address(*address)
    assert logged == expected, f"{base}_ADDR 0x{logged:08x}, expected 0x{expected:08x}"
    low = await env.reg_read(f"{base}_SYND_LO({subchannel})")
    high = await env.reg_read(f"{base}_SYND_HI({subchannel})")
    assert (high << 32 | low) == syndrome, f"{base} syndrome 0x{high << 32 | low:016x}, expected 0x{syndrome:016x}"


@cocotb.test()
async def single_and_double_bit_errors(dut):
    env = DmcEnv(dut)
    env.watchdog(300000)
    await env.start(seed=21)
    await env.init()
    regs = env.regs
    rng = random.Random(21)
    await env.reg_write("INT_ENABLE", regs["INT_ECC_CE"] | regs["INT_ECC_UE"])

    # Single data bit
    first = 0x40000
    data = await write_line(env, first, rng)
    subchannel, first_line, line = stored(env, first)
    env.inject_error(first, data_bits=[64 * 2 + 5])
    status, syndrome, corrected = decode_line(stored(env, first)[2].data, stored(env, first)[2].ecc)
    assert status == "corrected" and corrected == line.data
    response = await env.axi[0].read(first, 64)
    assert response.resp == AxiResp.OKAY
    assert response.data == data
    await expect_log(env, "CE", subchannel, 1, first_line, syndrome)
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_CE"]
    assert int(dut.irq.value) == 1

    # Check bit of another line: counted, first-line log kept
    second = first + 0x1000
    data_second = await write_line(env, second, rng)
    second_subchannel = env.locate(second)[0]
    env.inject_error(second, check_bits=[(7, 2)])
    response = await env.axi[0].read(second, 64)
    assert response.resp == AxiResp.OKAY and response.data == data_second
    if second_subchannel == subchannel:
        await expect_log(env, "CE", subchannel, 2, first_line, syndrome)
    else:
        await expect_log(env, "CE", second_subchannel, 1, stored(env, second)[1], 0x04 << 56)

    await env.reg_write("INT_STATUS", regs["INT_ECC_CE"])
    assert not await env.reg_read("INT_STATUS") & regs["INT_ECC_CE"]

    # Double bit in one codeword
    third = first + 0x20000
    await write_line(env, third, rng)
    third_subchannel, third_line, _ = stored(env, third)
    env.inject_error(third, data_bits=[64 * 4 + 9, 64 * 4 + 30])
    corrupted = stored(env, third)[2]
    status, third_syndrome, _ = decode_line(corrupted.data, corrupted.ecc)
    assert status == "uncorrectable"
    response = await env.axi[0].read(third, 64)
    assert response.resp == AxiResp.SLVERR, f"read of a double-bit error returned {response.resp}"
    await expect_log(env, "UE", third_subchannel, 1, third_line, third_syndrome)
    assert await env.reg_read("INT_STATUS") & regs["INT_ECC_UE"]

    # A partial write over the bad line is dropped
    response = await env.axi[0].write(third + 8, b"\x55" * 4, size=2)
    assert response.resp == AxiResp.SLVERR, f"partial write over a double-bit error returned {response.resp}"
    await env.quiet()
    assert stored(env, third)[2] is corrupted, "the dropped partial write reached the DRAM"

    # Clear
    for k in range(env.subchannel_count):
        await env.reg_write(f"ECC_CLEAR({k})", 1)
        for name in ("CE_COUNT", "UE_COUNT", "CE_ADDR", "UE_ADDR"):
            assert await env.reg_read(f"ECC_{name}({k})") == 0, f"ECC_{name}({k}) not cleared"

    await env.finish()
