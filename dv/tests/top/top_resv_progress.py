"""Latency-class bank reservations under random shared-line traffic, checked by the scheduler's progress assertion."""

import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from tb.vt_env import CLK_PERIOD_NS, only_on, pause_pattern
from tb.vt_model import LINE_BYTES
from tb.vt_traffic import Bench, Traffic, named_seed

BANKS = ((1, 0), (3, 2), (4, 1), (6, 3), (0, 2), (7, 1))
ROWS = (0x510, 0x7A3, 0x1C6)
LINE_COUNT = 48
REQUESTS = 300
PAUSE = 0.2
DEPTH = 32


class SharedLineTraffic(Traffic):
    """One- and two-line reads and full writes over a line pool that every port shares."""

    def __init__(self, driver, name, lines, **kwargs):
        super().__init__(driver, name, **kwargs)
        self.lines = list(lines)

    def next_request(self):
        line = self.rng.choice(self.lines)
        count = self.rng.choice((1, 2)) if line + LINE_BYTES in self.lines else 1
        if self.rng.random() < 0.4:
            return self.driver.issue_write(line, self.rng.randbytes(count * LINE_BYTES), length=2 * count,
                                           ident=self.ident())
        return self.driver.issue_read(line, length=2 * count, ident=self.ident())


def random_valid(env, seed):
    """Random pauses on AW, W and AR of every port, next to the R and B backpressure."""
    rng = random.Random(seed)
    for master in env.axi:
        for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.read_if.ar_channel):
            channel.set_pause_generator(pause_pattern(rng.getrandbits(32), PAUSE))
    env.set_backpressure(r=PAUSE, b=PAUSE, seed=rng.getrandbits(32))


@cocotb.test()
@only_on("small")
async def reservation_progress_under_shared_lines(dut):
    name = "resv-progress-shared"
    rng = random.Random(named_seed(name))
    bench = Bench(dut, name)
    latency_port = rng.randrange(bench.build.ports)
    await bench.start(ctrl={"LAT_EN": 1, "LAT_PORT": latency_port})
    env = bench.env
    env.watchdog(40000)
    amap = bench.model.map

    pool = [amap.address(bank_group=group, bank=bank, row=row, column=column)
            for group, bank in BANKS for row in ROWS for column in range(8)]
    lines = sorted(rng.sample(pool, LINE_COUNT))
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))
    random_valid(env, rng.getrandbits(32))
    generators = [SharedLineTraffic(bench.ports[port], f"{name}-port{port}", lines, depth=DEPTH)
                  for port in range(bench.build.ports)]
    tasks = [cocotb.start_soon(generator.run(REQUESTS)) for generator in generators]
    try:
        for task in tasks:
            await with_timeout(task, 20000 * CLK_PERIOD_NS, "ns")
    except SimTimeoutError:
        pending = bench.model.outstanding()
        listing = "\n  ".join(f"{request} (issued at cycle {request.issue_cycle})" for request in pending[:8])
        raise AssertionError(f"{name}: LAT_PORT {latency_port}, {len(pending)} requests unanswered at cycle "
                             f"{env.cycle}:\n  {listing}") from None
    env.set_backpressure()
    await bench.finish()
    dut._log.info("%s: LAT_PORT %d, %d requests per port answered by cycle %d", name, latency_port, REQUESTS,
                  env.cycle)
