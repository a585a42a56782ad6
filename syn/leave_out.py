#!/usr/bin/env python3
# Print the ports of a run's top that reach none of its own cells.
import json
import sys

BUFFERS = ("$buf", "$pos")


def find(alias, bit):
    while alias.get(bit, bit) != bit:
        bit = alias[bit]
    return bit


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: leave_out.py DESIGN_JSON TOP")
    with open(sys.argv[1]) as f:
        modules = json.load(f)["modules"]
    top = sys.argv[2]
    if top not in modules:
        sys.exit(f"leave_out.py: no module {top} in {sys.argv[1]}")
    module = modules[top]

    # Buffers join their input and output into one net
    alias = {}
    for cell in module["cells"].values():
        if cell["type"] in BUFFERS:
            for a, y in zip(cell["connections"]["A"], cell["connections"]["Y"]):
                if isinstance(a, int) and isinstance(y, int):
                    alias[find(alias, y)] = find(alias, a)

    # Nets that a cell of the run drives or loads
    driven = set()
    loaded = set()
    for name, cell in module["cells"].items():
        if cell["type"] in BUFFERS:
            continue
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            direction = directions.get(port, "inout")
            nets = {find(alias, b) for b in bits if isinstance(b, int)}
            if direction in ("output", "inout"):
                driven |= nets
            if direction in ("input", "inout"):
                loaded |= nets

    # An input is kept when a cell loads it, an output when a cell drives it
    for name, port in module["ports"].items():
        nets = {find(alias, b) for b in port["bits"] if isinstance(b, int)}
        if port["direction"] == "input":
            keep = bool(nets & loaded)
        elif port["direction"] == "output":
            keep = bool(nets & driven)
        else:
            keep = True
        if not keep:
            print(name)


if __name__ == "__main__":
    main()
