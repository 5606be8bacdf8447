"""RAM wrapper: behavioral array and the ASAP7 tiled mapping against a Python model."""

import pytest

from common.vt_sim import REPO, run

CONFIGS = [
    ("flops_72x40", 72, 40, False),
    ("flops_13x5", 13, 5, False),
    ("flops_asap7_small", 64, 64, True),
    ("tiles_72x200", 72, 200, True),
    ("tiles_520x16", 520, 16, True),
    ("tiles_128x128", 128, 128, True),
]


@pytest.mark.parametrize("name,width,depth,asap7", CONFIGS, ids=[c[0] for c in CONFIGS])
def test_ram(name, width, depth, asap7):
    sources = [REPO / "rtl" / "vt_ram_1r1w.sv"]
    defines = {}
    if asap7:
        sources.append(REPO / "syn" / "asap7" / "fakeregfile_64x64.v")
        defines["VT_ASAP7"] = 1
    run(
        "ram_" + name,
        "vt_ram_1r1w",
        sources,
        "tests.ram.vt_ram_tb",
        parameters={"WIDTH": width, "DEPTH": depth},
        defines=defines,
    )
