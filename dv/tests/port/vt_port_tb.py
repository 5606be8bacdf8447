"""vt_port against the reference model: line requests, descriptors, B responses and limits."""

import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiBurstType, AxiWriteBus, AxiMasterWrite
from cocotbext.axi.axi_channels import (AxiARBus, AxiARMonitor, AxiARSource, AxiAWBus,
                                        AxiAWMonitor, AxiAWSource, AxiBBus, AxiBMonitor, AxiBSink,
                                        AxiWBus, AxiWMonitor, AxiWSource)

from tests.port.port_model import (DECERR, FIXED, INCR, LINE, OKAY, SLVERR, WRAP, AddressMap,
                                   read_segments, write_lines)

BUILD = os.environ.get("VT_PORT_BUILD", "large")
NUM_SUBCH = 2 if BUILD == "large" else 1
PORT_INDEX = 3
BUILD_CAPACITY_MB = 32768 if BUILD == "large" else 8192
REQ_BITS = 41
ROB_SLOTS = 64
MAX_READS = 32
MAX_WRITES = 16


def unpack_req(value):
    return {
        "tag": value & 0x3F, "col": (value >> 6) & 0x3F, "row": (value >> 12) & 0xFFFF,
        "bank": (value >> 28) & 0x3, "bg": (value >> 30) & 0x7, "rank": (value >> 33) & 0x1,
        "lat_class": (value >> 34) & 1, "scrub": (value >> 35) & 1, "partial": (value >> 36) & 1,
        "write": (value >> 37) & 1, "port": (value >> 38) & 0x7,
    }


def pick(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


class PortBench:
    def __init__(self, dut, hash_en=False, capacity_mb=BUILD_CAPACITY_MB, lat=False, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.map = AddressMap(BUILD)
        self.hash_en = hash_en
        self.capacity_mb = capacity_mb
        self.lat = lat
        self.ready_rate = 0.7
        self.alloc_rate = 0.7
        self.hold_done = False
        self.hold_commit = False
        self.commit_error = lambda line: False
        self.allocs = []
        self.rd_lines = [[] for _ in range(NUM_SUBCH)]
        self.wr_lines = [[] for _ in range(NUM_SUBCH)]
        self.commit_queue = [[] for _ in range(NUM_SUBCH)]
        self.done_pending = 0
        self.slot = 0
        self.cycle = 0

    async def start(self, use_master=False):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        dut.rst_n.value = 0
        dut.traffic_en.value = 0
        dut.hash_en.value = int(self.hash_en)
        dut.lat_en.value = int(self.lat)
        dut.lat_port.value = PORT_INDEX
        dut.capacity_mb.value = self.capacity_mb
        dut.rd_ready.value = 0
        dut.wr_ready.value = 0
        dut.alloc_ready.value = 0
        dut.alloc_slot.value = 0
        dut.commit_valid.value = 0
        dut.commit_port.value = 0
        dut.commit_tag.value = 0
        dut.commit_err.value = 0
        dut.rd_burst_done.value = 0
        dut.s_axi_awlock.value = 0
        dut.s_axi_arlock.value = 0
        dut.s_axi_bready.value = 0
        if use_master:
            self.master = AxiMasterWrite(AxiWriteBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                                         reset_active_level=False)
        else:
            self.aw = AxiAWSource(AxiAWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
            self.w = AxiWSource(AxiWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
            self.b = AxiBSink(AxiBBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.ar = AxiARSource(AxiARBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.aw_mon = AxiAWMonitor(AxiAWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.w_mon = AxiWMonitor(AxiWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.ar_mon = AxiARMonitor(AxiARBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.b_mon = AxiBMonitor(AxiBBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
        self.b_log = []
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        for _ in range(4):
            await RisingEdge(dut.clk)
            assert not int(dut.s_axi_awready.value), "AWREADY with traffic disabled"
            assert not int(dut.s_axi_wready.value), "WREADY with traffic disabled"
            assert not int(dut.s_axi_arready.value), "ARREADY with traffic disabled"
        dut.traffic_en.value = 1
        cocotb.start_soon(self.responder())
        cocotb.start_soon(self.b_collector())

    async def b_collector(self):
        while True:
            b = await self.b_mon.recv()
            self.b_log.append((int(b.bid), int(b.bresp)))

    def random_pause(self, rate):
        while True:
            yield self.rng.random() > rate

    async def responder(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.alloc_valid.value) and int(dut.alloc_ready.value):
                self.allocs.append({
                    "id": int(dut.alloc_id.value), "decerr": int(dut.alloc_decerr.value),
                    "offset": int(dut.alloc_offset.value), "size": int(dut.alloc_size.value),
                    "beats": int(dut.alloc_beats.value), "last": int(dut.alloc_last.value),
                    "slot": self.slot})
                self.slot = (self.slot + 1) % ROB_SLOTS
                if int(dut.alloc_last.value):
                    self.done_pending += 1
            rd_valid = int(dut.rd_valid.value)
            rd_ready = int(dut.rd_ready.value)
            wr_valid = int(dut.wr_valid.value)
            wr_ready = int(dut.wr_ready.value)
            rd_req = int(dut.rd_req.value)
            wr_req = int(dut.wr_req.value)
            for s in range(NUM_SUBCH):
                if (rd_valid >> s) & (rd_ready >> s) & 1:
                    self.rd_lines[s].append(unpack_req(pick(rd_req, s, REQ_BITS)))
                if (wr_valid >> s) & (wr_ready >> s) & 1:
                    req = unpack_req(pick(wr_req, s, REQ_BITS))
                    req["strb"] = pick(int(dut.wr_strb.value), s, LINE)
                    req["data"] = pick(int(dut.wr_data.value), s, LINE * 8)
                    self.wr_lines[s].append(req)
                    if req["partial"]:
                        delay = self.cycle + self.rng.randint(1, 20)
                        self.commit_queue[s].append([delay, req])

            await RisingEdge(dut.clk)
            dut.alloc_ready.value = int(self.rng.random() < self.alloc_rate)
            dut.alloc_slot.value = self.slot
            dut.rd_ready.value = sum(int(self.rng.random() < self.ready_rate) << s
                                     for s in range(NUM_SUBCH))
            dut.wr_ready.value = sum(int(self.rng.random() < self.ready_rate) << s
                                     for s in range(NUM_SUBCH))
            valid = port = tag = err = 0
            for s in range(NUM_SUBCH):
                queue = self.commit_queue[s]
                if queue and queue[0][0] <= self.cycle and not self.hold_commit:
                    _, req = queue.pop(0)
                    line = self.line_of(req, s)
                    valid |= 1 << s
                    port |= req["port"] << (3 * s)
                    tag |= req["tag"] << (6 * s)
                    err |= int(self.commit_error(line)) << s
                elif self.rng.random() < 0.1:
                    # Another port's commit on the same interface must be ignored
                    valid |= 1 << s
                    port |= ((PORT_INDEX + self.rng.randint(1, 7)) % 8) << (3 * s)
                    tag |= self.rng.randint(0, 15) << (6 * s)
                    err |= self.rng.randint(0, 1) << s
            dut.commit_valid.value = valid
            dut.commit_port.value = port
            dut.commit_tag.value = tag
            dut.commit_err.value = err
            done = self.done_pending > 0 and not self.hold_done and self.rng.random() < 0.5
            if done:
                self.done_pending -= 1
            dut.rd_burst_done.value = int(done)

    def line_of(self, req, subch):
        """Key of a line request, to find the expected line that matches it."""
        return (subch, req["rank"], req["bg"], req["bank"], req["row"], req["col"])

    def expected_fields(self, addr):
        fields = self.map.decode(addr, self.hash_en)
        return fields["subch"], (fields["subch"], fields["rank"], fields["bg"], fields["bank"],
                                 fields["row"], fields["col"])

    # Stimulus
    def send_write(self, addr, beats, size, burst, wid, data_beats, lock=0):
        aw = self.aw._transaction_obj()
        aw.awid = wid
        aw.awaddr = addr
        aw.awlen = beats - 1
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        self.aw.send_nowait(aw)
        for index, (data, strb) in enumerate(data_beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == beats - 1)
            self.w.send_nowait(w)

    def send_read(self, addr, beats, size, burst, rid, lock=0):
        ar = self.ar._transaction_obj()
        ar.arid = rid
        ar.araddr = addr
        ar.arlen = beats - 1
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        self.ar.send_nowait(ar)

    def random_beats(self, beats, full_rate=0.5):
        out = []
        for _ in range(beats):
            data = self.rng.getrandbits(256)
            roll = self.rng.random()
            if roll < full_rate:
                strb = (1 << 32) - 1
            elif roll < full_rate + 0.1:
                strb = 0
            else:
                strb = self.rng.getrandbits(32)
            out.append((data, strb))
        return out

    # Collected bus traffic
    def drain_monitor(self, monitor):
        items = []
        while not monitor.empty():
            items.append(monitor.recv_nowait())
        return items

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def finish(self, reads, writes, limit=200000):
        """Wait for every burst and compare all traffic with the model."""
        expected_allocs = sum(len(read_segments(*r)) for r in reads)
        await self.wait_for(lambda: len(self.allocs) >= expected_allocs and
                            len(self.b_log) >= writes, limit, "descriptors and B responses")
        await ClockCycles(self.dut.clk, 50)
        self.check_reads()
        self.check_writes()
        partial = sum(r["partial"] for lines in self.wr_lines for r in lines)
        self.dut._log.info(
            "checked %d descriptors (%d DECERR), %d read lines, %d write lines (%d partial), %d B",
            len(self.allocs), sum(a["decerr"] for a in self.allocs),
            sum(map(len, self.rd_lines)), sum(map(len, self.wr_lines)), partial, len(self.b_log))
        self.dut._log.info("B responses: %d OKAY, %d SLVERR, %d DECERR",
                           *(sum(resp == code for _, resp in self.b_log)
                             for code in (OKAY, SLVERR, DECERR)))

    def check_reads(self):
        ars = self.drain_monitor(self.ar_mon)
        expected = []
        for ar in ars:
            addr, beats, size, burst = int(ar.araddr), int(ar.arlen) + 1, int(ar.arsize), int(ar.arburst)
            for segment in read_segments(addr, beats, size, burst):
                expected.append({"id": int(ar.arid), "addr": segment["addr"],
                                 "decerr": int(self.map.decerr(segment["addr"], self.capacity_mb)),
                                 "offset": segment["offset"], "size": size,
                                 "beats": segment["beats"], "last": int(segment["last"])})
        assert len(self.allocs) == len(expected), \
            f"{len(self.allocs)} descriptors, expected {len(expected)}"
        per_subch = [[] for _ in range(NUM_SUBCH)]
        for index, (got, want) in enumerate(zip(self.allocs, expected)):
            for key in ("id", "decerr", "offset", "size", "beats", "last"):
                assert got[key] == want[key], \
                    f"descriptor {index} {key}: got {got[key]}, expected {want[key]} ({want})"
            if not want["decerr"]:
                subch, fields = self.expected_fields(want["addr"])
                per_subch[subch].append((fields, got["slot"], want["addr"]))
        for s in range(NUM_SUBCH):
            got_lines = self.rd_lines[s]
            assert len(got_lines) == len(per_subch[s]), \
                f"subchannel {s}: {len(got_lines)} read lines, expected {len(per_subch[s])}"
            for index, (req, (fields, slot, addr)) in enumerate(zip(got_lines, per_subch[s])):
                assert self.line_of(req, s) == fields, \
                    f"read line {index} on subchannel {s} at 0x{addr:x}: got {req}, expected {fields}"
                assert req["tag"] == slot, f"read line {index}: tag {req['tag']}, slot {slot}"
                assert req["port"] == PORT_INDEX and not req["write"] and not req["partial"]
                assert not req["scrub"] and req["lat_class"] == int(self.lat)

    def check_writes(self):
        aws = self.drain_monitor(self.aw_mon)
        ws = self.drain_monitor(self.w_mon)
        assert len(self.b_log) == len(aws), f"{len(self.b_log)} B responses for {len(aws)} AW"
        per_subch = [[] for _ in range(NUM_SUBCH)]
        beat_index = 0
        burst_lines = []
        for burst, aw in enumerate(aws):
            beats = int(aw.awlen) + 1
            data_beats = [(int(w.wdata), int(w.wstrb)) for w in ws[beat_index:beat_index + beats]]
            assert int(ws[beat_index + beats - 1].wlast) == 1
            beat_index += beats
            lines = write_lines(int(aw.awaddr), int(aw.awsize), int(aw.awburst), data_beats)
            decerr = False
            queued = []
            for line in lines:
                addr = line["line"] * LINE
                if self.map.decerr(addr, self.capacity_mb):
                    decerr = True
                    continue
                if line["mask"] == 0:
                    continue
                subch, fields = self.expected_fields(addr)
                entry = {"burst": burst, "fields": fields, "mask": line["mask"], "data": line["data"]}
                per_subch[subch].append(entry)
                queued.append(entry)
            burst_lines.append({"id": int(aw.awid), "decerr": decerr, "lines": queued})
        assert beat_index == len(ws), f"{len(ws)} W beats for {beat_index} expected"

        slverr = [False] * len(aws)
        tags = {}
        for s in range(NUM_SUBCH):
            got_lines = self.wr_lines[s]
            assert len(got_lines) == len(per_subch[s]), \
                f"subchannel {s}: {len(got_lines)} write lines, expected {len(per_subch[s])}"
            for index, (req, want) in enumerate(zip(got_lines, per_subch[s])):
                where = f"write line {index} on subchannel {s} (burst {want['burst']})"
                assert self.line_of(req, s) == want["fields"], f"{where}: {req} vs {want['fields']}"
                assert req["strb"] == want["mask"], \
                    f"{where}: strobes 0x{req['strb']:016x}, expected 0x{want['mask']:016x}"
                for byte, value in want["data"].items():
                    got = (req["data"] >> (8 * byte)) & 0xFF
                    assert got == value, f"{where}: byte {byte} is 0x{got:02x}, expected 0x{value:02x}"
                full = want["mask"] == (1 << LINE) - 1
                assert req["partial"] == int(not full), f"{where}: partial flag"
                assert req["write"] and req["port"] == PORT_INDEX and not req["scrub"]
                assert req["lat_class"] == int(self.lat)
                tags.setdefault(want["burst"], set()).add(req["tag"])
                if not full and self.commit_error(self.line_of(req, s)):
                    slverr[want["burst"]] = True
        for burst, tag_set in tags.items():
            assert len(tag_set) == 1, f"burst {burst} lines carry tags {tag_set}"

        # Strict AW order, with DECERR over SLVERR
        for burst, ((bid, bresp), info) in enumerate(zip(self.b_log, burst_lines)):
            want = DECERR if info["decerr"] else SLVERR if slverr[burst] else OKAY
            assert bid == info["id"], f"B {burst}: id {bid}, expected {info['id']}"
            assert bresp == want, f"B {burst} (id {bid}): resp {bresp}, expected {want}"

    def random_burst(self, addr_bits=22):
        burst = self.rng.choice([FIXED, INCR, INCR, WRAP])
        size = self.rng.randint(0, 5)
        if burst == WRAP:
            beats = self.rng.choice([2, 4, 8, 16])
        elif burst == FIXED:
            beats = self.rng.randint(1, 16)
        else:
            beats = self.rng.choice([self.rng.randint(1, 8), self.rng.randint(1, 40),
                                     self.rng.randint(1, 256)])
        addr = self.rng.getrandbits(addr_bits)
        if burst == WRAP:
            addr &= ~((1 << size) - 1)
        return addr, beats, size, burst


async def random_traffic(bench, count, addr_bits=22, high=False):
    reads = []
    writes = 0
    for index in range(count):
        addr, beats, size, burst = bench.random_burst(addr_bits)
        if high and bench.rng.random() < 0.2:
            addr |= 1 << bench.rng.randint(30, 39)
        ident = bench.rng.randint(0, 7)
        lock = int(bench.rng.random() < 0.1)
        if bench.rng.random() < 0.5:
            bench.send_read(addr, beats, size, burst, ident, lock)
            reads.append((addr, beats, size, burst))
        else:
            bench.send_write(addr, beats, size, burst, ident, bench.random_beats(beats), lock)
            writes += 1
    return reads, writes


async def toggle_traffic(bench):
    """Clear CTRL.TRAFFIC_EN now and then; the checker asserts that every READY drops."""
    while True:
        await ClockCycles(bench.dut.clk, bench.rng.randint(50, 300))
        bench.dut.traffic_en.value = 0
        await ClockCycles(bench.dut.clk, bench.rng.randint(1, 20))
        bench.dut.traffic_en.value = 1


def pauses(bench):
    for source in (bench.aw, bench.w, bench.ar):
        source.set_pause_generator(bench.random_pause(0.8))
    bench.b.set_pause_generator(bench.random_pause(0.7))


@cocotb.test()
async def random_bursts(dut):
    """Every burst type, sizes 1 to 32 bytes, unaligned starts, hash off, traffic gate toggling."""
    bench = PortBench(dut, seed=11)
    await bench.start()
    pauses(bench)
    cocotb.start_soon(toggle_traffic(bench))
    reads, writes = await random_traffic(bench, 300)
    await bench.finish(reads, writes)


@cocotb.test()
async def random_bursts_hashed(dut):
    """Random bursts with hashing on and the latency class on this port."""
    bench = PortBench(dut, hash_en=True, lat=True, seed=12)
    bench.commit_error = lambda line: line[5] % 5 == 0
    await bench.start()
    pauses(bench)
    reads, writes = await random_traffic(bench, 300, addr_bits=35 if BUILD == "large" else 33,
                                         high=True)
    await bench.finish(reads, writes)


@cocotb.test()
async def directed_bursts(dut):
    """WRAP 2/4/8/16 at every size, long INCR, 4 KB crossing, FIXED and narrow unaligned."""
    bench = PortBench(dut, seed=13)
    await bench.start()
    reads = []
    writes = 0
    cases = []
    for size in range(6):
        for beats in (2, 4, 8, 16):
            container = beats << size
            for start in (0, 1, beats // 2, beats - 1):
                base = 0x12000 + 0x400 * size
                cases.append((base + ((start << size) % container), beats, size, WRAP))
    cases += [
        (0x0FC0, 4, 5, INCR),            # 4 KB crossing
        (0x1FFF3, 256, 5, INCR),         # long unaligned INCR over a 4 KB boundary
        (0x20000, 256, 0, INCR),         # 256 single bytes
        (0x30005, 17, 1, INCR),          # narrow unaligned
        (0x3003D, 3, 2, INCR),
        (0x40021, 16, 3, FIXED),
        (0x40040, 1, 5, FIXED),
        (0x5001F, 1, 0, INCR),
        (0x5003F, 2, 4, INCR),
    ]
    for index, (addr, beats, size, burst) in enumerate(cases):
        bench.send_read(addr, beats, size, burst, index % 8)
        reads.append((addr, beats, size, burst))
        bench.send_write(addr, beats, size, burst, index % 8, bench.random_beats(beats, 0.9))
        writes += 1
    await bench.finish(reads, writes)


@cocotb.test()
async def wrap_write_back_to_first_line(dut):
    """WRAP writes that start inside a line and come back to it stage that line once, so full
    strobes give full lines only, with no read-modify-write and B OKAY."""
    bench = PortBench(dut, seed=20)
    bench.commit_error = lambda line: True
    await bench.start()
    cases = [
        (0x10060, 4, 5, WRAP),           # line 1 upper half, line 0, line 1 lower half
        (0x111A0, 16, 5, WRAP),          # 512-byte region, from inside its seventh line
        (0x12030, 8, 4, WRAP),
        (0x13048, 16, 3, WRAP),
        (0x14070, 8, 4, WRAP),           # from the last 16 bytes of the region
    ]
    for index, (addr, beats, size, burst) in enumerate(cases):
        bench.send_write(addr, beats, size, burst, index, bench.random_beats(beats, 1.0))
    await bench.finish([], len(cases))
    partial = [r for lines in bench.wr_lines for r in lines if r["partial"]]
    assert not partial, f"{len(partial)} partial write lines from full-strobe bursts"
    assert all(resp == OKAY for _, resp in bench.b_log), bench.b_log


@cocotb.test()
async def capacity_limits(dut):
    """Lines at or above the capacity and with must-be-zero bits get DECERR, checked per line."""
    bench = PortBench(dut, capacity_mb=3, seed=14)
    bench.commit_error = lambda line: True
    await bench.start()
    reads = []
    writes = 0
    zero_bit = 35 if BUILD == "large" else 33
    cases = [
        (0x2FFF80, 8, 5, INCR),          # crosses 3 MiB
        (0x300000, 2, 5, INCR),
        (0x2FFFE0, 4, 5, WRAP),
        ((1 << zero_bit) | 0x40, 2, 5, INCR),
        ((1 << 39) | 0x80, 1, 3, FIXED),
        (0x1000, 2, 5, INCR),
    ]
    for index, (addr, beats, size, burst) in enumerate(cases):
        bench.send_read(addr, beats, size, burst, index)
        reads.append((addr, beats, size, burst))
        bench.send_write(addr, beats, size, burst, index, bench.random_beats(beats, 0.5))
        writes += 1
    # Partial line below the limit in a burst that also has a DECERR line
    bench.send_write(0x2FFFC0, 3, 5, INCR, 9, [(1, 1), (2, 0xFFFFFFFF), (3, 0xF)])
    writes += 1
    await bench.finish(reads, writes)


@cocotb.test()
async def capacity_register_above_build(dut):
    """A capacity register above the build size leaves the must-be-zero bits as the limit."""
    bench = PortBench(dut, capacity_mb=(1 << 20) - 1, seed=15)
    await bench.start()
    limit = BUILD_CAPACITY_MB << 20
    cases = [(limit - 0x40, 4, 5, INCR), (limit, 1, 5, INCR), (limit - 0x80, 2, 5, INCR)]
    for index, (addr, beats, size, burst) in enumerate(cases):
        bench.send_read(addr, beats, size, burst, index)
        bench.send_write(addr, beats, size, burst, index, bench.random_beats(beats, 1.0))
    await bench.finish(cases, len(cases))


@cocotb.test()
async def read_limit(dut):
    """ARREADY drops at 32 reads outstanding and rises when a burst completes."""
    bench = PortBench(dut, seed=16)
    bench.hold_done = True
    bench.alloc_rate = 1.0
    bench.ready_rate = 1.0
    await bench.start()
    reads = [(0x1000 + 0x40 * k, 1, 5, INCR) for k in range(40)]
    for k, read in enumerate(reads):
        bench.send_read(*read, k % 4)
    await ClockCycles(dut.clk, 200)
    assert len(bench.allocs) == MAX_READS, f"{len(bench.allocs)} reads accepted with none complete"
    assert not int(dut.s_axi_arready.value)
    bench.hold_done = False
    await bench.finish(reads, 0)


@cocotb.test()
async def write_limit(dut):
    """AWREADY drops at 16 writes outstanding and B waits for every partial commit."""
    bench = PortBench(dut, seed=17)
    bench.hold_commit = True
    bench.ready_rate = 1.0
    await bench.start()
    bench.b.pause = False
    for k in range(24):
        bench.send_write(0x8000 + 0x40 * k, 1, 5, INCR, k % 3, [(k, 0x0000FFFF)])
    await ClockCycles(dut.clk, 200)
    accepted = bench.aw_mon.queue.qsize()
    assert accepted == MAX_WRITES, f"{accepted} writes accepted with none committed"
    assert not int(dut.s_axi_awready.value)
    assert not bench.b_log, "B before the partial commits"
    bench.hold_commit = False
    await bench.finish([], 24)


@cocotb.test()
async def throughput(dut):
    """One line per cycle from the read splitter and one W beat per cycle with ready held high."""
    bench = PortBench(dut, seed=18)
    bench.alloc_rate = 1.0
    bench.ready_rate = 1.0
    await bench.start()
    start = bench.cycle
    bench.send_read(0x100000, 256, 5, INCR, 1)
    await bench.wait_for(lambda: len(bench.allocs) >= 128, 1000, "read lines")
    read_cycles = bench.cycle - start
    assert read_cycles <= 128 + 12, f"128 read lines took {read_cycles} cycles"
    start = bench.cycle
    bench.send_write(0x200000, 256, 5, INCR, 2, bench.random_beats(256, 1.0))
    await bench.wait_for(lambda: len(bench.b_log) >= 1, 1000, "write burst")
    write_cycles = bench.cycle - start
    assert write_cycles <= 256 + 16, f"256 write beats took {write_cycles} cycles"
    await bench.finish([(0x100000, 256, 5, INCR)], 1)


@cocotb.test()
async def axi_master_incr(dut):
    """INCR writes through cocotbext-axi's AxiMasterWrite, unaligned and narrow, with B OKAY."""
    bench = PortBench(dut, seed=19)
    await bench.start(use_master=True)
    count = 0
    for addr, length, size in [(0x1003, 200, 5), (0x2FF0, 300, 5), (0x5001, 37, 2), (0x6000, 64, 5),
                               (0x7011, 9, 0), (0x9FC0, 4096, 5)]:
        data = bytes(bench.rng.getrandbits(8) for _ in range(length))
        resp = await bench.master.write(addr, data, awid=count % 4, size=size,
                                        burst=AxiBurstType.INCR)
        assert int(resp.resp) == OKAY, f"write at 0x{addr:x}: {resp.resp}"
        count += 1
    # The master splits at 4 KB and 256 beats, so the burst count comes from the AW monitor
    await bench.finish([], bench.aw_mon.queue.qsize())
