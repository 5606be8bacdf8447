"""ZQ table runs whose mask holds ranks in self-refresh or power-down, with one rank kept busy."""

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_probe import ColumnWatch, PortProbe, line_key
from tb.vt_traffic import Bench

# AR handshake to RD on the command slots, large build (issue bound as seen at the ports)
ISSUE_BOUND = 6 + 58 + 1 + 832

# A read still unanswered this long after its AR stops the stimulus
OVERDUE = 2000
SR_IDLE = 256
PD_IDLE = 20
ROW = 0x2A0


class RestBench(Bench):
    """One port reading a single rank one line at a time while the ZQ table runs."""

    def __init__(self, dut, name, port=0):
        super().__init__(dut, name)
        self.port = port
        self.reads = {}
        self.overdue = None

    async def zq_table(self, entries, interval):
        env = self.env
        regs = env.regs
        for index, (command, mask, ma, op, wait) in enumerate(entries):
            word = (regs[f"TBL_CMD_{command}"] | mask << regs["TBL_RANK_MASK_SHIFT"]
                    | ma << regs["TBL_MA_SHIFT"] | op << regs["TBL_OP_SHIFT"])
            await env.reg_write(regs["ZQ_TABLE"](index), word)
            await env.reg_write(regs["ZQ_TABLE"](index) + 4, wait)
        await env.reg_write("ZQ_INTERVAL", interval)
        await env.reg_write("INIT_CTRL", regs["INIT_CTRL_ZQ_EN"])
        self.zq_started = env.cycle

    def _column(self, kind, cycle, key):
        if kind == "RD":
            self.reads.setdefault(key, []).append(cycle)

    async def busy_rank(self, subchannel, rank, cycles):
        """Serial one-line reads of one rank for `cycles` cycles, or until one is overdue."""
        env = self.env
        amap = self.model.map
        probe = PortProbe(self.dut, self.port)
        watch = ColumnWatch(env, self._column)
        driver = self.ports[self.port]
        end = env.cycle + cycles
        index = 0
        while env.cycle < end:
            address = amap.address(subchannel=subchannel, rank=rank, bank_group=index % 8,
                                   bank=(index // 8) % 4, row=ROW, column=index % 64)
            self.model.preload(address, bytes(64))
            request = driver.issue_read(address, ident=index % 4)
            issued = env.cycle
            while not request.done.is_set() and env.cycle - issued < OVERDUE:
                await ClockCycles(self.dut.clk, 8)
            if not request.done.is_set():
                self.overdue = (address, issued)
                break
            index += 1
        watch.stop()
        probe.stop()
        return self.issue_times(probe)

    def issue_times(self, probe):
        """(AR cycle, cycles from AR to RD, address) of every answered read."""
        times = []
        for start, finish, address in probe.read_log:
            key = line_key(self.env, address)
            issued = [cycle for cycle in self.reads.get(key, []) if start <= cycle <= finish]
            times.append((start, issued[0] - start if issued else None, address))
        return times

    async def bounded_finish(self, cycles=OVERDUE):
        """End checks, with the wait for outstanding responses bounded."""
        env = self.env
        mrw = [(device.index, index, [command.cycle for command in rank.mrw_log if command.cycle > self.zq_started])
               for device in env.dev for index, rank in enumerate(device.ranks)]
        self.dut._log.info("ZQ enabled at cycle %d, table MRWs (subchannel, rank, cycles) %s, overdue read %s",
                           self.zq_started, mrw, self.overdue)
        deadline = env.cycle + cycles
        while env.cycle < deadline and any(not request.done.is_set()
                                           for driver in self.ports for request in driver.requests):
            await ClockCycles(self.dut.clk, 16)
        self.model.check_idle()
        env.check()
        await self.finish()


def check_issue(dut, bench, times, what):
    assert times, f"{what}: no read answered"
    worst = max(times, key=lambda entry: -1 if entry[1] is None else entry[1])
    missing = [entry for entry in times if entry[1] is None]
    mrw = [(device.index, index, [command.cycle for command in rank.mrw_log if command.cycle > bench.zq_started])
           for device in bench.env.dev for index, rank in enumerate(device.ranks)]
    dut._log.info("%s: %d reads, worst AR to RD %s cycles (AR at cycle %d), ZQ enabled at cycle %d, "
                  "table MRWs (subchannel, rank, cycles) %s", what, len(times), worst[1], worst[0],
                  bench.zq_started, mrw)
    assert not missing, f"{what}: no RD seen for reads {missing[:4]}"
    assert worst[1] <= ISSUE_BOUND, (
        f"{what}: read with AR at cycle {worst[0]} issued its RD {worst[1]} cycles later, "
        f"issue bound {ISSUE_BOUND}")


@cocotb.test()
@only_on("large")
async def zq_run_with_ranks_in_self_refresh(dut):
    """One MRW to both ranks every 3,000 cycles, rank 0 of subchannel 0 busy, every other rank in self-refresh."""
    name = "zq-rest-self-refresh"
    bench = RestBench(dut, name)
    env = bench.env
    env.watchdog(20_000)
    await bench.start(ctrl={"SR_EN": 1})
    await env.reg_write("SR_IDLE", SR_IDLE)
    await bench.zq_table([("MRW", 3, 0x0B, 0x4B, 0), ("END", 0, 0, 0, 0)], 3000)

    times = await bench.busy_rank(subchannel=0, rank=0, cycles=7000)
    resting = [(device.index, index, rank.mode) for device in env.dev
               for index, rank in enumerate(device.ranks)]
    dut._log.info("rank modes at the end %s, overdue read %s", resting, bench.overdue)
    await bench.bounded_finish()
    check_issue(dut, bench, times, "self-refresh")


@cocotb.test()
@only_on("large")
async def zq_run_with_ranks_in_power_down(dut):
    """MRW and MRR to both ranks, a wait and an MRW to rank 0, rank 1 of subchannel 1 busy, the rest in power-down."""
    name = "zq-rest-power-down"
    bench = RestBench(dut, name)
    env = bench.env
    env.watchdog(20_000)
    await bench.start(ctrl={"PD_EN": 1})
    await env.reg_write("PD_IDLE", PD_IDLE)
    table = [("MRW", 3, 0x0B, 0x21, 0), ("MRR", 3, 0x0B, 0, 0), ("WAIT", 0, 0, 0, 32),
             ("MRW", 1, 0x0C, 0x5A, 0), ("END", 0, 0, 0, 0)]
    await bench.zq_table(table, 2500)

    times = await bench.busy_rank(subchannel=1, rank=1, cycles=6000)
    dut._log.info("overdue read %s", bench.overdue)
    await bench.bounded_finish()
    check_issue(dut, bench, times, "power-down")
