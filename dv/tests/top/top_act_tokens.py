"""ACT buckets of one token and throttled rates that climb back, seen as ACTs at the device."""

from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from tb.vt_env import only_on
from tb.vt_model import LINE_BYTES
from tb.vt_probe import ColumnWatch
from tb.vt_traffic import Bench, LoopTraffic, answered_within

MISS_ROW = 0x300


def preload_zero(bench, lines):
    for line in lines:
        bench.model.preload(line, bytes(LINE_BYTES))


def miss_lines(bench, subchannel, count, banks=32):
    """Lines that miss in turn: bank by bank, a new row each time a bank comes round again."""
    amap = bench.model.map
    lines = []
    for index in range(count):
        bank = index % banks
        lines.append(amap.address(subchannel=subchannel, bank_group=bank // 4, bank=bank % 4,
                                  row=MISS_ROW + index // banks, column=index % 64))
    return lines


class ActLog:
    """Cycle and subchannel of every ACT the device models execute."""

    def __init__(self, env):
        self.acts = []
        self.watch = ColumnWatch(env, self._seen, rows=True)

    def _seen(self, kind, cycle, key):
        if kind == "ACT":
            self.acts.append((cycle, key[0]))

    def per_subchannel(self, since=0, until=None):
        return Counter(subchannel for cycle, subchannel in self.acts
                       if cycle >= since and (until is None or cycle < until))

    def stop(self):
        self.watch.stop()


async def one_token_bucket(bench, port, rate):
    await bench.env.reg_write(f"QOS_ACT_RATE({port})", rate)
    await bench.env.reg_write(f"QOS_ACT_BURST({port})", 1)
    await ClockCycles(bench.dut.clk, 16)


# Bucket of one ACT

@cocotb.test()
@only_on("large")
async def one_act_token_serves_subchannel_zero(dut):
    name = "act-token-one-subchannel-zero"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(30000)
    port = 0
    await one_token_bucket(bench, port, 0xFFFF)
    lines = miss_lines(bench, 0, 12)
    preload_zero(bench, lines)
    log = ActLog(env)

    start = env.cycle
    for line in lines:
        bench.ports[port].issue_read(line, length=2)
    await answered_within(bench, 3000, "twelve row misses on subchannel 0 with QOS_ACT_BURST 1 and QOS_ACT_RATE 0xFFFF")
    took = env.cycle - start
    log.stop()
    await bench.finish()

    acts = log.per_subchannel()
    dut._log.info("%s: twelve misses answered in %d cycles, ACTs per subchannel %s", name, took, dict(acts))
    assert acts[0] >= len(lines), f"{acts[0]} ACTs on subchannel 0 for {len(lines)} row misses"


# Both subchannels want ACTs all the time. The bucket of one token earns
# 0x0625 / 65536 ACT a cycle (one per 42 cycles), so over the window the port
# gets its rate and each subchannel a fair part of it.

SHARED_RATE = 0x0625
SHARED_WINDOW = 2500
SHARED_WARMUP = 200


@cocotb.test()
@only_on("large")
async def one_act_token_shares_both_subchannels(dut):
    name = "act-token-one-both"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(40000)
    port = 0
    await one_token_bucket(bench, port, SHARED_RATE)
    per_subchannel = [miss_lines(bench, subchannel, 128) for subchannel in range(bench.build.subchannels)]
    lines = [line for pair in zip(*per_subchannel) for line in pair]
    preload_zero(bench, lines)
    log = ActLog(env)

    traffic = LoopTraffic(bench.ports[port], f"{name}-reads", lines, depth=8)
    task = cocotb.start_soon(traffic.run(count=10 ** 6))
    await ClockCycles(dut.clk, SHARED_WARMUP)
    since = env.cycle
    await ClockCycles(dut.clk, SHARED_WINDOW)
    until = env.cycle
    traffic.stop()
    await answered_within(bench, 3000, f"row misses on both subchannels at QOS_ACT_RATE 0x{SHARED_RATE:04x}")
    await task
    log.stop()
    await bench.finish()

    acts = log.per_subchannel(since, until)
    earned = SHARED_RATE * SHARED_WINDOW / 65536
    total = sum(acts.values())
    dut._log.info("%s: %d cycles at rate 0x%04x earn %.1f ACTs, seen %d, per subchannel %s", name,
                  SHARED_WINDOW, SHARED_RATE, earned, total, dict(acts))
    assert total <= earned + 1 + 3 * bench.build.subchannels, f"{total} ACTs, the bucket earned {earned:.1f}"
    assert total >= 0.8 * earned, f"{total} ACTs in {SHARED_WINDOW} cycles, the bucket earned {earned:.1f}"
    for subchannel in range(bench.build.subchannels):
        assert acts[subchannel] >= 0.25 * total, (
            f"subchannel {subchannel} got {acts[subchannel]} of {total} ACTs with misses waiting on both")


# Throttle floor of zero. Two charged ABOs take the throttled rate from
# 0xFFFF to 1 and then 0 with STEP 15. Quiet epochs must bring it back.

THROTTLE_EN = 1 << 24
QUIET_EPOCH = 300
QUIET_EPOCHS = 10
HOT_ACTS = 12

# More misses than the bucket of QOS_ACT_BURST 32 can hold from before the ABOs
MISSES_AFTER = 48


async def wait_recovered(env, device, cycles=4000):
    for _ in range(cycles // 8):
        if all(alert.release is not None and 8 * env.cycle >= alert.release for alert in device.alerts):
            return
        await ClockCycles(env.dut.clk, 8)
    raise AssertionError(f"alerts on subchannel {device.index} not recovered within {cycles} cycles")


@cocotb.test()
@only_on("small")
async def throttle_climbs_from_zero_floor(dut):
    name = "act-token-zero-floor"
    bench = await Bench(dut, name).start()
    env = bench.env
    env.watchdog(40000)
    port = 0
    driver = bench.ports[port]
    amap = bench.model.map
    await env.reg_write("THROTTLE", THROTTLE_EN | 15 << 16)
    limit = (await env.reg_read(f"QOS_ACT_RATE({port})")) & 0xFFFF

    # Hot bank: two rows in turn
    hot = [amap.address(bank_group=2, bank=1, row=row) for row in (0x1A0, 0x2B1)]
    preload_zero(bench, hot)
    for index in range(HOT_ACTS):
        await driver.read(hot[index % 2], length=2)

    # Two ABOs charged to the port
    device = env.dev[amap.decode(hot[0]).subchannel]
    rates = [await env.reg_read(f"THROTTLE_RATE({port})")]
    for _ in range(2):
        device.force_alert()
        await ClockCycles(dut.clk, 2)
        await wait_recovered(env, device)
        await ClockCycles(dut.clk, 16)
        rates.append(await env.reg_read(f"THROTTLE_RATE({port})"))
    throttled_at = env.cycle

    # Quiet epochs, then misses of the port
    await env.reg_write("EPOCH", QUIET_EPOCH)
    await ClockCycles(dut.clk, QUIET_EPOCH * QUIET_EPOCHS + 64)
    climbed = await env.reg_read(f"THROTTLE_RATE({port})")
    dut._log.info("%s: THROTTLE_RATE(%d) %s over two ABOs (throttled at cycle %d), 0x%04x after %d quiet epochs "
                  "of %d cycles", name, port, [f"0x{rate:04x}" for rate in rates], throttled_at, climbed,
                  QUIET_EPOCHS, QUIET_EPOCH)
    misses = miss_lines(bench, 0, MISSES_AFTER)
    preload_zero(bench, misses)
    for line in misses:
        driver.issue_read(line, length=2)
    await answered_within(bench, 3000, (f"row misses of port {port} after {QUIET_EPOCHS} quiet epochs from FLOOR 0, "
                                        f"THROTTLE_RATE 0x{climbed:04x}"))
    await bench.finish()

    assert len(device.alerts) == 2, f"{len(device.alerts)} alerts, two were forced"
    assert climbed == limit, (
        f"THROTTLE_RATE({port}) 0x{climbed:04x} after {QUIET_EPOCHS} quiet epochs from FLOOR 0, "
        f"expected QOS_ACT_RATE 0x{limit:04x}")
