"""vt_qos tests: admission integrity, queue space, occupancy caps, byte-rate and ACT
buckets, weighted shares, round-robin order and latency-class priority, against models
written from the admission section of the specification."""

import copy
import math
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

REQ_W = 41
LINE = 64
# Cycles ahead of a whole ACT token that act_token rises (Token buckets)
TOKEN_LEAD = 4


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def put(value, index, width, x):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((x << (index * width)) & mask)


def pack_req(port, write, partial, tag, addr):
    return (port << 38) | (write << 37) | (partial << 36) | ((addr & ((1 << 28) - 1)) << 6) | tag


def unpack_req(x):
    return {"port": (x >> 38) & 7, "write": (x >> 37) & 1, "partial": (x >> 36) & 1,
            "scrub": (x >> 35) & 1, "lat": (x >> 34) & 1,
            "addr": (x >> 6) & ((1 << 28) - 1), "tag": x & 0x3F}


class QosBench:
    def __init__(self, dut, rng, cfg):
        self.dut = dut
        self.rng = rng
        self.ports = int(dut.NUM_PORTS.value)
        self.subch = int(dut.NUM_SUBCH.value)
        self.rq_depth = int(dut.RQ_DEPTH.value)
        self.wq_depth = int(dut.WQ_DEPTH.value)
        self.cfg = cfg
        self.seq = 0
        # Per port, subchannel and direction: queued requests
        self.heads = [[[deque(), deque()] for _ in range(self.subch)] for _ in range(self.ports)]
        self.admit_expect = [deque() for _ in range(self.subch)]
        self.rq = [[] for _ in range(self.subch)]
        self.wq = [[] for _ in range(self.subch)]
        self.grants = [0] * self.ports
        self.order = [[] for _ in range(self.subch)]
        self.bucket = [cfg["byte_burst"][n] for n in range(self.ports)]
        # One clock edge passes between reset release and the first modelled cycle
        self.act_level = [min(cfg["act_rate"][n] / 65536.0, cfg["act_burst"][n])
                          for n in range(self.ports)]
        self.act_total = [0] * self.ports
        self.token_expect = self.tokens_due()
        # Reservation state: ports allowed one and two cycles ago, and per port the
        # subchannel whose turn it is at a single spare token
        self.allowed_1 = [[False] * self.ports for _ in range(self.subch)]
        self.allowed_2 = [[False] * self.ports for _ in range(self.subch)]
        self.turn = [0] * self.ports
        self.units_max = (1 << (4 * self.subch).bit_length()) - 1
        self.pick_prob = 0.0
        self.scrub_pending = [0] * self.subch
        self.scrub_admits = 0
        # Cycles the scrub at the head has been offered, and the waits of admitted scrubs
        self.scrub_age = [0] * self.subch
        self.scrub_waits = [[] for _ in range(self.subch)]
        self.lat_checks = 0
        self.release_prob = 0.5
        self.release_oldest = False
        self.act_prob = 0.0
        # Values the arbiter's copies hold in this cycle, and writes for the next cycle
        self.arb_cfg = copy.deepcopy(cfg)
        self.writes = []
        self.now = 0
        self.in_force = 0
        self.released = [[None, None] for _ in range(self.subch)]
        # Per port, subchannel and direction: cycle the head request arrived at the arbiter
        self.head_since = [[[0, 0] for _ in range(self.subch)] for _ in range(self.ports)]
        self.waits = []

    def write(self, name, value, port=None):
        """A register write that reaches cfg at the start of the next cycle, which the
        arbiter's copies hold one cycle later."""
        self.writes.append((name, value, port))

    def apply_writes(self):
        if not self.writes:
            return
        widths = {"quantum": 16, "byte_rate": 16, "byte_burst": 16, "act_rate": 16,
                  "act_burst": 8, "rq_cap": 7, "wq_cap": 6}
        for name, value, port in self.writes:
            if port is None:
                self.cfg[name] = value
                getattr(self.dut, name).value = value
            else:
                self.cfg[name][port] = value
                v = 0
                for n in range(self.ports):
                    v = put(v, n, widths[name], self.cfg[name][n])
                getattr(self.dut, name).value = v
        self.writes = []
        self.in_force = self.now + 1

    def e_bound(self, n):
        """E_n of the specification with the quanta in force, LAT_EN clear, or None for a
        port whose own quantum is below a line. Another port's turn takes its lines, and one
        cycle if it has none."""
        q = self.arb_cfg["quantum"]
        if q[n] < LINE:
            return None
        c = sum(max(1, (q[m] + 63) // 64) for m in range(self.ports) if m != n)
        return c + 1 if q[n] >= 128 else 2 * c + 1

    def offer(self, port, subch, write):
        self.seq += 1
        tag = self.seq & 0x3F
        addr = self.rng.getrandbits(28)
        data = self.rng.getrandbits(512) if write else 0
        strb = ((1 << 64) - 1) if self.rng.random() < 0.7 else self.rng.getrandbits(64)
        partial = int(write and strb != (1 << 64) - 1)
        if not self.heads[port][subch][write]:
            self.head_since[port][subch][write] = self.now + 1
        self.heads[port][subch][write].append(
            (pack_req(port, write, partial, tag, addr), data, strb if write else 0))

    def keep_backlogged(self, port, writes=True):
        """Keep two reads, and two writes unless told otherwise, waiting at each subchannel."""
        for k in range(self.subch):
            while len(self.heads[port][k][0]) < 2:
                self.offer(port, k, 0)
            while writes and len(self.heads[port][k][1]) < 2:
                self.offer(port, k, 1)

    def tokens_due(self):
        """Ports whose bucket holds a whole ACT token or earns one within TOKEN_LEAD cycles."""
        due = 0
        for n in range(self.ports):
            rate = self.cfg["act_rate"][n] / 65536.0
            if self.cfg["act_burst"][n] >= 1 and self.act_level[n] + TOKEN_LEAD * rate >= 1:
                due |= 1 << n
        return due

    def drive_heads(self):
        dut = self.dut
        rd_valid = wr_valid = 0
        rd_req = wr_req = wr_data = wr_strb = 0
        for n in range(self.ports):
            for k in range(self.subch):
                i = n * self.subch + k
                if self.heads[n][k][0]:
                    rd_valid |= 1 << i
                    rd_req = put(rd_req, i, REQ_W, self.heads[n][k][0][0][0])
                if self.heads[n][k][1]:
                    wr_valid |= 1 << i
                    req, data, strb = self.heads[n][k][1][0]
                    wr_req = put(wr_req, i, REQ_W, req)
                    wr_data = put(wr_data, i, 512, data)
                    wr_strb = put(wr_strb, i, 64, strb)
        dut.rd_valid.value = rd_valid
        dut.rd_req.value = rd_req
        dut.wr_valid.value = wr_valid
        dut.wr_req.value = wr_req
        dut.wr_data.value = wr_data
        dut.wr_strb.value = wr_strb
        scrub_valid = 0
        scrub_req = 0
        for k in range(self.subch):
            if self.scrub_pending[k]:
                scrub_valid |= 1 << k
                scrub_req = put(scrub_req, k, REQ_W, pack_req(0, 1, 1, 0, 0x123))
        dut.scrub_valid.value = scrub_valid
        dut.scrub_req.value = scrub_req

    async def cycle(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.now += 1
        self.arb_cfg = copy.deepcopy(self.cfg)
        self.apply_writes()

        # Admission registered in the previous cycle goes into the queue model now
        admit_valid = int(dut.admit_valid.value)
        admit_req = int(dut.admit_req.value)
        admit_data = int(dut.admit_data.value)
        admit_strb = int(dut.admit_strb.value)
        rq_free = wq_free = 0
        rq_rel = rq_rel_port = wq_rel = wq_rel_port = wq_rel_scrub = 0
        for k in range(self.subch):
            rq_free = put(rq_free, k, 7, self.rq_depth - len(self.rq[k]))
            wq_free = put(wq_free, k, 6, self.wq_depth - len(self.wq[k]))
            if (admit_valid >> k) & 1:
                assert self.admit_expect[k], f"subch {k}: admission without a grant"
                exp_req, exp_data, exp_strb, scrub, exp_lat = self.admit_expect[k].popleft()
                got = unpack_req(field(admit_req, k, REQ_W))
                if scrub:
                    assert got["scrub"] == 1 and got["write"] == 1
                    self.wq[k].append(None)
                else:
                    exp = unpack_req(exp_req)
                    for key in ("port", "write", "partial", "addr", "tag"):
                        assert got[key] == exp[key], f"subch {k}: admitted {key} {got[key]} != {exp[key]}"
                    assert got["lat"] == exp_lat, f"subch {k}: port {exp['port']} admitted with class {got['lat']}"
                    if exp["write"]:
                        assert field(admit_data, k, 512) == exp_data
                        assert field(admit_strb, k, 64) == exp_strb
                        self.wq[k].append(exp["port"])
                    else:
                        self.rq[k].append(exp["port"])
                assert len(self.rq[k]) <= self.rq_depth, f"subch {k}: RQ overfilled"
                assert len(self.wq[k]) <= self.wq_depth, f"subch {k}: WQ overfilled"
            # Releases, one per queue, out of order unless told otherwise
            self.released[k] = [None, None]
            if self.rq[k] and rng.random() < self.release_prob:
                port = self.rq[k].pop(0 if self.release_oldest else rng.randrange(len(self.rq[k])))
                self.released[k][0] = port
                rq_rel |= 1 << k
                rq_rel_port = put(rq_rel_port, k, 3, port)
            if self.wq[k] and rng.random() < self.release_prob:
                port = self.wq[k].pop(0 if self.release_oldest else rng.randrange(len(self.wq[k])))
                self.released[k][1] = port
                wq_rel |= 1 << k
                if port is None:
                    wq_rel_scrub |= 1 << k
                else:
                    wq_rel_port = put(wq_rel_port, k, 3, port)
        dut.rq_free.value = rq_free
        dut.wq_free.value = wq_free
        dut.rq_release.value = rq_rel
        dut.rq_release_port.value = rq_rel_port
        dut.wq_release.value = wq_rel
        dut.wq_release_port.value = wq_rel_port
        dut.wq_release_scrub.value = wq_rel_scrub

        # ACT reports and pick-register ACTs of this cycle
        acts = [0] * self.ports
        act_valid = act_port = pick_act = 0
        for k in range(self.subch):
            if rng.random() < self.act_prob:
                n = rng.randrange(self.ports)
                act_valid |= 1 << k
                act_port = put(act_port, k, 3, n)
                acts[n] += 1
                self.act_total[n] += 1
            if rng.random() < self.pick_prob:
                pick_act |= 1 << k
        dut.act_valid.value = act_valid
        dut.act_port.value = act_port
        dut.pick_act.value = pick_act

        # Hold per subchannel: whole tokens less every ACT that may be past a pick, with
        # a single spare token going to the subchannel whose turn it is
        allowed = [[False] * self.ports for _ in range(self.subch)]
        for n in range(self.ports):
            units = min(max(int(math.floor(self.act_level[n])), 0), self.units_max)
            reserved = acts[n]
            for k in range(self.subch):
                reserved += int(self.allowed_1[k][n]) + int((pick_act >> k) & 1 and self.allowed_2[k][n])
            spare = units - reserved
            for k in range(self.subch):
                allowed[k][n] = spare >= self.subch or (spare >= 1 and self.turn[n] == k)
        self.act_hold_expect = 0
        for k in range(self.subch):
            for n in range(self.ports):
                if not allowed[k][n]:
                    self.act_hold_expect |= 1 << (k * self.ports + n)
        self.allowed_2 = self.allowed_1
        self.allowed_1 = allowed
        for n in range(self.ports):
            if allowed[self.turn[n]][n]:
                self.turn[n] = (self.turn[n] + 1) % self.subch
        token_expect = self.token_expect
        for n in range(self.ports):
            rate = self.cfg["act_rate"][n] / 65536.0
            self.act_level[n] = min(self.act_level[n] + rate, self.cfg["act_burst"][n]) - acts[n]
            self.act_level[n] = max(self.act_level[n], -256.0)
        self.token_expect = self.tokens_due()
        counts = int(dut.act_count.value)
        for n in range(self.ports):
            assert field(counts, n, 32) == self.act_total[n] - acts[n], f"port {n}: act_count"

        self.drive_heads()
        await ReadOnly()
        hold = int(dut.act_hold.value)
        assert hold == self.act_hold_expect, f"act_hold {hold:#x} != model {self.act_hold_expect:#x}"
        token = int(dut.act_token.value)
        for k in range(self.subch):
            assert field(token, k, self.ports) == token_expect, (
                f"act_token of subch {k} {field(token, k, self.ports):#x} != model {token_expect:#x}")

        # Grants of this cycle
        rd_ready = int(dut.rd_ready.value)
        wr_ready = int(dut.wr_ready.value)
        scrub_ready = int(dut.scrub_ready.value)
        granted = [0] * self.ports
        for k in range(self.subch):
            count = 0
            for n in range(self.ports):
                i = n * self.subch + k
                for write, ready in ((0, rd_ready), (1, wr_ready)):
                    if (ready >> i) & 1:
                        assert self.heads[n][k][write], f"port {n}: ready without valid"
                        # The port's entries as the arbiter counts them, releases of this
                        # cycle included, are below the cap in force
                        queue = self.wq[k] if write else self.rq[k]
                        held = queue.count(n) + self.pending_port(k, n, write) + \
                            int(self.released[k][write] == n)
                        cap = self.arb_cfg["wq_cap" if write else "rq_cap"][n]
                        assert held < cap, f"port {n}, subch {k}: granted holding {held} against cap {cap}"
                        req, data, strb = self.heads[n][k][write].popleft()
                        lat = int(bool(self.arb_cfg["lat_en"]) and n == self.arb_cfg["lat_port"])
                        self.admit_expect[k].append((req, data, strb, False, lat))
                        self.waits.append((n, k, write, self.now - max(self.head_since[n][k][write],
                                                                       self.in_force) + 1,
                                           self.e_bound(n)))
                        self.head_since[n][k][write] = self.now + 1
                        count += 1
                        granted[n] += 1
                        self.grants[n] += 1
                        self.order[k].append(n)
            if (scrub_ready >> k) & 1:
                assert self.scrub_pending[k]
                assert count == 0, f"subch {k}: scrub granted beside a port"
                self.scrub_pending[k] -= 1
                self.admit_expect[k].append((0, 0, 0, True, 0))
                self.scrub_admits += 1
                self.scrub_waits[k].append(self.scrub_age[k])
                self.scrub_age[k] = 0
                count += 1
            elif self.scrub_pending[k]:
                self.scrub_age[k] += 1
            assert count <= 1, f"subch {k}: {count} grants in one cycle"

            # Latency-class port: granted whenever it asks with room, tokens ample
            lat = self.arb_cfg["lat_port"]
            if self.arb_cfg["lat_en"] and lat < self.ports and self.cfg["lat_check"]:
                rq_room = (self.rq_depth - len(self.rq[k]) - self.pending_inserts(k, 0)
                           - int(self.released[k][0] is not None) > 0
                           and self.rq[k].count(lat) + self.pending_port(k, lat, 0) + int(self.released[k][0] == lat)
                           < self.arb_cfg["rq_cap"][lat])
                asked = (rd_ready >> (lat * self.subch + k)) & 1 or (wr_ready >> (lat * self.subch + k)) & 1
                lat_rd_waiting = bool(self.heads[lat][k][0]) and not asked
                if lat_rd_waiting and rq_room:
                    raise AssertionError(f"subch {k}: latency port read waited with RQ room")
                self.lat_checks += int(asked)

        # Byte bucket envelope: start full, allow the specified overdraft
        for n in range(self.ports):
            rate = self.cfg["byte_rate"][n] / 256.0
            self.bucket[n] = min(self.bucket[n] + rate, self.cfg["byte_burst"][n]) - LINE * granted[n]
            assert self.bucket[n] >= -LINE * (self.subch - 1) - 1e-6, f"port {n}: byte rate exceeded"

    def pending_inserts(self, k, write):
        return sum(1 for e in self.admit_expect[k] if (e[3] and write) or
                   (not e[3] and unpack_req(e[0])["write"] == write))

    def pending_port(self, k, port, write):
        return sum(1 for e in self.admit_expect[k] if not e[3] and unpack_req(e[0])["port"] == port
                   and unpack_req(e[0])["write"] == write)


def base_cfg(ports, subch):
    return {
        "lat_en": 0, "lat_port": 0, "lat_reserve": 4, "lat_check": False,
        "quantum": [256] * ports, "byte_rate": [0x2000] * ports, "byte_burst": [4096] * ports,
        "act_rate": [0xFFFF] * ports, "act_burst": [32] * ports,
        "rq_cap": [32 if ports > 2 else 16] * ports, "wq_cap": [16 if ports > 2 else 8] * ports,
        "scrub_interval": 4096,
    }


async def start(dut, cfg):
    ports = int(dut.NUM_PORTS.value)
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    dut.lat_en.value = cfg["lat_en"]
    dut.lat_port.value = cfg["lat_port"]
    dut.lat_reserve.value = cfg["lat_reserve"]
    dut.scrub_interval.value = cfg["scrub_interval"]
    for name, width in (("quantum", 16), ("byte_rate", 16), ("byte_burst", 16),
                        ("act_rate", 16), ("act_burst", 8), ("rq_cap", 7), ("wq_cap", 6)):
        v = 0
        for n in range(ports):
            v = put(v, n, width, cfg[name][n])
        getattr(dut, name).value = v
    for name in ("rd_valid", "wr_valid", "rd_req", "wr_req", "wr_data", "wr_strb",
                 "rq_release", "wq_release", "rq_release_port", "wq_release_port",
                 "wq_release_scrub", "act_valid", "act_port", "pick_act", "scrub_valid", "scrub_req"):
        getattr(dut, name).value = 0
    # The queues come out of reset empty
    subch = int(dut.NUM_SUBCH.value)
    dut.rq_free.value = sum(int(dut.RQ_DEPTH.value) << (7 * k) for k in range(subch))
    dut.wq_free.value = sum(int(dut.WQ_DEPTH.value) << (6 * k) for k in range(subch))
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def withdraw_requests(bench):
    """Drop every port's read and write requests that are still waiting."""
    for port in bench.heads:
        for subchannel in port:
            subchannel[0].clear()
            subchannel[1].clear()


async def drain(bench, limit=20000):
    for _ in range(limit):
        await bench.cycle()
        if not any(q for p in bench.heads for s in p for q in s) and not any(bench.admit_expect) \
                and not any(bench.scrub_pending):
            return
    raise AssertionError("requests were not all admitted")


def sizes(dut):
    return int(dut.NUM_PORTS.value), int(dut.NUM_SUBCH.value)


async def open_bench(dut, cfg, rng, release_prob=None):
    await start(dut, cfg)
    bench = QosBench(dut, rng, cfg)
    if release_prob is not None:
        bench.release_prob = release_prob
    return bench


async def backlogged(bench, cycles):
    """Every port kept backlogged for `cycles` cycles."""
    for _ in range(cycles):
        for n in range(bench.ports):
            bench.keep_backlogged(n)
        await bench.cycle()


async def drain_all(bench):
    withdraw_requests(bench)
    await drain(bench)


@cocotb.test()
async def random_mix(dut):
    """Random reads, writes and scrubs with random releases and ACT reports."""
    ports, subch = sizes(dut)
    cfg = base_cfg(ports, subch)
    cfg["act_rate"] = [0x0800 * (n + 1) for n in range(ports)]
    cfg["act_burst"] = [2 + n for n in range(ports)]
    cfg["byte_rate"] = [0x0C00 + 0x0400 * n for n in range(ports)]
    cfg["byte_burst"] = [256 + 64 * n for n in range(ports)]
    rng = random.Random(3)
    bench = await open_bench(dut, cfg, rng)
    bench.act_prob = 0.6
    bench.pick_prob = 0.5
    bench.release_prob = 0.3
    for _ in range(3000):
        for n in range(ports):
            for k in range(subch):
                if rng.random() < 0.25:
                    bench.offer(n, k, int(rng.random() < 0.5))
            if rng.random() < 0.02:
                bench.scrub_pending[rng.randrange(subch)] += 1
        await bench.cycle()
    bench.release_prob = 0.6
    await drain(bench, 60000)
    dut._log.info("grants per port %s, scrubs %d", bench.grants, bench.scrub_admits)
    assert bench.scrub_admits > 0


@cocotb.test()
async def weighted_shares(dut):
    """Backlogged ports with ample tokens share admissions in proportion to their quanta."""
    ports, subch = sizes(dut)
    cfg = base_cfg(ports, subch)
    cfg["quantum"] = [64 * (1 + (n % 4)) for n in range(ports)]
    cfg["byte_rate"] = [0xFFFF] * ports
    cfg["byte_burst"] = [0xFFFF] * ports
    cfg["rq_cap"] = [64] * ports
    cfg["wq_cap"] = [32] * ports
    rng = random.Random(4)
    bench = await open_bench(dut, cfg, rng, 1.0)
    await backlogged(bench, 4000)
    total = sum(bench.grants)
    weights = [1 + (n % 4) for n in range(ports)]
    for n in range(ports):
        share = bench.grants[n] / total
        want = weights[n] / sum(weights)
        assert abs(share - want) < 0.1 * want + 0.005, f"port {n}: share {share:.3f}, expected {want:.3f}"
    dut._log.info("grants per port %s", bench.grants)
    bench.release_prob = 1.0
    await drain_all(bench)


@cocotb.test()
async def latency_priority(dut):
    """The latency-class port is admitted whenever it has a read and RQ room."""
    ports, subch = sizes(dut)
    cfg = base_cfg(ports, subch)
    cfg["lat_en"] = 1
    cfg["lat_port"] = ports - 1
    cfg["lat_check"] = True
    cfg["byte_rate"] = [0x3000] * ports
    cfg["byte_burst"] = [0xFFFF] * ports
    rng = random.Random(5)
    bench = await open_bench(dut, cfg, rng, 0.45)
    for _ in range(3000):
        for n in range(ports):
            if n != cfg["lat_port"]:
                bench.keep_backlogged(n)
                continue
            for k in range(subch):
                if rng.random() < 0.1:
                    bench.offer(n, k, 0)
        await bench.cycle()
    dut._log.info("latency grants %d, grants per port %s", bench.lat_checks, bench.grants)
    assert bench.lat_checks > 50
    withdraw_requests(bench)
    bench.release_prob = 1.0
    await drain(bench)


def rotation(ports, current, eligible):
    """Eligible ports in round-robin order, starting with the one after `current`."""
    return sorted(eligible, key=lambda n: (n - current - 1) % ports)


def drr_grants(ports, quantum, first, eligible, count):
    """Grant sequence of deficit round-robin over ports that never run dry, from `first`'s turn."""
    deficit = [0] * ports
    grants = []
    port = first
    while len(grants) < count:
        deficit[port] += quantum[port]
        while deficit[port] >= LINE and len(grants) < count:
            deficit[port] -= LINE
            grants.append(port)
        port = rotation(ports, port, eligible)[0]
    return grants


def ample_cfg(ports, subch, quantum):
    cfg = base_cfg(ports, subch)
    cfg["quantum"] = quantum
    cfg["byte_rate"] = [0xFFFF] * ports
    cfg["byte_burst"] = [0xFFFF] * ports
    return cfg


@cocotb.test()
async def rotation_after_turn(dut):
    """After one port's turn the next turn goes to the next eligible port above it, wrapping."""
    ports, subch = sizes(dut)
    cfg = ample_cfg(ports, subch, [LINE] * ports)
    bench = await open_bench(dut, cfg, random.Random(6), 1.0)
    if ports > 2:
        cases = [(2, {1, 3}), (5, {2, 4}), (ports - 1, {0, ports - 2}), (0, {ports - 1, 1}),
                 (3, {0, 1, 2, 4, ports - 1}), (1, set(range(ports)) - {1})]
    else:
        cases = [(0, {1}), (1, {0}), (0, {0, 1}), (1, {0, 1})]

    for gap in (0, 6):
        for current, eligible in cases:
            # One line from the current port on every subchannel
            for k in range(subch):
                bench.offer(current, k, 0)
            while any(bench.heads[current][k][0] for k in range(subch)):
                await bench.cycle()
            for _ in range(gap):
                await bench.cycle()

            # One line from each eligible port, offered together
            bench.order = [[] for _ in range(subch)]
            for n in sorted(eligible):
                for k in range(subch):
                    bench.offer(n, k, int(n % 2 == 1))
            await drain(bench)
            want = rotation(ports, current, eligible)
            for k in range(subch):
                assert bench.order[k] == want, \
                    f"subch {k}, after port {current}, gap {gap}: grants {bench.order[k]}, expected {want}"


@cocotb.test()
async def rotation_backlogged(dut):
    """Backlogged ports with mixed quanta are granted in increasing port order, turn by turn."""
    ports, subch = sizes(dut)
    quantum = [LINE * (1 + n % 3) for n in range(ports)]
    eligible = {0, 1, 3, 4, 6} if ports > 2 else {0, 1}
    cfg = ample_cfg(ports, subch, quantum)
    rng = random.Random(7)
    bench = await open_bench(dut, cfg, rng, 1.0)
    for _ in range(1500):
        for n in eligible:
            bench.keep_backlogged(n)
        await bench.cycle()

    # Compare from the first whole turn on
    for k in range(subch):
        order = bench.order[k]
        start_index = next(i for i in range(1, len(order)) if order[i] != order[i - 1])
        seen = order[start_index:]
        want = drr_grants(ports, quantum, seen[0], eligible, len(seen))
        assert len(seen) > 1000, f"subch {k}: only {len(seen)} grants"
        mismatch = next((i for i in range(len(seen)) if seen[i] != want[i]), None)
        assert mismatch is None, (f"subch {k}: grant {mismatch} went to port {seen[mismatch]}, expected "
                                  f"{want[mismatch]} (grants {seen[max(0, mismatch - 8):mismatch + 4]})")
    await drain_all(bench)


@cocotb.test()
async def quanta_below_two_lines(dut):
    """Backlogged reads and writes at quanta of 65 to 127 bytes stay within the admission bound."""
    ports, subch = sizes(dut)
    quantum = [(65, 96, 127)[n % 3] for n in range(ports)]
    cfg = ample_cfg(ports, subch, quantum)
    rng = random.Random(8)
    bench = await open_bench(dut, cfg, rng, 1.0)
    await backlogged(bench, 3000)
    dut._log.info("grants per port %s", bench.grants)

    # Shares follow the quanta
    total = sum(bench.grants)
    for n in range(ports):
        want = total * quantum[n] / sum(quantum)
        assert abs(bench.grants[n] - want) < 0.05 * want + 2, \
            f"port {n}: {bench.grants[n]} grants, expected about {want:.0f}"
    await drain_all(bench)


@cocotb.test()
async def latency_burst_near_line_rate(dut):
    """A full latency bucket of almost 64 KiB at almost a line per cycle holds the other ports back."""
    ports, subch = sizes(dut)
    cfg = ample_cfg(ports, subch, [256] * ports)
    lat = ports - 1
    cfg["lat_en"] = 1
    cfg["lat_port"] = lat
    cfg["lat_check"] = True
    # With this burst and rate a 16-bit bound in the checker wraps to a few hundred cycles
    cfg["byte_rate"][lat] = 0x3FFF
    cfg["byte_burst"][lat] = 0xFF81
    rng = random.Random(9)
    bench = await open_bench(dut, cfg, rng, 1.0)

    # Fill the latency bucket
    for _ in range(1100):
        await bench.cycle()

    # Latency reads against backlogged ports, shorter than the bucket lasts in both subchannels
    for _ in range(600):
        for n in range(ports):
            bench.keep_backlogged(n, writes=n != lat)
        await bench.cycle()
    dut._log.info("latency grants %d, grants per port %s", bench.lat_checks, bench.grants)
    assert bench.lat_checks > 500 * subch

    await drain_all(bench)


@cocotb.test()
async def scrub_overdue_timer(dut):
    """A scrub behind steady port traffic goes exactly SCRUB_INTERVAL cycles after it is offered."""
    ports, subch = sizes(dut)
    cfg = ample_cfg(ports, subch, [256] * ports)
    bench = await open_bench(dut, cfg, random.Random(10), 1.0)
    for interval in (0, 1, 2, 7, 40):
        await Timer(1, unit="ps")
        dut.scrub_interval.value = interval
        bench.scrub_waits = [[] for _ in range(subch)]
        await backlogged(bench, 20)
        for _ in range(4):
            for k in range(subch):
                bench.scrub_pending[k] = 1
            while any(bench.scrub_pending):
                await backlogged(bench, 1)
            await backlogged(bench, 5)
        # The write queue frees an entry every cycle here, so room is never short
        for k in range(subch):
            assert bench.scrub_waits[k] == [max(interval, 1)] * 4, \
                f"subch {k}, SCRUB_INTERVAL {interval}: scrub waits {bench.scrub_waits[k]}"
        # The bound holds for a fixed configuration, so no wait may span the change
        await drain_all(bench)


@cocotb.test()
async def scrub_progress_under_load(dut):
    """Scrubs offered back to back against saturated ports and a slow write queue: every scrub
    goes within SCRUB_INTERVAL cycles plus the time the queue takes to free its entry, and
    the ports keep their shares of the remaining grants."""
    ports, subch = sizes(dut)
    interval = 24
    quantum = [64 * (1 + (n % 4)) for n in range(ports)]
    cfg = ample_cfg(ports, subch, quantum)
    cfg["scrub_interval"] = interval
    cfg["rq_cap"] = [64] * ports
    cfg["wq_cap"] = [32] * ports
    rng = random.Random(11)
    bench = await open_bench(dut, cfg, rng, 0.3)
    # Write queue occupancy in the model, per cycle, to find when room for a scrub came
    free_log = [[] for _ in range(subch)]
    for _ in range(6000):
        for n in range(ports):
            bench.keep_backlogged(n)
        for k in range(subch):
            bench.scrub_pending[k] = 1
            free_log[k].append(bench.wq_depth - len(bench.wq[k]))
        await bench.cycle()
    dut._log.info("grants per port %s, scrubs %d, longest scrub waits %s", bench.grants,
                  bench.scrub_admits, [max(w) for w in bench.scrub_waits])

    for k in range(subch):
        waits = bench.scrub_waits[k]
        assert len(waits) > 6000 // (4 * interval), f"subch {k}: only {len(waits)} scrubs"
        # An overdue scrub needs more than P free entries, and ports that hold entries leave
        # it one more. The model releases an entry in three cycles of ten on average, so the
        # wait past the interval stays short, and it never exceeds the interval by more than
        # the queue time the model allows here.
        assert max(waits) >= interval, f"subch {k}: a scrub went before it was overdue"
        assert max(waits) <= interval + 60, f"subch {k}: scrub waits {sorted(waits)[-8:]}"

    # Shares of the port grants follow the quanta
    total = sum(bench.grants)
    weights = [1 + (n % 4) for n in range(ports)]
    for n in range(ports):
        share = bench.grants[n] / total
        want = weights[n] / sum(weights)
        assert abs(share - want) < 0.1 * want + 0.005, f"port {n}: share {share:.3f}, expected {want:.3f}"

    withdraw_requests(bench)
    bench.scrub_pending = [0] * subch
    bench.release_prob = 1.0
    await drain(bench)


@cocotb.test()
async def scrubs_leave_entry_per_port(dut):
    """Scrubs fill the write queue while no port holds an entry of it, and then every port's
    first write is still admitted at once: the scrubber leaves one entry per port."""
    ports, subch = sizes(dut)
    cfg = ample_cfg(ports, subch, [256] * ports)
    bench = await open_bench(dut, cfg, random.Random(12), 0.0)
    for k in range(subch):
        bench.scrub_pending[k] = bench.wq_depth
    for _ in range(3 * bench.wq_depth):
        await bench.cycle()
    for k in range(subch):
        assert len(bench.wq[k]) == bench.wq_depth - ports, \
            f"subch {k}: scrubs left {bench.wq_depth - len(bench.wq[k])} entries, expected {ports}"

    # One write from every port, into every subchannel, in the same cycle
    for n in range(ports):
        for k in range(subch):
            bench.offer(n, k, 1)
    for _ in range(ports + 1):
        await bench.cycle()
    for n in range(ports):
        for k in range(subch):
            assert not bench.heads[n][k][1], f"port {n}, subch {k}: write not admitted with its reserve"
    bench.scrub_pending = [0] * subch
    bench.release_prob = 1.0
    await drain(bench)


def check_waits(bench, since=0, ports=None):
    """Every admitted request waited at most E_n + 1 cycles, grant cycle included, counted
    from its arrival at the arbiter or from the last write in force, whichever is later."""
    worst = {}
    for n, k, write, wait, bound in bench.waits[since:]:
        if bound is None or ports is not None and n not in ports:
            continue
        assert wait <= bound + 1, f"port {n}, subch {k}, {'write' if write else 'read'}: waited {wait} cycles, bound {bound + 1}"
        worst[n] = max(worst.get(n, 0), wait)
    return worst


async def turn_lengths(bench, port, other, cycles):
    """Grants of `port` in each of its turns on subchannel 0, with the cycle each turn began."""
    turns = []
    previous = None
    for _ in range(cycles):
        seen = len(bench.order[0])
        await bench.cycle()
        for granted in bench.order[0][seen:]:
            if granted == port:
                if previous != port:
                    turns.append([bench.now, 0])
                turns[-1][1] += 1
            previous = granted
        bench.keep_backlogged(port, writes=False)
        bench.keep_backlogged(other, writes=False)
    return turns


@cocotb.test()
async def quantum_write_mid_turn(dut):
    """A quantum written during the port's turn cuts its deficit: port 0 at 512 bytes, one
    line into its turn, is cut to 128 and takes exactly one more line from the cycle the
    write is in force. A raised quantum counts from the port's next turn."""
    ports, subch = sizes(dut)
    quantum = [64] * ports
    quantum[0] = 512
    cfg = ample_cfg(ports, subch, quantum)
    cfg["rq_cap"] = [64] * ports
    bench = await open_bench(dut, cfg, random.Random(13), 1.0)
    for _ in range(40):
        bench.keep_backlogged(0, writes=False)
        bench.keep_backlogged(1, writes=False)
        await bench.cycle()

    # Wait for a turn of port 0 to begin, then write in the next cycle
    for _ in range(3):
        while True:
            seen = len(bench.order[0])
            bench.keep_backlogged(0, writes=False)
            bench.keep_backlogged(1, writes=False)
            await bench.cycle()
            new = bench.order[0][seen:]
            if new == [0] and bench.order[0][-2] == 1:
                break
        bench.write("quantum", 128, 0)
        bench.keep_backlogged(0, writes=False)
        bench.keep_backlogged(1, writes=False)
        await bench.cycle()
        assert bench.order[0][-1] == 0
        # From the cycle in force: one line of the cut deficit, then port 1
        grants = []
        while len(grants) < 2:
            seen = len(bench.order[0])
            bench.keep_backlogged(0, writes=False)
            bench.keep_backlogged(1, writes=False)
            await bench.cycle()
            grants += bench.order[0][seen:]
        assert grants == [0, 1], f"after the cut port 0 took {grants}, expected one more line"
        bench.write("quantum", 512, 0)
        for _ in range(40):
            bench.keep_backlogged(0, writes=False)
            bench.keep_backlogged(1, writes=False)
            await bench.cycle()

    # Raised from 64 to 512: turns of one line until the write, eight lines after it
    bench.write("quantum", 64, 0)
    turns = await turn_lengths(bench, 0, 1, 40)
    bench.write("quantum", 512, 0)
    written = bench.now + 1
    turns = await turn_lengths(bench, 0, 1, 60)
    full = [length for began, length in turns[:-1] if began > written]
    assert full and all(length == 8 for length in full), f"turns after the raise {turns}"
    assert all(length in (1, 8) for _, length in turns[:-1]), f"turns after the raise {turns}"
    await drain_all(bench)


@cocotb.test()
async def quantum_writes_under_load(dut):
    """Quanta written at random under full load: every request is admitted within E_n + 1
    cycles of the quanta in force, counted from its arrival or from the last write."""
    ports, subch = sizes(dut)
    rng = random.Random(14)
    choices = (64, 100, 128, 192, 256, 512)
    cfg = ample_cfg(ports, subch, [rng.choice(choices) for _ in range(ports)])
    cfg["rq_cap"] = [64] * ports
    cfg["wq_cap"] = [32] * ports
    bench = await open_bench(dut, cfg, rng, 1.0)
    writes = 0
    for cycle in range(5000):
        for n in range(ports):
            bench.keep_backlogged(n)
        if rng.random() < 0.03:
            bench.write("quantum", rng.choice(choices), rng.randrange(ports))
            writes += 1
        await bench.cycle()
    worst = check_waits(bench)
    dut._log.info("%d quantum writes, %d grants, worst waits %s", writes, len(bench.waits), worst)
    assert writes > 100 and len(bench.waits) > 4000 * subch
    await drain_all(bench)


@cocotb.test()
async def quantum_zero_and_back_under_load(dut):
    """A port's quantum written to 0 under full load and, 5 to 30 cycles later, to 64 and
    back: from the write of 64 on, every request is admitted within E_n + 1 cycles."""
    ports, subch = sizes(dut)
    rng = random.Random(21)
    quantum = [384 if n % 2 == 0 else 128 for n in range(ports)]
    cfg = ample_cfg(ports, subch, list(quantum))
    cfg["rq_cap"] = [64] * ports
    cfg["wq_cap"] = [32] * ports
    bench = await open_bench(dut, cfg, rng, 1.0)

    for trial in range(40):
        port = trial % ports
        await backlogged(bench, rng.randrange(50, 200))
        bench.write("quantum", 0, port)
        await backlogged(bench, rng.randrange(5, 30))
        bench.write("quantum", 64, port)
        await backlogged(bench, rng.randrange(20, 100))
        bench.write("quantum", quantum[port], port)
    await backlogged(bench, 100)
    worst = check_waits(bench)
    dut._log.info("worst waits %s", worst)
    assert sum(1 for w in bench.waits if w[4] is not None) > 1000
    await drain_all(bench)


@cocotb.test()
async def quanta_below_a_line_under_load(dut):
    """Quanta of 0 and below a line written at random under full load among larger ones:
    every port at a line or more is admitted within E_n + 1 cycles, with one cycle for
    each turn that ends without a grant."""
    ports, subch = sizes(dut)
    rng = random.Random(22)
    choices = (0, 16, 40, 64, 128, 256)
    cfg = ample_cfg(ports, subch, [64 if n == 0 else rng.choice(choices) for n in range(ports)])
    cfg["rq_cap"] = [64] * ports
    cfg["wq_cap"] = [32] * ports
    bench = await open_bench(dut, cfg, rng, 1.0)
    below = 0
    for cycle in range(3000):
        for n in range(ports):
            bench.keep_backlogged(n)
        if rng.random() < 0.02:
            # Port 0 stays at a line or more, so some port is always bounded
            port = rng.randrange(ports)
            bench.write("quantum", rng.choice(choices[3:] if port == 0 else choices), port)
        await bench.cycle()
        below += any(q < LINE for q in bench.arb_cfg["quantum"])
    worst = check_waits(bench)
    counted = sum(1 for w in bench.waits if w[4] is not None)
    dut._log.info("%d cycles with a quantum below a line, %d waits counted, worst %s", below, counted, worst)
    assert below > 1000 and counted > 1000
    await drain_all(bench)


@cocotb.test()
async def byte_bucket_writes_under_load(dut):
    """Byte rates and bursts written at random under load: no port spends more than its
    bucket allows with a level cut to a lowered burst, and every port keeps going."""
    ports, subch = sizes(dut)
    rng = random.Random(15)
    cfg = base_cfg(ports, subch)
    cfg["byte_rate"] = [0x0800 + 0x0400 * n for n in range(ports)]
    cfg["byte_burst"] = [1024] * ports
    bench = await open_bench(dut, cfg, rng, 0.8)
    writes = 0
    for cycle in range(6000):
        for n in range(ports):
            bench.keep_backlogged(n)
        if rng.random() < 0.02:
            n = rng.randrange(ports)
            if rng.random() < 0.5:
                bench.write("byte_rate", rng.choice((0x0100, 0x0800, 0x2000, 0x4000)), n)
            else:
                bench.write("byte_burst", rng.choice((64, 128, 512, 4096)), n)
            writes += 1
        await bench.cycle()

    # Every port gets its rate once the writes stop
    for n in range(ports):
        bench.write("byte_rate", 0x0800, n)
        bench.write("byte_burst", 256, n)
    await backlogged(bench, 100)
    before = list(bench.grants)
    await backlogged(bench, 2000)
    for n in range(ports):
        got = bench.grants[n] - before[n]
        # 8 bytes per cycle for 2000 cycles, 250 lines, less what the queue and the
        # arbitration keep back
        assert 200 <= got <= 250 + 4 + subch, f"port {n}: {got} lines in 2000 cycles at 8 bytes per cycle"
    dut._log.info("%d bucket writes, grants per port %s", writes, bench.grants)
    await drain_all(bench)


@cocotb.test()
async def act_bucket_writes_under_load(dut):
    """ACT rates and bursts written at random while ACTs are reported: every cycle's
    act_hold matches the bucket model with the level cut to a lowered burst."""
    ports, subch = sizes(dut)
    rng = random.Random(16)
    cfg = base_cfg(ports, subch)
    cfg["act_rate"] = [0x0800 * (n + 1) for n in range(ports)]
    cfg["act_burst"] = [4 + n for n in range(ports)]
    bench = await open_bench(dut, cfg, rng)
    bench.act_prob = 0.6
    bench.pick_prob = 0.5
    writes = 0
    for cycle in range(5000):
        for n in range(ports):
            for k in range(subch):
                if rng.random() < 0.1:
                    bench.offer(n, k, int(rng.random() < 0.5))
        if rng.random() < 0.03:
            n = rng.randrange(ports)
            if rng.random() < 0.5:
                bench.write("act_rate", rng.choice((0, 0x0400, 0x2000, 0x8000, 0xFFFF)), n)
            else:
                bench.write("act_burst", rng.choice((0, 1, 2, 8, 32, 255)), n)
            writes += 1
        await bench.cycle()
    dut._log.info("%d ACT bucket writes, ACTs per port %s", writes, bench.act_total)
    assert writes > 100
    bench.act_prob = 0.0
    bench.pick_prob = 0.0
    bench.release_prob = 1.0
    await drain(bench)


@cocotb.test()
async def cap_writes_under_load(dut):
    """Queue caps written at random under load, to values below what a port holds and to
    zero: no port is granted at or above the cap in force, a port above a new cap keeps
    its entries, and every request is admitted once the caps are back."""
    ports, subch = sizes(dut)
    rng = random.Random(17)
    cfg = ample_cfg(ports, subch, [128] * ports)
    bench = await open_bench(dut, cfg, rng, 0.3)
    writes = 0
    above = 0
    for cycle in range(5000):
        for n in range(ports):
            bench.keep_backlogged(n)
        if rng.random() < 0.03:
            n = rng.randrange(ports)
            if rng.random() < 0.5:
                value = rng.choice((0, 1, 2, 4, 16, bench.rq_depth))
                above += int(sum(bench.rq[k].count(n) for k in range(subch)) > value)
                bench.write("rq_cap", value, n)
            else:
                value = rng.choice((0, 1, 2, 4, 8, bench.wq_depth))
                above += int(sum(bench.wq[k].count(n) for k in range(subch)) > value)
                bench.write("wq_cap", value, n)
            writes += 1
        await bench.cycle()
    dut._log.info("%d cap writes, %d below what the port held, grants per port %s", writes, above,
                  bench.grants)
    assert writes > 100 and above > 10
    for n in range(ports):
        bench.write("rq_cap", bench.rq_depth, n)
        bench.write("wq_cap", bench.wq_depth, n)
    withdraw_requests(bench)
    bench.release_prob = 1.0
    await drain(bench)


@cocotb.test()
async def latency_class_writes_under_load(dut):
    """LAT_EN and LAT_PORT written at random under load: each request is admitted with the
    class in force in its grant cycle, and the latency-class port in force is admitted
    whenever it asks with room."""
    ports, subch = sizes(dut)
    rng = random.Random(18)
    cfg = ample_cfg(ports, subch, [256] * ports)
    cfg["lat_check"] = True
    bench = await open_bench(dut, cfg, rng, 0.5)
    writes = 0
    classes = 0
    for cycle in range(5000):
        for n in range(ports):
            if bench.cfg["lat_en"] and n == bench.cfg["lat_port"]:
                for k in range(subch):
                    if rng.random() < 0.2:
                        bench.offer(n, k, 0)
            else:
                bench.keep_backlogged(n)
        if rng.random() < 0.02:
            if rng.random() < 0.4:
                bench.write("lat_en", 1 - bench.cfg["lat_en"])
            elif rng.random() < 0.5:
                bench.write("lat_port", rng.randrange(ports))
            else:
                bench.write("lat_reserve", rng.randrange(8))
            writes += 1
        await bench.cycle()
    classes = bench.lat_checks
    dut._log.info("%d latency-class writes, %d latency grants, grants per port %s", writes, classes,
                  bench.grants)
    assert writes > 50 and classes > 100
    withdraw_requests(bench)
    bench.release_prob = 1.0
    await drain(bench)


@cocotb.test()
async def latency_class_cleared_with_full_queue(dut):
    """The latency-class port fills the read queue, then LAT_EN clears. The other ports send
    a read whenever they hold none of the queue. None is lost or refused for good, and once
    every entry queued when the clear took effect has left, each is admitted within
    E_n + 1 cycles."""
    ports, subch = sizes(dut)
    lat = ports - 1
    cfg = ample_cfg(ports, subch, [256] * ports)
    cfg["lat_en"] = 1
    cfg["lat_port"] = lat
    cfg["rq_cap"] = [64] * ports
    rng = random.Random(19)
    bench = await open_bench(dut, cfg, rng, 0.0)
    bench.release_oldest = True
    for _ in range(3 * bench.rq_depth):
        bench.keep_backlogged(lat, writes=False)
        await bench.cycle()
    for k in range(subch):
        assert len(bench.rq[k]) == bench.rq_depth, f"subch {k}: latency port left {bench.rq_depth - len(bench.rq[k])} entries"

    bench.write("lat_en", 0)
    await bench.cycle()
    queued = [len(bench.rq[k]) + bench.pending_inserts(k, 0) for k in range(subch)]
    bench.release_prob = 1.0
    released = [0] * subch
    restored = [None] * subch
    since = None
    others = set(range(ports)) - {lat}
    for _ in range(3000):
        bench.keep_backlogged(lat, writes=False)
        for n in others:
            for k in range(subch):
                idle = not bench.heads[n][k][0] and not bench.rq[k].count(n) and \
                    not bench.pending_port(k, n, 0)
                if idle and rng.random() < 0.3:
                    bench.offer(n, k, 0)
        await bench.cycle()
        for k in range(subch):
            released[k] += int(bench.released[k][0] is not None)
            if restored[k] is None and released[k] >= queued[k]:
                restored[k] = bench.now
        # Waits count from the cycle the last release reaches the arbiter
        if since is None and all(r is not None for r in restored):
            since = len(bench.waits)
            bench.in_force = bench.now + 1
    assert since is not None
    worst = check_waits(bench, since, others)
    assert len(bench.waits) - since > 200
    for n in others:
        assert worst.get(n, 0) > 0, f"port {n} got no read in after the reserve came back"
    dut._log.info("reserve back in cycles %s, worst waits after it %s", restored, worst)
    await drain_all(bench)


@cocotb.test()
async def scrub_interval_writes(dut):
    """A scrub waiting behind steady traffic goes in the cycle a lowered SCRUB_INTERVAL is in
    force once it has waited that long, and an overdue scrub stays overdue when the interval
    is raised, going as soon as the write queue has room."""
    ports, subch = sizes(dut)
    cfg = ample_cfg(ports, subch, [256] * ports)
    cfg["scrub_interval"] = 300
    bench = await open_bench(dut, cfg, random.Random(20), 1.0)

    # Lowered while waiting
    await backlogged(bench, 20)
    for waited in (40, 9, 3):
        bench.scrub_waits = [[] for _ in range(subch)]
        for k in range(subch):
            bench.scrub_pending[k] = 1
        await backlogged(bench, waited)
        assert all(bench.scrub_pending), "a scrub went while ports were eligible"
        bench.write("scrub_interval", 10)
        await backlogged(bench, 1)
        forced = bench.now + 1
        while any(bench.scrub_pending):
            await backlogged(bench, 1)
        for k in range(subch):
            want = waited + 1 if waited >= 9 else 10
            assert bench.scrub_waits[k] == [want], \
                f"subch {k}: scrub waited {bench.scrub_waits[k]}, expected {want} (in force at {forced})"
        bench.write("scrub_interval", 300)
        await backlogged(bench, 5)

    # Raised while overdue and without room: the scrub goes with the first room
    bench.release_prob = 0.0
    await backlogged(bench, 3 * bench.wq_depth)
    bench.write("scrub_interval", 4)
    await backlogged(bench, 1)
    bench.scrub_waits = [[] for _ in range(subch)]
    for k in range(subch):
        bench.scrub_pending[k] = 1
    await backlogged(bench, 12)
    assert all(bench.scrub_pending), "a scrub went without room"
    bench.write("scrub_interval", 5000)
    await backlogged(bench, 20)
    bench.release_prob = 1.0
    await backlogged(bench, 12)
    assert not any(bench.scrub_pending), "an overdue scrub waited for the raised interval"
    for k in range(subch):
        assert bench.scrub_waits[k][0] < 60, f"subch {k}: scrub waited {bench.scrub_waits[k]}"
    await drain_all(bench)


async def single_token_acts(dut, rate, busy, cycles):
    """ACTs port 0 gets per subchannel in `cycles` cycles with QOS_ACT_BURST 1, where the
    subchannels in `busy` always have a row miss of the port waiting and pick its ACT in
    the cycle after they are allowed it. The others never pick one."""
    ports, subch = sizes(dut)
    dut.act_rate.value = (int(dut.act_rate.value) & ~0xFFFF) | rate
    picks = [set() for _ in range(subch)]
    reports = [set() for _ in range(subch)]
    got = [0] * subch
    for t in range(cycles + 3):
        await FallingEdge(dut.clk)
        dut.pick_act.value = sum(1 << k for k in range(subch) if t in picks[k])
        dut.act_valid.value = sum(1 << k for k in range(subch) if t in reports[k])
        dut.act_port.value = 0
        if any(t in reports[k] for k in range(subch)):
            got = [g + int(t in reports[k]) for k, g in enumerate(got)]
        await ReadOnly()
        hold = int(dut.act_hold.value)
        for k in busy:
            if t < cycles and not (hold >> (k * ports)) & 1:
                picks[k].add(t + 2)
                reports[k].add(t + 3)
    await FallingEdge(dut.clk)
    dut.pick_act.value = 0
    dut.act_valid.value = 0
    return got


@cocotb.test()
async def act_single_token_every_subchannel(dut):
    """With QOS_ACT_BURST 1, every subchannel that has row misses of the port waiting gets
    ACTs, whichever other subchannels are idle, and never more than the tokens earned."""
    ports, subch = sizes(dut)
    cfg = base_cfg(ports, subch)
    cfg["act_burst"] = [1] * ports
    await start(dut, cfg)
    cycles = 2000
    patterns = [{k} for k in range(subch)] + ([set(range(subch))] if subch > 1 else [])
    for rate in (0xFFFF, 0x0625):
        for busy in patterns:
            got = await single_token_acts(dut, rate, busy, cycles)
            earned = 1 + rate * (cycles + 3) / 65536
            dut._log.info("rate %#06x, busy %s: ACTs per subchannel %s", rate, sorted(busy), got)
            assert sum(got) <= earned, f"rate {rate:#x}: {sum(got)} ACTs, {earned:.1f} tokens earned"
            # A waiting subchannel gets a fair part of the tokens, or of the picks the
            # reservations leave room for at a full rate
            share = min(earned, cycles / 8) / (2 * len(busy))
            for k in busy:
                assert got[k] >= share, f"rate {rate:#x}, busy {sorted(busy)}: subch {k} got {got[k]} ACTs"


@cocotb.test()
async def act_token_ahead_of_turn(dut):
    """With QOS_ACT_BURST 1, act_token is the same on every subchannel and rises at least two cycles before
    any subchannel is allowed the port, so a scheduler can be in drain mode when its turn comes. It stays low
    between tokens of a slow rate, and with QOS_ACT_BURST 0 it never rises."""
    ports, subch = sizes(dut)
    cfg = base_cfg(ports, subch)
    cfg["act_burst"] = [1] * (ports - 1) + [0]
    await start(dut, cfg)
    cycles = 1500
    for rate in (0xFFFF, 0x0625, 0x0100):
        dut.act_rate.value = sum(rate << (16 * n) for n in range(ports))
        picks = [set() for _ in range(subch)]
        reports = [set() for _ in range(subch)]
        tokens = []
        early = []
        for t in range(cycles):
            await FallingEdge(dut.clk)
            dut.pick_act.value = sum(1 << k for k in range(subch) if t in picks[k])
            dut.act_valid.value = sum(1 << k for k in range(subch) if t in reports[k])
            dut.act_port.value = 0
            await ReadOnly()
            hold = int(dut.act_hold.value)
            token = int(dut.act_token.value)
            sides = {field(token, k, ports) for k in range(subch)}
            assert len(sides) == 1, f"rate {rate:#x}, cycle {t}: act_token differs between subchannels {sides}"
            tokens.append(token & 1)
            assert not (token >> (ports - 1)) & 1, f"rate {rate:#x}, cycle {t}: act_token with QOS_ACT_BURST 0"
            for k in range(subch):
                if not (hold >> (k * ports)) & 1:
                    if t >= 2 and not (tokens[t - 1] and tokens[t - 2]):
                        early.append((t, k))
                    if t + 3 < cycles:
                        picks[k].add(t + 2)
                        reports[k].add(t + 3)
        await FallingEdge(dut.clk)
        dut.pick_act.value = 0
        dut.act_valid.value = 0
        await FallingEdge(dut.clk)
        share = sum(tokens[100:]) / len(tokens[100:])
        dut._log.info("rate %#06x: act_token high in %.1f%% of the cycles, allowed early %s", rate, 100 * share,
                      early[:4])
        assert not early, f"rate {rate:#x}: port allowed without act_token in the two cycles before: {early[:4]}"
        if rate < 0x1000:
            assert share < 0.5, f"rate {rate:#x}: act_token high in {100 * share:.1f}% of the cycles"
