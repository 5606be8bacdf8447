"""Expected register map, written from the Registers section of the specification.

Offsets come from the C header; reset values, field masks and access rules
come from the specification's tables.
"""

from dataclasses import dataclass

from tests.init.regs_header import RegHeader

RW, RO, W1C, W1S = "RW", "RO", "W1C", "W1S"

BUILDS = {
    "large": dict(ports=8, subch=2, ranks=2, rq=64, wq=32, rob=64, capacity=32768,
                  watermark=(24, 8), qcap=(64, 32)),
    "small": dict(ports=2, subch=1, ranks=1, rq=32, wq=16, rob=32, capacity=8192,
                  watermark=(12, 4), qcap=(32, 16)),
}

# Timing table of the specification, in register order, with reset values in tCK
TIMING = [
    ("T_RCD", 52), ("T_RP", 116), ("T_RAS", 52), ("T_RC", 167), ("T_RTP", 16),
    ("T_WRP", 90), ("T_RRD_S", 8), ("T_RRD_L", 16), ("T_FAW", 32),
    ("T_CCD_S_RD", 8), ("T_CCD_L_RD", 16), ("T_CCD_S_WR", 8), ("T_CCD_L_WR", 32),
    ("T_WTR_S", 66), ("T_WTR_L", 90), ("T_RTW", 16), ("T_RANK", 12),
    ("T_RFC", 512), ("T_RFCSB", 416), ("T_RFM", 1120), ("T_XP", 24), ("T_XS", 544),
    ("T_MRW", 16), ("T_MRD", 45), ("T_PD", 24), ("T_CSR", 48), ("T_REFI", 780),
    ("T_REFISB", 195),
]
TIMING_TCK_W = 12
TIMING_CYC_W = 16


@dataclass
class Reg:
    name: str
    offset: int
    access: str
    reset: int
    mask: int = 0xFFFFFFFF


def register_map(build):
    b = BUILDS[build]
    h = RegHeader()
    regs = [
        Reg("ID", h.VT_ID, RO, 0x56540100),
        Reg("BUILD", h.VT_BUILD, RO,
            b["ports"] | b["subch"] << 4 | b["ranks"] << 6 | b["rq"] << 8 | b["wq"] << 16 | b["rob"] << 24),
        Reg("CTRL", h.VT_CTRL, RW, 0x00010002,
            0x3FF | 0x7 << 12 | 0x3 << 16),
        Reg("STATUS", h.VT_STATUS, RO, 0),
        Reg("INT_STATUS", h.VT_INT_STATUS, W1C, 0, 0x3F),
        Reg("INT_ENABLE", h.VT_INT_ENABLE, RW, 0, 0x3F),
        Reg("CAPACITY", h.VT_CAPACITY, RW, b["capacity"], 0xFFFFF),
        Reg("PHY_CFG", h.VT_PHY_CFG, RW, 0x00020804, 0xF | 0x1F << 8 | 0xF << 16),
    ]
    for name, reset in TIMING:
        width = TIMING_CYC_W if name in ("T_REFI", "T_REFISB") else TIMING_TCK_W
        regs.append(Reg(name, h.value("VT_" + name), RW, reset, (1 << width) - 1))
    high, low = b["watermark"]
    policy = [
        ("REF_CFG", 0x88, 0xFF), ("ABO_DRAIN", 8, 0xFFFF), ("ABO_STUCK", 4096, 0xFFFF),
        ("PD_IDLE", 64, 0xFFFF), ("SR_IDLE", 8192, 0xFFFF), ("ADAPT_IDLE", 32, 0xFFFF),
        ("AGE_CAP", 512, 0xFFFF), ("WR_AGE_CAP", 1024, 0xFFFF),
        ("WATERMARK", high | low << 8, 0x3F | 0x3F << 8),
        ("SCHED_CFG", 0x410, 0x1F | 0xF << 8), ("EPOCH", 4096, 0xFFFFFF),
        ("ZQ_INTERVAL", 262144, 0xFFFFFF), ("SCRUB_INTERVAL", 4096, 0xFFFFFF),
        ("CADENCE", 1560, 0xFFFF), ("SAFE_ACT_CAP", 8, 0xFF),
        ("THROTTLE", 0x01020480, 0xFFFF | 0xF << 16 | 1 << 24),
        ("ROW_TURN", 0, 0xFF),
    ]
    for name, reset, mask in policy:
        regs.append(Reg(name, h.value("VT_" + name), RW, reset, mask))
    rq_cap, wq_cap = b["qcap"]
    for n in range(b["ports"]):
        regs += [
            Reg(f"QOS_QUANTUM{n}", h.value(f"VT_QOS_QUANTUM({n})"), RW, 256, 0xFFFF),
            Reg(f"QOS_BYTE_RATE{n}", h.value(f"VT_QOS_BYTE_RATE({n})"), RW, 0x2000, 0xFFFF),
            Reg(f"QOS_BYTE_BURST{n}", h.value(f"VT_QOS_BYTE_BURST({n})"), RW, 4096, 0xFFFF),
            Reg(f"QOS_ACT_RATE{n}", h.value(f"VT_QOS_ACT_RATE({n})"), RW, 0xFFFF, 0xFFFF),
            Reg(f"QOS_ACT_BURST{n}", h.value(f"VT_QOS_ACT_BURST({n})"), RW, 32, 0xFF),
            Reg(f"QOS_QCAP{n}", h.value(f"VT_QOS_QCAP({n})"), RW, rq_cap | wq_cap << 8, 0x7F | 0x3F << 8),
            Reg(f"QOS_ACT_COUNT{n}", h.value(f"VT_QOS_ACT_COUNT({n})"), RO, 0),
            Reg(f"QOS_ABO_COST{n}", h.value(f"VT_QOS_ABO_COST({n})"), RO, 0),
            Reg(f"THROTTLE_RATE{n}", h.value(f"VT_THROTTLE_RATE({n})"), RO, 0xFFFF),
        ]
    for k in range(b["subch"]):
        for name in ("CE_COUNT", "UE_COUNT", "CE_ADDR", "CE_SYND_LO", "CE_SYND_HI",
                     "UE_ADDR", "UE_SYND_LO", "UE_SYND_HI"):
            regs.append(Reg(f"ECC_{name}{k}", h.value(f"VT_ECC_{name}({k})"), RO, 0))
        regs.append(Reg(f"ECC_CLEAR{k}", h.value(f"VT_ECC_CLEAR({k})"), W1S, 0, 0x1))
    regs += [
        Reg("ACTGOV_SEL", h.VT_ACTGOV_SEL, RW, 0, 0x3FF),
        Reg("ACTGOV_COUNT", h.VT_ACTGOV_COUNT, RO, 0),
        Reg("ABO_MAX_RANK", h.VT_ABO_MAX_RANK, RO, 0),
        Reg("ABO_MAX_BANK", h.VT_ABO_MAX_BANK, RO, 0),
        Reg("ABO_MAX_CLEAR", h.VT_ABO_MAX_CLEAR, W1S, 0, 0x1),
        Reg("ABO_COUNT", h.VT_ABO_COUNT, RO, 0),
    ]
    for n in range(h.VT_INIT_TABLE_ENTRIES):
        regs.append(Reg(f"INIT_TABLE{n}_0", h.value(f"VT_INIT_TABLE({n})"), RW, 0, 0x3 | 0x3 << 4 | 0xFF << 8 | 0xFF << 16))
        regs.append(Reg(f"INIT_TABLE{n}_1", h.value(f"VT_INIT_TABLE({n})") + 4, RW, 0, 0xFFFFFF))
    for n in range(h.VT_ZQ_TABLE_ENTRIES):
        regs.append(Reg(f"ZQ_TABLE{n}_0", h.value(f"VT_ZQ_TABLE({n})"), RW, 0, 0x3 | 0x3 << 4 | 0xFF << 8 | 0xFF << 16))
        regs.append(Reg(f"ZQ_TABLE{n}_1", h.value(f"VT_ZQ_TABLE({n})") + 4, RW, 0, 0xFFFFFF))
    regs.append(Reg("MRR_DATA", h.VT_MRR_DATA, RO, 0))
    # INIT_CTRL and TIMING_COMMIT have action bits and are tested on their own
    regs.append(Reg("INIT_CTRL", h.VT_INIT_CTRL, RW, 0, 1 << 8))
    regs.append(Reg("TIMING_COMMIT", h.VT_TIMING_COMMIT, RW, 0, 0))
    return regs


def unmapped_offsets(build):
    b = BUILDS[build]
    offsets = [0x0028, 0x00FC, 0x0170, 0x01FC, 0x0270, 0x0300, 0x0500, 0x05FC,
               0x0824, 0x083C, 0x0918, 0x09FC, 0x0A00, 0x1180, 0x11FC, 0x1204,
               0x1300, 0x2000, 0x8000, 0xFFFC]
    offsets += [0x0400 + 0x20 * n for n in range(b["ports"], 8)]
    offsets += [0x0920 + 4 * n for n in range(b["ports"], 8)]
    offsets += [0x0800 + 0x40 * k for k in range(b["subch"], 4)]
    return offsets
