"""Reset value and access rule of every register, addressed through the register header."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_ddr5 import TIMING_NAMES
from tb.vt_model import BUILDS, build_of
from tb.vt_traffic import Bench

# TRAFFIC_EN, INIT_CTRL.START and TIMING_COMMIT.COMMIT start traffic, the init sequence
# or a commit, so the access test writes these registers only within the listed mask.
CTRL_FIELDS = 0x373FF
GUARDED = ("CTRL", "INIT_CTRL", "TIMING_COMMIT")


def register_table(regs, build):
    """(name, offset, access, writable mask, reset) for every register of the build."""
    table = [
        ("ID", regs["ID"], "RO", 0, regs["ID_VALUE"]),
        ("BUILD", regs["BUILD"], "RO", 0, build.build_register),
        ("CTRL", regs["CTRL"], "RW", CTRL_FIELDS & ~regs["CTRL_TRAFFIC_EN"], regs["CTRL_RESET"]),
        ("INIT_CTRL", regs["INIT_CTRL"], "RW", regs["INIT_CTRL_ZQ_EN"], 0),
        ("INT_STATUS", regs["INT_STATUS"], "W1C", 0x3F, 0),
        ("INT_ENABLE", regs["INT_ENABLE"], "RW", 0x3F, 0),
        ("CAPACITY", regs["CAPACITY"], "RW", regs["CAPACITY_MB_MASK"], build.capacity_mb),
        ("TIMING_COMMIT", regs["TIMING_COMMIT"], "RW", 0, 0),
        ("PHY_CFG", regs["PHY_CFG"], "RW", 0xF1F0F, regs["PHY_CFG_RESET"]),
    ]
    for name in TIMING_NAMES:
        mask = 0xFFFF if name in ("T_REFI", "T_REFISB") else 0xFFF
        table.append((name, regs[name], "RW", mask, regs[name + "_RESET"]))

    watermark = build.watermark_high | build.watermark_low << 8
    policy = [
        ("REF_CFG", 0xFF), ("ABO_DRAIN", 0xFFFF), ("ABO_STUCK", 0xFFFF), ("PD_IDLE", 0xFFFF),
        ("SR_IDLE", 0xFFFF), ("ADAPT_IDLE", 0xFFFF), ("AGE_CAP", 0xFFFF),
        ("WR_AGE_CAP", 0xFFFF), ("WATERMARK", 0x3F3F), ("SCHED_CFG", 0xF1F),
        ("EPOCH", 0xFFFFFF), ("ZQ_INTERVAL", 0xFFFFFF), ("SCRUB_INTERVAL", 0xFFFFFF),
        ("CADENCE", 0xFFFF), ("SAFE_ACT_CAP", 0xFF), ("THROTTLE", 0x010FFFFF),
    ]
    for name, mask in policy:
        reset = watermark if name == "WATERMARK" else regs[name + "_RESET"]
        table.append((name, regs[name], "RW", mask, reset))

    qos = [
        ("QOS_QUANTUM", "RW", 0xFFFF, regs["QOS_QUANTUM_RESET"]),
        ("QOS_BYTE_RATE", "RW", 0xFFFF, regs["QOS_BYTE_RATE_RESET"]),
        ("QOS_BYTE_BURST", "RW", 0xFFFF, regs["QOS_BYTE_BURST_RESET"]),
        ("QOS_ACT_RATE", "RW", 0xFFFF, regs["QOS_ACT_RATE_RESET"]),
        ("QOS_ACT_BURST", "RW", 0xFF, regs["QOS_ACT_BURST_RESET"]),
        ("QOS_QCAP", "RW", 0x3F7F, build.qcap_reset),
        ("QOS_ACT_COUNT", "RO", 0, 0),
        ("QOS_ABO_COST", "RO", 0, 0),
        ("THROTTLE_RATE", "RO", 0, 0xFFFF),
    ]
    for port in range(build.ports):
        for name, access, mask, reset in qos:
            table.append((f"{name}({port})", regs[name](port), access, mask, reset))

    ecc = ["ECC_CE_COUNT", "ECC_UE_COUNT", "ECC_CE_ADDR", "ECC_CE_SYND_LO", "ECC_CE_SYND_HI",
           "ECC_UE_ADDR", "ECC_UE_SYND_LO", "ECC_UE_SYND_HI"]
    for subchannel in range(build.subchannels):
        for name in ecc:
            table.append((f"{name}({subchannel})", regs[name](subchannel), "RO", 0, 0))
        table.append((f"ECC_CLEAR({subchannel})", regs["ECC_CLEAR"](subchannel), "W1S", 1, 0))

    table += [
        ("ACTGOV_SEL", regs["ACTGOV_SEL"], "RW", 0x3FF, 0),
        ("ACTGOV_COUNT", regs["ACTGOV_COUNT"], "RO", 0, 0),
        ("ABO_MAX_RANK", regs["ABO_MAX_RANK"], "RO", 0, 0),
        ("ABO_MAX_BANK", regs["ABO_MAX_BANK"], "RO", 0, 0),
        ("ABO_MAX_CLEAR", regs["ABO_MAX_CLEAR"], "W1S", 1, 0),
        ("ABO_COUNT", regs["ABO_COUNT"], "RO", 0, 0),
        ("MRR_DATA", regs["MRR_DATA"], "RO", 0, 0),
    ]
    for index in range(regs["INIT_TABLE_ENTRIES"]):
        table.append((f"INIT_TABLE({index})", regs["INIT_TABLE"](index), "RW", 0xFFFF33, 0))
        table.append((f"INIT_TABLE({index})+4", regs["INIT_TABLE"](index) + 4, "RW", 0xFFFFFF, 0))
    for index in range(regs["ZQ_TABLE_ENTRIES"]):
        table.append((f"ZQ_TABLE({index})", regs["ZQ_TABLE"](index), "RW", 0xFFFF33, 0))
        table.append((f"ZQ_TABLE({index})+4", regs["ZQ_TABLE"](index) + 4, "RW", 0xFFFFFF, 0))
    return table


# Offsets that no register uses in either build; the small build adds its missing ports and subchannel
UNMAPPED = (0x0028, 0x00FC, 0x0170, 0x01FC, 0x0270, 0x0300, 0x0600, 0x08FC, 0x0918,
            0x0A00, 0x1204, 0x1300, 0x2000, 0x8000, 0xFFFC)


async def bring_up_without_init(dut, name):
    """Clocks and resets only: every register still holds its reset value."""
    bench = Bench(dut, name)
    await bench.env.start(seed=1)
    return bench


@cocotb.test()
async def reset_values(dut):
    bench = await bring_up_without_init(dut, "regs-reset")
    env = bench.env
    build = BUILDS[build_of(dut._name)]
    failures = []
    for name, offset, access, mask, reset in register_table(env.regs, build):
        value = await env.reg_read(offset)
        if value != reset:
            failures.append(f"{name} @0x{offset:04x}: 0x{value:08x}, reset 0x{reset:08x}")

    status = await env.reg_read("STATUS")
    expected = env.regs["STATUS_PHY_READY"] if int(dut.phy_ready.value) else 0
    if status != expected:
        failures.append(f"STATUS: 0x{status:08x}, expected 0x{expected:08x} before init")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def access_rules(dut):
    bench = await bring_up_without_init(dut, "regs-access")
    env = bench.env
    build = BUILDS[build_of(dut._name)]
    failures = []

    def expect(name, offset, value, wanted, what):
        if value != wanted:
            failures.append(f"{name} @0x{offset:04x} {what}: 0x{value:08x}, expected 0x{wanted:08x}")

    for name, offset, access, mask, reset in register_table(env.regs, build):
        if access in ("W1C", "W1S"):
            continue
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A):
            written = pattern & mask if name in GUARDED else pattern
            wanted = written & mask if access == "RW" else reset
            await env.reg_write(offset, written)
            expect(name, offset, await env.reg_read(offset), wanted, f"after writing 0x{written:08x}")
        await env.reg_write(offset, reset)
        expect(name, offset, await env.reg_read(offset), reset, "restored")

    # W1S registers read as zero
    for name, offset, access, mask, reset in register_table(env.regs, build):
        if access == "W1S":
            await env.reg_write(offset, 1)
            expect(name, offset, await env.reg_read(offset), 0, "after writing 1")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def byte_strobes(dut):
    bench = await bring_up_without_init(dut, "regs-strobes")
    env = bench.env
    failures = []
    for name in ("AGE_CAP", "EPOCH", "ZQ_INTERVAL", "T_REFI"):
        offset = env.offset(name)
        reset = await env.reg_read(offset)
        for strobe in range(16):
            await env.apb.write(offset, 0xFFFFFFFF, strb=strobe)
            await env.apb.write(offset, 0x00000000, strb=strobe ^ 0xF)
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            value = await env.reg_read(offset)
            # Bytes with the strobe set take ones, the others take zeros, both within the field
            field = {"AGE_CAP": 0xFFFF, "EPOCH": 0xFFFFFF, "ZQ_INTERVAL": 0xFFFFFF,
                     "T_REFI": 0xFFFF}[name]
            if value != lanes & field:
                failures.append(f"{name} pstrb {strobe:04b}: 0x{value:08x}, "
                                f"expected 0x{lanes & field:08x}")
        await env.reg_write(offset, reset)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def unmapped_addresses_give_pslverr(dut):
    bench = await bring_up_without_init(dut, "regs-pslverr")
    env = bench.env
    build = BUILDS[build_of(dut._name)]
    regs = env.regs
    offsets = list(UNMAPPED)
    for port in range(build.ports, 8):
        offsets += [regs["QOS_QUANTUM"](port), regs["QOS_ACT_COUNT"](port), regs["THROTTLE_RATE"](port)]
    for subchannel in range(build.subchannels, 2):
        offsets += [regs["ECC_CE_COUNT"](subchannel), regs["ECC_CLEAR"](subchannel)]
    for offset in offsets:
        await env.apb.read(offset, error_expected=True)
        await env.apb.write(offset, 0xFFFFFFFF, error_expected=True)
    # A mapped register still answers without error afterwards
    assert await env.reg_read("ID") == env.regs["ID_VALUE"]


@cocotb.test()
async def interrupt_status_is_write_one_to_clear(dut):
    bench = await bring_up_without_init(dut, "regs-w1c")
    env = bench.env
    regs = env.regs
    await env.reg_write("INT_ENABLE", regs["INT_INIT_DONE"])
    await bench.init(traffic=False)
    await ClockCycles(dut.clk, 4)

    status = await env.reg_read("INT_STATUS")
    assert status & regs["INT_INIT_DONE"], f"INT_STATUS 0x{status:08x} after init"
    assert int(dut.irq.value) == 1, "irq low with INIT_DONE pending and enabled"

    await env.reg_write("INT_STATUS", 0)
    assert await env.reg_read("INT_STATUS") & regs["INT_INIT_DONE"], "writing 0 cleared INIT_DONE"

    await env.reg_write("INT_STATUS", regs["INT_INIT_DONE"])
    status = await env.reg_read("INT_STATUS")
    assert not status & regs["INT_INIT_DONE"], f"INT_STATUS 0x{status:08x} after W1C"
    await ClockCycles(dut.clk, 4)
    assert int(dut.irq.value) == 0, "irq still high after the status was cleared"

    done = await env.reg_read("STATUS")
    assert done & regs["STATUS_INIT_DONE"] and done & regs["STATUS_DRAM_RESET_N"], (
        f"STATUS 0x{done:08x} after init")
    await env.finish()
