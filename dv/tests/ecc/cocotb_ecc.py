"""ECC encoder, decoder and error log against the Hsiao model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tests.ecc import hsiao_model as hm

LINE_MASK = (1 << 512) - 1
ODD_LANE_MASK = sum(0xFF << (16 * k + 8) for k in range(hm.CODEWORDS))
KIND_PORT, KIND_RMW, KIND_SCRUB, KIND_MRR = 0, 1, 2, 3


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    dut.rst_n.value = 0
    dut.enc_in_valid.value = 0
    dut.enc_in_data.value = 0
    dut.dec_in_valid.value = 0
    dut.dec_in_data.value = 0
    dut.dec_in_ecc.value = 0
    dut.ev_valid.value = 0
    dut.ev_status.value = 0
    dut.ev_syndrome.value = 0
    dut.ev_addr.value = 0
    dut.ev_kind.value = 0
    dut.log_clear.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def odd_garbage(rng):
    return rng.getrandbits(128) & ODD_LANE_MASK


async def run_decoder(dut, cases):
    """Stream (line, lanes) one per cycle and compare every output with the model."""
    expected = [hm.decode(line, lanes) for line, lanes in cases]
    got = []
    index = 0
    while len(got) < len(cases):
        if index < len(cases):
            line, lanes = cases[index]
            dut.dec_in_valid.value = 1
            dut.dec_in_data.value = line
            dut.dec_in_ecc.value = lanes
            index += 1
        else:
            dut.dec_in_valid.value = 0
        await FallingEdge(dut.clk)
        if int(dut.dec_out_valid.value):
            got.append((int(dut.dec_out_data.value), int(dut.dec_out_status.value),
                        int(dut.dec_out_syndrome.value)))
        assert index - len(got) <= 2, "decoder output missing"
    dut.dec_in_valid.value = 0
    for n, (want, have) in enumerate(zip(expected, got)):
        assert have[1] == want[1], f"case {n}: status {have[1]}, model {want[1]}"
        assert have[2] == want[2], f"case {n}: syndrome {have[2]:#x}, model {want[2]:#x}"
        if want[1] != hm.UNCORRECTABLE:
            assert have[0] == want[0], f"case {n}: data differs from model"
    return expected


@cocotb.test()
async def encoder_lanes(dut):
    """Encoder lanes match the model, odd-beat bytes are zero, data passes through."""
    await start(dut)
    rng = random.Random(11)
    lines = [0, LINE_MASK] + [1 << b for b in range(0, 512, 7)] + [rng.getrandbits(512) for _ in range(300)]
    seen = []
    for index in range(len(lines) + 2):
        if index < len(lines):
            dut.enc_in_valid.value = 1
            dut.enc_in_data.value = lines[index]
        else:
            dut.enc_in_valid.value = 0
        await FallingEdge(dut.clk)
        if int(dut.enc_out_valid.value):
            seen.append((int(dut.enc_out_data.value), int(dut.enc_out_ecc.value)))
    assert len(seen) == len(lines)
    for line, (data, lanes) in zip(lines, seen):
        assert data == line
        assert lanes & ODD_LANE_MASK == 0, "odd-beat ECC byte not zero"
        assert lanes == hm.encode(line), f"lanes {lanes:#x}, model {hm.encode(line):#x}"


@cocotb.test()
async def decoder_clean(dut):
    """Clean lines decode clean with zero syndrome, whatever the odd-beat bytes hold."""
    await start(dut)
    rng = random.Random(12)
    cases = []
    for _ in range(200):
        line = rng.getrandbits(512)
        cases.append((line, hm.encode(line) | odd_garbage(rng)))
    expected = await run_decoder(dut, cases)
    assert all(status == hm.CLEAN for _, status, _ in expected)


@cocotb.test()
async def decoder_single_bit(dut):
    """Every single-bit position of every codeword, data and check bits, is corrected."""
    await start(dut)
    rng = random.Random(13)
    cases = []
    originals = []
    for k in range(hm.CODEWORDS):
        for position in hm.codeword_positions():
            line = rng.getrandbits(512)
            lanes = hm.encode(line) | odd_garbage(rng)
            cases.append(hm.flip(line, lanes, k, position))
            originals.append(line)
    expected = await run_decoder(dut, cases)
    for line, (data, status, _) in zip(originals, expected):
        assert status == hm.CORRECTED and data == line, "model failed to correct"


@cocotb.test()
async def decoder_double_bit(dut):
    """Every pair of positions within a codeword is reported uncorrectable."""
    await start(dut)
    rng = random.Random(14)
    cases = []
    for n, (first, second) in enumerate(hm.position_pairs()):
        k = n % hm.CODEWORDS
        line = rng.getrandbits(512)
        lanes = hm.encode(line) | odd_garbage(rng)
        line, lanes = hm.flip(line, lanes, k, first)
        line, lanes = hm.flip(line, lanes, k, second)
        cases.append((line, lanes))
    expected = await run_decoder(dut, cases)
    assert all(status == hm.UNCORRECTABLE for _, status, _ in expected)


@cocotb.test()
async def decoder_mixed_codewords(dut):
    """A line takes the worst status of its codewords and reports every syndrome."""
    await start(dut)
    rng = random.Random(15)
    cases = []
    for _ in range(300):
        line = rng.getrandbits(512)
        lanes = hm.encode(line) | odd_garbage(rng)
        for k in range(hm.CODEWORDS):
            errors = rng.choice([0, 0, 1, 2])
            for position in rng.sample(list(hm.codeword_positions()), errors):
                line, lanes = hm.flip(line, lanes, k, position)
        cases.append((line, lanes))
    await run_decoder(dut, cases)


class LogModel:
    def __init__(self):
        self.ce = self.ue = 0
        self.ce_first = self.ue_first = None
        self.ce_irqs = self.ue_irqs = 0

    def clear(self):
        self.ce = self.ue = 0
        self.ce_first = self.ue_first = None

    def event(self, status, kind, addr, syndrome):
        if kind == KIND_MRR:
            return
        if status == hm.CORRECTED:
            self.ce += 1
            if self.ce_first is None:
                self.ce_first = (addr, syndrome)
                self.ce_irqs += 1
        elif status == hm.UNCORRECTABLE:
            self.ue += 1
            if self.ue_first is None:
                self.ue_first = (addr, syndrome)
                self.ue_irqs += 1


def subch_value(signal, k, width):
    return (int(signal.value) >> (k * width)) & ((1 << width) - 1)


@cocotb.test()
async def error_log(dut):
    """Counts, first-line records, interrupts, MRR exclusion and clear per subchannel."""
    await start(dut)
    rng = random.Random(16)
    subchannels = len(dut.ce_irq.value)
    models = [LogModel() for _ in range(subchannels)]
    irqs = [[0, 0] for _ in range(subchannels)]

    async def step(events, clears):
        valid = status = syndrome = addr = kind = clear = 0
        for k, event in events.items():
            valid |= 1 << k
            status |= event[0] << (2 * k)
            kind |= event[1] << (2 * k)
            addr |= event[2] << (28 * k)
            syndrome |= event[3] << (64 * k)
        for k in clears:
            clear |= 1 << k
            models[k].clear()
        for k, event in events.items():
            models[k].event(*event)
        dut.ev_valid.value = valid
        dut.ev_status.value = status
        dut.ev_kind.value = kind
        dut.ev_addr.value = addr
        dut.ev_syndrome.value = syndrome
        dut.log_clear.value = clear
        await FallingEdge(dut.clk)
        for k in range(subchannels):
            irqs[k][0] += (int(dut.ce_irq.value) >> k) & 1
            irqs[k][1] += (int(dut.ue_irq.value) >> k) & 1

    async def settle():
        for _ in range(3):
            await step({}, [])
        for k, model in enumerate(models):
            assert subch_value(dut.ce_count, k, 32) == model.ce
            assert subch_value(dut.ue_count, k, 32) == model.ue
            for first, valid, addr, synd in (
                    (model.ce_first, dut.ce_valid, dut.ce_addr, dut.ce_syndrome),
                    (model.ue_first, dut.ue_valid, dut.ue_addr, dut.ue_syndrome)):
                assert ((int(valid.value) >> k) & 1) == (first is not None)
                if first is not None:
                    assert subch_value(addr, k, 28) == first[0]
                    assert subch_value(synd, k, 64) == first[1]
            assert irqs[k] == [model.ce_irqs, model.ue_irqs]

    def random_event():
        return (rng.choice([hm.CLEAN, hm.CORRECTED, hm.UNCORRECTABLE]),
                rng.choice([KIND_PORT, KIND_RMW, KIND_SCRUB, KIND_MRR]),
                rng.getrandbits(28), rng.getrandbits(64))

    await settle()
    # MRR lines never count
    await step({0: (hm.UNCORRECTABLE, KIND_MRR, 5, 7)}, [])
    await settle()
    for _ in range(400):
        events = {k: random_event() for k in range(subchannels) if rng.random() < 0.5}
        clears = [k for k in range(subchannels) if rng.random() < 0.03]
        await step(events, clears)
    await settle()
    # Event in the clear cycle counts after the clear
    await step({k: (hm.CORRECTED, KIND_PORT, 0x123, 0x45) for k in range(subchannels)},
               list(range(subchannels)))
    await settle()
    for k in range(subchannels):
        await step({}, [k])
    await settle()
