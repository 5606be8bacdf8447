"""Latency-class reservations: progress of a holder's chain against other hits and writes."""

import random

import cocotb

from queue_model import QueueModel
from sched_tests import Bench
from tests.sched.sched_bench import PORTS, RANKS, RQ_DEPTH, WQ_DEPTH

# Reservation progress: counted cycles between two commands of a holder's chain
RESV_BOUND = 64
# Read lines one port can have queued, from its 32 outstanding reads
READS_OUT = 32
LAT_PORT = 0
OTHER_PORT = 1


class ChainModel(QueueModel):
    """The queue model with promotion inherited along a line's chain: every write in front of a waiting read is
    promoted."""

    def vectors(self):
        v = super().vectors()
        promote = v["wq_promote"]
        for r in (e for e in self.rq if e is not None):
            for p in self.chain(r):
                if p.write:
                    promote |= 1 << p.idx
        v["wq_promote"] = promote
        return v


def chain_bench(dut, **kwargs):
    bench = Bench(dut, **kwargs)
    bench.model = ChainModel(RANKS, RQ_DEPTH, WQ_DEPTH, bench.timing, bench.model.age_cap, bench.model.wr_age_cap)
    bench.model.rng = random.Random(kwargs.get("seed", 1))
    bench.turn.model = bench.model
    return bench


def chain_steps(bench, holder, since):
    """Slot commands of the holder's chain from `since` on: PRE and ACT at its bank, columns of its line."""
    key = (holder.rank, holder.bg, holder.bank)
    steps = [(since, "held")]
    for c, row in bench.rows:
        if c >= since and row[1:4] == key and (row[0] == "PRE" or (row[0] == "ACT" and row[4] == holder.row)):
            steps.append((c, row[0]))
    for c, col, e in bench.cols:
        if c >= since and e is not None and e.line == holder.line:
            steps.append((c, f"{col[0]} {e.name()}"))
            if e is holder:
                break
    steps.sort()
    return [s for s in steps if s[0] <= max(c for c, name in steps if name.endswith(holder.name()))]


def check_progress(bench, holder, since):
    steps = chain_steps(bench, holder, since)
    gaps = [b[0] - a[0] for a, b in zip(steps, steps[1:])]
    bench.dut._log.info("chain of %s: %s, gaps %s", holder.name(), steps, gaps)
    assert max(gaps) <= RESV_BOUND, f"chain of {holder.name()} waited {max(gaps)} cycles: {steps}"


async def stream_hits(bench, lines, until, queued=6, port=LAT_PORT):
    """Keep `queued` latency-class reads to the given lines pending until `until` is served."""
    m = bench.model
    n = 0
    for _ in range(600):
        pending = [e for e in m.rq if e is not None and e.line in lines and e is not until]
        if len(pending) < queued and m.free_slots(False):
            m.insert(False, *lines[n % len(lines)], port=port, lat=port == LAT_PORT)
            n += 1
        await bench.step()
        if until.done:
            return n
    return n


@cocotb.test()
async def missing_holder_closes_row_under_hits(dut):
    """A holder that misses closes the open row and opens its own while younger latency-class reads keep hitting
    the open row; its PRE, ACT and RD each follow within the bound."""
    bench = chain_bench(dut, lat_en=1, lat_port=LAT_PORT)
    await bench.start()
    m = bench.model
    bank = (0, 3, 1)
    m.insert(False, *bank, 5, 63, port=OTHER_PORT)
    await bench.run_until_empty()

    hits = [(*bank, 5, c) for c in range(20)]
    for line in hits[:4]:
        m.insert(False, *line, port=LAT_PORT, lat=True)
    await bench.step(2)
    holder = m.insert(False, *bank, 9, 30, port=LAT_PORT, lat=True)
    since = m.cycle
    await bench.step()
    streamed = await stream_hits(bench, hits, holder)
    assert holder.done, f"holder {holder.name()} not served while {streamed} hits streamed"
    check_progress(bench, holder, since)
    await bench.run_until_empty()


@cocotb.test()
async def holder_write_goes_past_hits(dut):
    """A holder that hits its open row waits on another port's write of its line while younger latency-class
    reads of the rank hit in two other bank groups; the write and then the holder's RD follow within the bound."""
    bench = chain_bench(dut, lat_en=1, lat_port=LAT_PORT)
    await bench.start()
    m = bench.model
    bank, left, right = (0, 2, 1), (0, 4, 0), (0, 5, 2)
    for key in (bank, left, right):
        m.insert(False, *key, 7, 63, port=OTHER_PORT)
    await bench.run_until_empty()

    hits = [(*key, 7, c) for c in range(16) for key in (left, right)]
    for line in hits[:4]:
        m.insert(False, *line, port=LAT_PORT, lat=True)
    await bench.step(2)
    write = m.insert(True, *bank, 7, 12, port=OTHER_PORT)
    await bench.step()
    holder = m.insert(False, *bank, 7, 12, port=LAT_PORT, lat=True)
    since = m.cycle
    await bench.step()
    streamed = await stream_hits(bench, hits, holder)
    assert write.done and holder.done, f"chain {write.name()}, {holder.name()} not served while {streamed} hits " \
        "streamed"
    check_progress(bench, holder, since)
    await bench.run_until_empty()


class Traffic:
    """Ports that send one- and two-line reads and full writes to shared lines.

    Admission takes one line a cycle, the latency-class port first, and the
    second line of a two-line request follows on a later cycle. A port keeps
    at most READS_OUT read lines queued.
    """

    def __init__(self, bench, rng, lines, lat_port, write_share):
        self.bench = bench
        self.rng = rng
        self.lines = lines
        self.lat_port = lat_port
        self.write_share = write_share
        self.pending = {port: [] for port in range(PORTS)}

    def request(self, port):
        rng = self.rng
        write = rng.random() < self.write_share[port]
        line = rng.choice(self.lines)
        lines = [line]
        if not write and rng.random() < 0.5 and line[4] % 2 == 0:
            lines.append(line[:4] + (line[4] + 1,))
        return [(write, line) for line in lines]

    def admit(self):
        rng = self.rng
        m = self.bench.model
        for port, queue in self.pending.items():
            if not queue:
                queue += self.request(port)
        reads = {p: 0 for p in self.pending}
        for e in m.rq:
            if e is not None:
                reads[e.port] += 1
        ready = [p for p, q in self.pending.items()
                 if q and m.free_slots(q[0][0]) and (q[0][0] or reads[p] < READS_OUT) and rng.random() < 0.9]
        if not ready:
            return
        port = self.lat_port if self.lat_port in ready else rng.choice(ready)
        write, line = self.pending[port].pop(0)
        m.insert(write, *line, port=port, lat=not write and port == self.lat_port)


def shared_lines(rng, count=48):
    """Pairs of neighbouring lines over six banks and three rows."""
    banks = [(k % RANKS, 2 * k % 8, k % 4) for k in range(6)]
    lines = set()
    while len(lines) < count:
        bank = rng.choice(banks)
        col = 2 * rng.randrange(30)
        lines.add((*bank, rng.choice((3, 7, 11)), col))
        lines.add((*bank, rng.choice((3, 7, 11)), col + 1))
    return sorted(lines)[:count]


async def random_runs(dut, seed, lat_writes):
    for run in range(3):
        rng = random.Random(seed + run)
        lat_port = rng.randrange(PORTS)
        bench = chain_bench(dut, lat_en=1, lat_port=lat_port, wm_high=12, wm_low=4, seed=run)
        await bench.start()
        share = {p: 0.25 if lat_writes or p != lat_port else 0.0 for p in range(PORTS)}
        traffic = Traffic(bench, rng, shared_lines(rng), lat_port, share)
        # Read data leaves in order, with random stalls
        for _ in range(1500):
            traffic.admit()
            bench.credit_delay = rng.choice((4, 8, 12, 16))
            await bench.step()
        await bench.run_until_empty(limit=4000)
        dut._log.info("run %d, latency-class port %d: %d columns, %d row commands", run, lat_port, len(bench.cols),
                      len(bench.rows))


@cocotb.test()
async def random_shared_lines(dut):
    """Every port sends one- and two-line reads and full writes to 48 shared lines over six banks and three rows,
    with the latency class on a random port; the checker holds every chain to the progress bound."""
    await random_runs(dut, 900, lat_writes=True)


@cocotb.test()
async def random_shared_lines_reading_port(dut):
    """As random_shared_lines, with a latency-class port that only reads, so that its reads keep the column slot
    busy while holders wait on other ports' writes."""
    await random_runs(dut, 950, lat_writes=False)
