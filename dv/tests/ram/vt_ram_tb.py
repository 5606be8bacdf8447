"""Random reads and writes on vt_ram_1r1w, checked against a byte-wise Python model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge


class RamModel:
    """Byte-enable RAM with a held, synchronous read that returns pre-write data."""

    def __init__(self, width, depth):
        self.width = width
        self.depth = depth
        self.mask = (1 << width) - 1
        self.mem = [0] * depth
        self.rdata = None

    def cycle(self, we, waddr, wdata, wbe, re, raddr):
        if re:
            self.rdata = self.mem[raddr]
        if we:
            bitmask = 0
            for b in range((self.width + 7) // 8):
                if (wbe >> b) & 1:
                    bitmask |= 0xFF << (8 * b)
            bitmask &= self.mask
            self.mem[waddr] = (self.mem[waddr] & ~bitmask) | (wdata & bitmask)


def drive(dut, we=0, waddr=0, wdata=0, wbe=0, re=0, raddr=0):
    dut.we.value = we
    dut.waddr.value = waddr
    dut.wdata.value = wdata
    dut.wbe.value = wbe
    dut.re.value = re
    dut.raddr.value = raddr


@cocotb.test()
async def random_traffic(dut):
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    be_w = (width + 7) // 8
    rng = random.Random(width * 1000 + depth)
    model = RamModel(width, depth)

    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    drive(dut)
    await FallingEdge(dut.clk)

    # Fill every word so reads never return the random initial contents
    for addr in range(depth):
        drive(dut, we=1, waddr=addr, wdata=0, wbe=(1 << be_w) - 1)
        model.cycle(1, addr, 0, (1 << be_w) - 1, 0, 0)
        await FallingEdge(dut.clk)

    # A few hot addresses make read-during-write collisions common
    hot = [0, depth - 1, depth // 2, min(depth - 1, 63), min(depth - 1, 64)]
    checked = 0
    for _ in range(4000):
        def pick():
            return rng.choice(hot) if rng.random() < 0.4 else rng.randrange(depth)

        we = int(rng.random() < 0.6)
        re = int(rng.random() < 0.5)
        waddr = pick()
        raddr = waddr if rng.random() < 0.2 else pick()
        wdata = rng.getrandbits(width)
        wbe = rng.getrandbits(be_w)
        drive(dut, we, waddr, wdata, wbe, re, raddr)
        model.cycle(we, waddr, wdata, wbe, re, raddr)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if model.rdata is not None:
            got = dut.rdata.value
            assert got.is_resolvable, f"rdata has X/Z: {got}"
            assert int(got) == model.rdata, (
                f"rdata {int(got):#x} != model {model.rdata:#x}")
            checked += 1

    # Held output over idle cycles
    drive(dut)
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert int(dut.rdata.value) == model.rdata
    dut._log.info("WIDTH=%d DEPTH=%d: %d reads compared", width, depth, checked)
