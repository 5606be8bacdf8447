"""vt_rdret tests: R formatting and order per ID, DECERR and SLVERR beats, R backpressure,
read-modify-write, scrub and MRR routing, error events and RDQ credits."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tests.rdret.rdret_model import (
    DECERR, FIXED, INCR, LINE_BYTES, OKAY, SLVERR, WRAP,
    beat_matches, expected_beats, line_data, split,
)

RDQ_DEPTH = 16
KIND_PORT, KIND_RMW, KIND_SCRUB, KIND_MRR = 0, 1, 2, 3
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORR = 0, 1, 2
CAPACITY = 1 << 24
LINE_ADDR_MASK = (1 << 28) - 1


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def put(value, index, width, x):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((x << (index * width)) & mask)


def line_is_uncorr(line):
    return (line * 7919) % 13 == 5


class Bench:
    """Drives allocation, tags and lines; checks every output against the model."""

    def __init__(self, dut, rng, ready_prob, issue_prob=0.7, extra_kinds=True):
        self.dut = dut
        self.rng = rng
        self.ports = int(dut.NUM_PORTS.value)
        self.subch = int(dut.NUM_SUBCH.value)
        self.rob_depth = int(dut.ROB_DEPTH.value)
        self.ready_prob = ready_prob
        self.issue_prob = issue_prob
        self.extra_kinds = extra_kinds
        self.cycle = 0
        self.segments = [deque() for _ in range(self.ports)]
        self.expected = [dict() for _ in range(self.ports)]
        self.current_id = [None] * self.ports
        self.pending = [[] for _ in range(self.subch)]
        self.returns = [deque() for _ in range(self.subch)]
        self.credits = [RDQ_DEPTH] * self.subch
        self.exp_merge = [deque() for _ in range(self.subch)]
        self.exp_scrub = [deque() for _ in range(self.subch)]
        self.exp_event = [deque() for _ in range(self.subch)]
        self.exp_mrr = deque()
        self.beats_checked = 0
        self.interleaves = 0
        self.resp_seen = set()
        self.conflicts = 0
        self.last_line_id = [None] * self.ports
        self.hold_lines = False

    # Stimulus
    def add_burst(self, port, rid, addr, length, size, burst):
        for seg in split(addr, length, size, burst):
            decerr = seg.line * LINE_BYTES >= CAPACITY
            resp = DECERR if decerr else (SLVERR if line_is_uncorr(seg.line) else OKAY)
            self.segments[port].append((rid, seg, decerr))
            self.expected[port].setdefault(rid, deque()).extend(expected_beats(rid, seg, resp))

    def random_burst(self, port):
        rng = self.rng
        burst = rng.choice([INCR, INCR, WRAP, FIXED])
        size = rng.randrange(6)
        if burst == WRAP:
            length = rng.choice([2, 4, 8, 16])
        elif burst == FIXED:
            length = rng.randrange(1, 17)
        else:
            length = rng.choice([1, 2, 3, 4, 8, 16, rng.randrange(1, 65)])
        if rng.random() < 0.1:
            addr = CAPACITY - rng.randrange(1, 256)
        elif rng.random() < 0.05:
            addr = CAPACITY + rng.randrange(1 << 12)
        else:
            addr = rng.randrange(CAPACITY - 4096)
        if burst == WRAP:
            addr &= ~((1 << size) - 1)
        rid = rng.randrange(4)
        self.add_burst(port, rid, addr, length, size, burst)

    def add_internal(self, subch, kind):
        line = self.rng.randrange(CAPACITY // LINE_BYTES)
        tag = self.rng.randrange(1 << 5)
        self.pending[subch].append((kind, 0, tag, line))

    # One clock cycle, at the falling edge
    def step(self):
        dut = self.dut
        rng = self.rng
        self.cycle += 1

        # Allocation
        ready = int(dut.alloc_ready.value)
        slots = int(dut.alloc_slot.value)
        valid = 0
        fields = {"alloc_id": 0, "alloc_decerr": 0, "alloc_offset": 0,
                  "alloc_size": 0, "alloc_beats": 0, "alloc_last": 0}
        widths = {"alloc_id": 8, "alloc_decerr": 1, "alloc_offset": 6,
                  "alloc_size": 3, "alloc_beats": 7, "alloc_last": 1}
        for n in range(self.ports):
            if not self.segments[n] or rng.random() < 0.1:
                continue
            rid, seg, decerr = self.segments[n][0]
            valid |= 1 << n
            for name, x in (("alloc_id", rid), ("alloc_decerr", int(decerr)),
                            ("alloc_offset", seg.offset), ("alloc_size", seg.size),
                            ("alloc_beats", seg.beats), ("alloc_last", int(seg.last))):
                fields[name] = put(fields[name], n, widths[name], x)
            if (ready >> n) & 1:
                slot = field(slots, n, 6)
                assert slot < self.rob_depth
                self.segments[n].popleft()
                if not decerr:
                    k = seg.line % self.subch
                    self.pending[k].append((KIND_PORT, n, slot, seg.line))
        dut.alloc_valid.value = valid
        for name, x in fields.items():
            getattr(dut, name).value = x

        # R channel
        rvalid = int(dut.rvalid.value)
        rready = 0
        for n in range(self.ports):
            if rng.random() < self.ready_prob:
                rready |= 1 << n
        dut.rready.value = rready
        fire = rvalid & rready
        if fire:
            rid_all = int(dut.rid.value)
            rdata_all = int(dut.rdata.value)
            rresp_all = int(dut.rresp.value)
            rlast_all = int(dut.rlast.value)
            for n in range(self.ports):
                if (fire >> n) & 1:
                    self.check_beat(n, field(rid_all, n, 8), field(rdata_all, n, 256),
                                    field(rresp_all, n, 2), (rlast_all >> n) & 1)

        # Credits back from the queues
        credit = int(dut.credit_return.value)
        for k in range(self.subch):
            if (credit >> k) & 1:
                self.credits[k] += 1
                assert self.credits[k] <= RDQ_DEPTH, f"subch {k}: credit count above depth"

        self.check_side_outputs()
        self.drive_tags_and_lines()

    def check_beat(self, n, rid, rdata, rresp, rlast):
        queue = self.expected[n].get(rid)
        assert queue, f"port {n}: unexpected beat for ID {rid}"
        if self.current_id[n] is not None:
            assert rid == self.current_id[n], (
                f"port {n}: ID {rid} interleaved inside a line of ID {self.current_id[n]}")
        beat = queue.popleft()
        assert rresp == beat.resp, f"port {n} ID {rid} addr {beat.addr:#x}: rresp {rresp} != {beat.resp}"
        assert rlast == int(beat.last), f"port {n} ID {rid} addr {beat.addr:#x}: rlast {rlast}"
        if beat.resp == OKAY:
            ok, lane, got, want = beat_matches(beat, rdata)
            assert ok, (f"port {n} ID {rid} addr {beat.addr:#x} size {beat.size}: "
                        f"lane {lane} {got:#x} != {want:#x}")
        self.resp_seen.add(beat.resp)
        self.beats_checked += 1
        if self.current_id[n] is None:
            previous = self.last_line_id[n]
            if previous is not None and previous != rid and self.expected[n].get(previous):
                self.interleaves += 1
        self.current_id[n] = None if beat.line_end else rid
        if beat.line_end:
            self.last_line_id[n] = rid

    def check_side_outputs(self):
        dut = self.dut
        merge_valid = int(dut.merge_valid.value)
        scrub_valid = int(dut.scrub_valid.value)
        event_valid = int(dut.eccev_valid.value)
        for k in range(self.subch):
            if (merge_valid >> k) & 1:
                assert self.exp_merge[k], f"subch {k}: unexpected merge"
                idx, data, status = self.exp_merge[k].popleft()
                assert field(int(dut.merge_wq_idx.value), k, 5) == idx
                assert field(int(dut.merge_data.value), k, 512) == data
                assert field(int(dut.merge_status.value), k, 2) == status
            if (scrub_valid >> k) & 1:
                assert self.exp_scrub[k], f"subch {k}: unexpected scrub line"
                data, status = self.exp_scrub[k].popleft()
                assert field(int(dut.scrub_data.value), k, 512) == data
                assert field(int(dut.scrub_status.value), k, 2) == status
            if (event_valid >> k) & 1:
                assert self.exp_event[k], f"subch {k}: unexpected error event"
                status, syndrome, addr, kind = self.exp_event[k].popleft()
                assert field(int(dut.eccev_status.value), k, 2) == status
                assert field(int(dut.eccev_syndrome.value), k, 64) == syndrome
                assert field(int(dut.eccev_addr.value), k, 28) == addr
                assert field(int(dut.eccev_kind.value), k, 2) == kind
                assert field(int(dut.eccev_subch.value), k, 1) == k % 2
        if int(dut.mrr_valid.value):
            assert self.exp_mrr, "unexpected MRR data"
            tag, data = self.exp_mrr.popleft()
            assert int(dut.mrr_tag.value) == tag
            assert int(dut.mrr_data.value) == data

    def drive_tags_and_lines(self):
        dut = self.dut
        rng = self.rng
        push = 0
        kinds = ports = tags = addrs = 0
        for k in range(self.subch):
            if self.extra_kinds and rng.random() < 0.03:
                self.add_internal(k, rng.choice([KIND_RMW, KIND_SCRUB, KIND_MRR]))
            if self.pending[k] and self.credits[k] > 0 and rng.random() < self.issue_prob:
                # The scheduler reorders freely across ports and IDs
                index = rng.randrange(len(self.pending[k])) if rng.random() < 0.5 else 0
                kind, port, tag, line = self.pending[k].pop(index)
                self.credits[k] -= 1
                push |= 1 << k
                kinds = put(kinds, k, 2, kind)
                ports = put(ports, k, 3, port)
                tags = put(tags, k, 6, tag)
                addrs = put(addrs, k, 28, line & LINE_ADDR_MASK)
                latency = 8 + 5 * k + rng.randrange(3)
                due = max(self.cycle + latency,
                          self.returns[k][-1][0] + 1 if self.returns[k] else 0)
                self.returns[k].append((due, kind, port, tag, line))
        dut.tag_push.value = push
        dut.tag_kind.value = kinds
        dut.tag_port.value = ports
        dut.tag_tag.value = tags
        dut.tag_addr.value = addrs

        valid = 0
        datas = statuses = syndromes = 0
        for k in range(self.subch):
            if self.hold_lines or not self.returns[k] or self.returns[k][0][0] > self.cycle:
                continue
            _, kind, port, tag, line = self.returns[k].popleft()
            data = line_data(line)
            if kind == KIND_PORT:
                status = ECC_UNCORR if line_is_uncorr(line) else rng.choice([ECC_CLEAN, ECC_CORRECTED])
            else:
                status = rng.choice([ECC_CLEAN, ECC_CORRECTED, ECC_UNCORR])
            syndrome = rng.getrandbits(64)
            valid |= 1 << k
            datas = put(datas, k, 512, data)
            statuses = put(statuses, k, 2, status)
            syndromes = put(syndromes, k, 64, syndrome)
            if kind == KIND_RMW:
                self.exp_merge[k].append((tag & 0x1F, data, status))
            elif kind == KIND_SCRUB:
                # The write queue takes a scrub's line on the merge bus too
                self.exp_merge[k].append((tag & 0x1F, data, status))
                self.exp_scrub[k].append((data, status))
            elif kind == KIND_MRR:
                self.exp_mrr.append((tag, data & 0xFF))
            if kind != KIND_MRR:
                self.exp_event[k].append((status, syndrome, line & LINE_ADDR_MASK, kind))
        dut.line_valid.value = valid
        dut.line_data.value = datas
        dut.line_status.value = statuses
        dut.line_syndrome.value = syndromes

    def idle(self):
        return (not any(self.segments) and not any(q for e in self.expected for q in e.values())
                and not any(self.pending) and not any(self.returns)
                and not any(self.exp_merge) and not any(self.exp_scrub)
                and not any(self.exp_event) and not self.exp_mrr)


async def reset(dut):
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    dut.cfg.value = 0
    for name in ("alloc_valid", "rready", "tag_push", "line_valid", "tag_kind", "tag_port",
                 "tag_tag", "tag_addr", "line_data", "line_status", "line_syndrome",
                 "alloc_id", "alloc_decerr", "alloc_offset", "alloc_size", "alloc_beats",
                 "alloc_last"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_bench(bench, limit):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk)
        bench.step()
        if bench.idle():
            break
    assert bench.idle(), (
        f"not drained after {limit} cycles: "
        f"{sum(len(q) for e in bench.expected for q in e.values())} beats outstanding")
    for k in range(bench.subch):
        assert bench.credits[k] == RDQ_DEPTH, f"subch {k}: {bench.credits[k]} credits at the end"


@cocotb.test()
async def random_traffic(dut):
    """Random bursts on every port with random R backpressure."""
    await reset(dut)
    bench = Bench(dut, random.Random(11), ready_prob=0.6)
    for n in range(bench.ports):
        for _ in range(60):
            bench.random_burst(n)
    await run_bench(bench, 200000)
    dut._log.info("%d beats checked, %d line interleaves between IDs, responses %s",
                  bench.beats_checked, bench.interleaves, sorted(bench.resp_seen))
    assert bench.interleaves > 0, "no interleaving between IDs was exercised"
    assert bench.resp_seen == {OKAY, SLVERR, DECERR}


@cocotb.test()
async def formatting(dut):
    """Narrow, unaligned, WRAP and FIXED bursts on port 0 with R always ready."""
    await reset(dut)
    bench = Bench(dut, random.Random(5), ready_prob=1.0, extra_kinds=False)
    bursts = [
        (1, 0x1000, 1, 5, INCR),
        (1, 0x1003, 8, 2, INCR),
        (1, 0x1011, 40, 0, INCR),
        (1, 0x2018, 4, 3, WRAP),
        (1, 0x2030, 16, 2, WRAP),
        (1, 0x2060, 16, 5, WRAP),
        (1, 0x3005, 4, 1, FIXED),
        (1, 0x3021, 3, 5, FIXED),
        (1, 0x4000, 64, 0, INCR),
        (1, CAPACITY - 64, 4, 5, INCR),
        (1, 0x5010, 2, 4, WRAP),
    ]
    for burst in bursts:
        bench.add_burst(0, *burst)
    await run_bench(bench, 20000)
    assert bench.resp_seen >= {OKAY, DECERR}


@cocotb.test()
async def two_queues_one_port(dut):
    """Lines from every subchannel reach one port in the same cycle, and no queue head waits."""
    await reset(dut)
    bench = Bench(dut, random.Random(7), ready_prob=0.8, issue_prob=1.0, extra_kinds=False)
    for i in range(40):
        bench.add_burst(0, i % 4, 0x8000 + 64 * i, 2, 5, INCR)
    bench.hold_lines = True
    for _ in range(60):
        await FallingEdge(dut.clk)
        bench.step()
    bench.hold_lines = False
    queues = [dut.u_rdret.g_rdq[k].u_rdq for k in range(bench.subch)]
    every = (1 << bench.subch) - 1
    together = 0
    for _ in range(20000):
        await FallingEdge(dut.clk)
        for k, queue in enumerate(queues):
            assert not (int(queue.head_valid.value) and not int(queue.head_exit.value)), (
                f"cycle {bench.cycle}: subch {k} head with a port line was held")
        if int(dut.u_rdret.g_rob[0].line_valid.value) == every:
            together += 1
        bench.step()
        if bench.idle():
            break
    await run_bench(bench, 1000)
    dut._log.info("%d cycles with a line from every queue into port 0", together)
    if bench.subch > 1:
        assert together > 0, "no same-cycle return to one port was exercised"
