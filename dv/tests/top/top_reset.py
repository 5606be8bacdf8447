"""Reset of each clock domain alone, in mid-traffic, and an access in the first cycle after it."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tb.vt_env import ApbAccessDropped
from tb.vt_model import LINE_BYTES, Resp
from tb.vt_traffic import Bench, RandomTraffic, fill_lines, named_seed

READY_SIGNALS = ("awready", "wready", "arready")
VALID_SIGNALS = ("bvalid", "rvalid")


def port_signal(dut, port, name):
    return getattr(dut, f"s{port}_axi_{name}")


def high_outputs(dut, ports, names):
    """Names of the listed port outputs that are high now."""
    return [f"s{port}_axi_{name}" for port in range(ports) for name in names
            if int(port_signal(dut, port, name).value)]


def traffic_lines(bench, port):
    amap = bench.model.map
    return sorted({amap.address(subchannel=line % bench.build.subchannels,
                                bank_group=line % 8, bank=(line // 8) % 4,
                                row=0x100 + port, column=line % 64)
                   for line in range(48)})


async def first_handshake(dut, port, channel):
    """Cycles until the first VALID and READY on a port's AW or AR channel."""
    valid = port_signal(dut, port, f"{channel}valid")
    ready = port_signal(dut, port, f"{channel}ready")
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        if int(valid.value) and int(ready.value):
            return cycles


class ReadyWatch:
    """Records every AXI READY or VALID output seen high until stopped."""

    def __init__(self, dut, ports):
        self.dut = dut
        self.ports = ports
        self.seen = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.dut.clk)
            for name in high_outputs(self.dut, self.ports, READY_SIGNALS + VALID_SIGNALS):
                self.seen.append((self.dut.rst_n.value, name))

    def stop(self):
        self.task.cancel()


async def start_traffic(bench, name):
    generators = []
    for port in range(bench.build.ports):
        lines = traffic_lines(bench, port)
        await fill_lines(bench.ports[port], lines, f"{name}-fill-{port}")
        generators.append(RandomTraffic(bench.ports[port], f"{name}-port{port}", lines,
                                        depth=8, ids=4))
    tasks = [cocotb.start_soon(g.run(count=100000)) for g in generators]
    return generators, tasks


@cocotb.test()
async def clk_reset_in_mid_traffic(dut):
    bench = await Bench(dut, "reset-clk").start()
    env = bench.env
    env.watchdog(300000)
    ports = bench.build.ports
    env.set_backpressure(r=0.2, b=0.2, seed=named_seed("reset-clk-bp"))
    await env.reg_write("AGE_CAP", 300)
    generators, tasks = await start_traffic(bench, "reset-clk")
    await ClockCycles(dut.clk, 3000)

    # Domain reset alone, with a register read started while it is held
    for generator in generators:
        generator.stop()
    reset = cocotb.start_soon(env.clk_reset(24))
    await ClockCycles(dut.clk, 4)
    bench.ports.abandon()
    bench.model.forget_memory()
    watch = ReadyWatch(dut, ports)
    held_read = cocotb.start_soon(env.reg_read("AGE_CAP"))
    for _ in range(12):
        await FallingEdge(dut.clk)
        assert int(dut.dram_reset_n.value) == 0, "dram_reset_n high during clk reset"
    await reset
    for task in tasks:
        await task
    value = await held_read
    assert value == env.regs["AGE_CAP_RESET"], f"AGE_CAP read during reset gave {value}"

    # Nothing is accepted until software enables traffic again, even with requests waiting
    assert int(dut.dram_reset_n.value) == 0, "dram_reset_n released before the init sequence"
    await bench.init(traffic=False)
    assert int(dut.dram_reset_n.value) == 1, "dram_reset_n still low after init"
    driver = bench.ports[0]
    line = traffic_lines(bench, 0)[0]
    write = driver.issue_write(line, bytes(range(LINE_BYTES)), length=2, ident=1)
    read = bench.ports[ports - 1].issue_read(line + 2 * LINE_BYTES, length=2, ident=2)
    await ClockCycles(dut.clk, 64)
    watch.stop()
    assert not watch.seen, f"high between clk reset and TRAFFIC_EN: {watch.seen[:8]}"

    # The waiting requests go in the first cycles after enable
    handshake = cocotb.start_soon(first_handshake(dut, 0, "aw"))
    await env.reg_write("CTRL", env.ctrl_value(None, traffic=True))
    await ClockCycles(dut.clk, 4)
    assert handshake.done(), "AW waiting at enable was not taken within four cycles of the write"
    dut._log.info("AW taken %d cycles after the CTRL write started", handshake.result())
    await write.wait()
    await read.wait()
    assert write.response == Resp.OKAY and not write.dropped, f"write after reset: {write.response!r}"
    await driver.read(line, length=2)

    # Traffic runs normally against the fresh DRAM
    generators, tasks = await start_traffic(bench, "reset-clk-after")
    await ClockCycles(dut.clk, 3000)
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    await bench.finish()


@cocotb.test()
async def pclk_reset_in_mid_traffic(dut):
    bench = await Bench(dut, "reset-pclk").start()
    env = bench.env
    env.watchdog(300000)
    env.set_backpressure(r=0.2, b=0.2, seed=named_seed("reset-pclk-bp"))
    await env.reg_write("AGE_CAP", 300)
    generators, tasks = await start_traffic(bench, "reset-pclk")
    await ClockCycles(dut.clk, 2000)

    # An access in flight when presetn falls is dropped; traffic goes on
    async def read_in_flight():
        try:
            return await env.reg_read("AGE_CAP")
        except ApbAccessDropped:
            return None

    for round_number in range(4):
        in_flight = cocotb.start_soon(read_in_flight())
        await ClockCycles(dut.pclk, 1 + round_number)
        await env.pclk_reset(4 + round_number)
        value = await env.reg_read("ID")
        assert value == env.regs["ID_VALUE"], f"ID read right after pclk reset gave 0x{value:08x}"
        dropped = await in_flight
        assert dropped in (None, 300), f"AGE_CAP read across pclk reset gave {dropped}"
        await ClockCycles(dut.clk, 500)

    assert await env.reg_read("AGE_CAP") == 300, "pclk reset changed a register"
    control = await env.reg_read("CTRL")
    assert control & env.regs["CTRL_TRAFFIC_EN"], f"CTRL 0x{control:08x} after pclk reset"
    await ClockCycles(dut.clk, 2000)
    for generator in generators:
        generator.stop()
    for task in tasks:
        await task
    await bench.finish()
