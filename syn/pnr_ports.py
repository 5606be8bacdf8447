"""Drops the port bits of a unit netlist that connect to nothing, for layout.

A unit's interface ports take the interface's default sizes at the top,
whatever the unit's own parameters, and every unit takes the whole
configuration vector. Bits that no cell reads or drives would otherwise each
get a pin. Reads and writes Yosys JSON with single-bit ports (splitnets -ports).
"""

import json
import sys

KEEP = {"clk", "rst_n", "pclk", "presetn"}


def main(source, target, top):
    netlist = json.loads(open(source).read())
    module = netlist["modules"][top]
    connected = {bit for cell in module["cells"].values()
                 for bits in cell["connections"].values() for bit in bits if isinstance(bit, int)}
    inputs = {port["bits"][0] for port in module["ports"].values() if port["direction"] == "input"}
    outputs = {port["bits"][0] for port in module["ports"].values() if port["direction"] == "output"}
    ports = {}
    for name, port in module["ports"].items():
        if len(port["bits"]) != 1:
            raise ValueError(f"{name}: {len(port['bits'])} bits, expected single-bit ports")
        bit = port["bits"][0]
        through = bit in outputs if port["direction"] == "input" else bit in inputs
        if name in KEEP or (isinstance(bit, int) and (bit in connected or through)):
            ports[name] = port
    print(f"{top}: {len(ports)} of {len(module['ports'])} port bits kept")
    module["ports"] = ports
    open(target, "w").write(json.dumps(netlist))


if __name__ == "__main__":
    main(*sys.argv[1:])
