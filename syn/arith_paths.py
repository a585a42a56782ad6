#!/usr/bin/env python3
import json
import sys
from collections import defaultdict, deque

ADD_W = 32

SEQUENTIAL = {
    "$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe",
    "$aldff", "$aldffe", "$dffsr", "$dffsre", "$dlatch", "$adlatch",
    "$dlatchsr", "$sr", "$ff",
}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$bwmux"}
IGNORED = {"$print", "$check", "$assert", "$assume", "$cover", "$scopeinfo"}


def src_of(cell):
    src = cell.get("attributes", {}).get("src", "?")
    return src.split("|")[0]


def is_const(bits):
    return all(isinstance(b, str) for b in bits)


def const_ones(bits):
    return sum(1 for b in bits if b == "1")


# A multiply counts 1 unless one operand is a constant with at most two bits
# set (a shift and an add). An add or subtract counts 1 when its result is
# ADD_W bits or wider after width reduction.
def weight(cell):
    kind = cell["type"]
    conns = cell["connections"]
    if kind == "$mul":
        for port in ("A", "B"):
            if is_const(conns[port]) and const_ones(conns[port]) <= 2:
                return 1 if len(conns["Y"]) >= ADD_W else 0
        return 1
    if kind in ("$add", "$sub"):
        return 1 if len(conns["Y"]) >= ADD_W else 0
    return 0


def design_max_bit(module):
    top = 1
    for net in module["netnames"].values():
        for b in net["bits"]:
            if isinstance(b, int) and b > top:
                top = b
    return top


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: arith_paths.py NETLIST.json REPORT")
    with open(sys.argv[1]) as f:
        design = json.load(f)
    mods = design["modules"]
    tops = [n for n, m in mods.items() if m.get("attributes", {}).get("top")]
    if len(tops) != 1:
        sys.exit("arith_paths.py: no single top module in the netlist")
    top = mods[tops[0]]
    blackboxes = {n for n, m in mods.items() if m.get("attributes", {}).get("blackbox")}

    # Bits are graph nodes; every other cell gets one node of its own, so an
    # n-input, m-output cell costs n + m edges instead of n * m.
    succ = defaultdict(list)
    indeg = defaultdict(int)
    node_weight = {}
    node_cell = {}
    sinks = {}
    next_id = [design_max_bit(top) + 1]

    def cell_node():
        next_id[0] += 1
        return -next_id[0]

    def edge(a, b):
        succ[a].append(b)
        indeg[b] += 1

    names = {}
    for name, net in top["netnames"].items():
        if name.startswith("$"):
            continue
        for i, b in enumerate(net["bits"]):
            if isinstance(b, int) and b not in names:
                names[b] = name if len(net["bits"]) == 1 else f"{name}[{i}]"

    for pname, port in top["ports"].items():
        if port["direction"] == "output":
            for b in port["bits"]:
                if isinstance(b, int):
                    sinks[b] = f"output {pname}"

    unknown = set()
    for cname, cell in top["cells"].items():
        kind = cell["type"]
        conns = cell["connections"]
        dirs = cell.get("port_directions", {})
        if kind in IGNORED:
            continue
        if kind in SEQUENTIAL or kind in blackboxes or kind == "$mem_v2":
            label = names.get(next((b for b in conns.get("Q", conns.get("RD_DATA", [])) if isinstance(b, int)), None), cname)
            for port, bits in conns.items():
                if dirs.get(port) == "input" and port not in ("CLK", "RD_CLK", "WR_CLK", "A_CLK", "B_CLK"):
                    for b in bits:
                        if isinstance(b, int):
                            sinks[b] = f"{kind} {label}"
            if kind == "$mem_v2":
                # Asynchronous read ports pass the address straight through.
                ports = cell["parameters"]
                rd_ports = int(ports["RD_PORTS"], 2) if isinstance(ports["RD_PORTS"], str) else ports["RD_PORTS"]
                clk_en = ports["RD_CLK_ENABLE"]
                clk_en = clk_en if isinstance(clk_en, str) else format(clk_en, f"0{rd_ports}b")
                abits = len(conns["RD_ADDR"]) // max(rd_ports, 1)
                dbits = len(conns["RD_DATA"]) // max(rd_ports, 1)
                for p in range(rd_ports):
                    if clk_en[len(clk_en) - 1 - p] == "0":
                        node = cell_node()
                        node_weight[node] = 0
                        for b in conns["RD_ADDR"][p * abits:(p + 1) * abits]:
                            if isinstance(b, int):
                                edge(b, node)
                        for b in conns["RD_DATA"][p * dbits:(p + 1) * dbits]:
                            if isinstance(b, int):
                                edge(node, b)
            continue
        if not kind.startswith("$"):
            unknown.add(kind)
            continue
        ins = [p for p, d in dirs.items() if d == "input"]
        outs = [p for p, d in dirs.items() if d == "output"]
        if not dirs:
            unknown.add(kind)
            continue
        if kind in BITWISE or kind == "$mux":
            y = conns["Y"]
            for i, yb in enumerate(y):
                if not isinstance(yb, int):
                    continue
                for port in ins:
                    bits = conns[port]
                    if port == "S":
                        srcs = bits
                    elif len(bits) == len(y):
                        srcs = [bits[i]]
                    else:
                        srcs = bits
                    for b in srcs:
                        if isinstance(b, int):
                            edge(b, yb)
            continue
        node = cell_node()
        node_weight[node] = weight(cell)
        if node_weight[node]:
            node_cell[node] = f"{kind[1:]}{len(conns['Y'])} {src_of(cell)}"
        for port in ins:
            for b in conns[port]:
                if isinstance(b, int):
                    edge(b, node)
        for port in outs:
            for b in conns[port]:
                if isinstance(b, int):
                    edge(node, b)

    if unknown:
        sys.exit(f"arith_paths.py: cells of unknown kind: {sorted(unknown)}")
    del design, mods, top

    # LONGEST PATH
    nodes = set(succ) | set(indeg)
    best = {}
    pred = {}
    queue = deque(n for n in nodes if indeg[n] == 0)
    for n in queue:
        best[n] = node_weight.get(n, 0)
    done = 0
    while queue:
        n = queue.popleft()
        done += 1
        for m in succ[n]:
            w = best[n] + node_weight.get(m, 0)
            if m not in best or w > best[m]:
                best[m] = w
                pred[m] = n
            indeg[m] -= 1
            if indeg[m] == 0:
                queue.append(m)
    if done != len(nodes):
        sys.exit(f"arith_paths.py: {len(nodes) - done} nodes sit on combinational loops")

    # REPORT
    found = {}
    for node, label in sinks.items():
        if best.get(node, 0) < 2:
            continue
        chain = []
        start = "?"
        n = node
        while True:
            if node_weight.get(n, 0):
                chain.append(node_cell[n])
            start = names.get(n, start)
            if n not in pred:
                break
            n = pred[n]
        chain.reverse()
        key = tuple(chain)
        if key not in found:
            found[key] = (best[node], start, label, 0)
        w, s, e, count = found[key]
        found[key] = (w, s, e, count + 1)

    with open(sys.argv[2], "w") as out:
        out.write(f"paths through more than one multiply or {ADD_W}-bit add: {len(found)}\n")
        for chain, (w, start, end, count) in sorted(found.items(), key=lambda kv: -kv[1][0]):
            out.write(f"\ncount {w}, {count} endpoint bits\n")
            out.write(f"  from {start}\n  to   {end}\n")
            for step in chain:
                out.write(f"  via  {step}\n")
    print(f"arith_paths.py: {len(found)} distinct chains")


if __name__ == "__main__":
    main()
