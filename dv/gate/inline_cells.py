#!/usr/bin/env python3
# Replace every standard cell instance of a netlist by the primitives and
# UDPs of its PDK Verilog model, so that Icarus elaborates no scope per cell.
# The specify blocks are dropped, which is what -gno-specify does: the delayed
# nets of the timing checks become the pins themselves, and the notifier is
# one register per module that is never written, as in the cell models.
# With --two-state, for Verilator, the UDPs become the expressions and
# flops they stand for, because Verilator has no sequential UDPs.
# usage: inline_cells.py [--two-state] CELLS.v NETLIST.v OUT.v
import re
import sys

GATES = {"and", "or", "nand", "nor", "xor", "xnor", "not", "buf", "bufif0", "bufif1", "notif0", "notif1"}
NOTIFIER = "sd_gate_notifier"


def read_cells(path):
    text = open(path).read()
    text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    cells = {}
    for name, body in re.findall(r"^module\s+(\w+)\s*\([^)]*\);(.*?)^endmodule", text, re.S | re.M):
        if re.search(r"\b(initial|always|inout|assign)\b", body):
            cells[name] = None  # not a plain gate model, refused if used
            continue
        outputs = [n.strip() for decl in re.findall(r"\boutput\b([^;]*);", body) for n in decl.split(",")]
        inputs = [n.strip() for decl in re.findall(r"\binput\b([^;]*);", body) for n in decl.split(",")]
        local = [n.strip() for decl in re.findall(r"\b(?:wire|reg)\b([^;]*);", body) for n in decl.split(",")]
        prims = []
        for kind, args in re.findall(r"^\s*(\w+)\s*\(([^;]*)\)\s*;", body, re.M):
            if kind not in GATES and not kind.startswith("ihp_"):
                sys.exit(f"inline_cells.py: {name} uses {kind}")
            prims.append((kind, [a.strip() for a in args.split(",")]))
        prims = [(kind, [a[len("delayed_"):] if a.startswith("delayed_") else a for a in args]) for kind, args in prims]
        prims = simplify(prims, set(local) - {"notifier"})
        used = {a for _, args in prims for a in args}
        local = [net for net in local if net in used and not net.startswith("delayed_")]
        cells[name] = (outputs, inputs, local, prims)
    return cells


INVERTED = {"and": "nand", "or": "nor", "xor": "xnor"}


def simplify(prims, local):
    # Merge a constant buffer, an output buffer or an output inverter into the
    # gate that drives it, where the net between them is the cell's own. Each
    # merge keeps the four-state tables: nand is not-and in Verilog, and the
    # buffered gates never drive z.
    changed = True
    while changed:
        changed = False
        uses = {}
        for kind, args in prims:
            for a in args[1:]:
                uses[a] = uses.get(a, 0) + 1
        drivers = {args[0]: i for i, (kind, args) in enumerate(prims)}
        for i, (kind, args) in enumerate(prims):
            out, source = args[0], args[-1]
            if kind == "buf" and out in local and re.fullmatch(r"[0-9]+|[0-9]*'[bh][01]", source):
                source = f"1'b{source}" if source.isdigit() else source
                prims = [(k, [a if a != out else source for a in arg]) for j, (k, arg) in enumerate(prims) if j != i]
                changed = True
                break
            if kind in ("buf", "not") and len(args) == 2 and source in local and uses.get(source) == 1 \
                    and source in drivers:
                driver_kind, driver_args = prims[drivers[source]]
                if kind == "buf" and driver_kind in GATES - {"bufif0", "bufif1", "notif0", "notif1"} \
                        or kind == "buf" and driver_kind.startswith("ihp_"):
                    merged = (driver_kind, [out] + driver_args[1:])
                elif kind == "not" and driver_kind in INVERTED:
                    merged = (INVERTED[driver_kind], [out] + driver_args[1:])
                else:
                    continue
                prims = [merged if j == drivers[source] else p for j, p in enumerate(prims) if j != i]
                changed = True
                break
    return prims


def signal(expr):
    expr = expr.strip()
    return expr + " " if expr.startswith("\\") and not expr.endswith(" ") else expr


def connections(conns):
    return {pin: signal(expr) for pin, expr in re.findall(r"\.(\w+)\s*\((.*?)\)\s*(?=,|$)", conns.strip(), re.S)}


def buffer_aliases(module, cells, instance):
    # A buffer whose output is not a port of the module is dropped, and its
    # output net is read from its input instead. Buffers only pass 0, 1 and
    # x, and their inputs are never left floating, so no value changes.
    ports = {name for decl in re.findall(r"^\s*output\s+(?:\[[^\]]*\]\s*)?([^;]*);", module, re.M)
             for name in re.split(r"\s*,\s*", decl.strip())}
    # Nets that anything but a standard cell reads (macros, submodules,
    # assignments) keep their buffer.
    rest = instance.sub("", module)
    rest = re.sub(r"^[ \t]*(?:input|output|inout|wire|reg)\b[^;]*;", "", rest, flags=re.M)
    rest = re.sub(r"^module\b[^;]*;", "", rest, flags=re.M)
    read = set()
    for token in re.findall(r"\\\S+(?:\s\[\d+\])?|[A-Za-z_][\w$]*(?:\[\d+\])?", rest):
        read.add(token.strip())
        read.add(token.split("[")[0].strip() if not token.startswith("\\") else token.split()[0])
    alias = {}
    for match in instance.finditer(module):
        model = cells.get(match.group(1))
        if not model or len(model[3]) != 1 or model[3][0][0] != "buf" or model[3][0][1][1] not in model[1]:
            continue
        pins = connections(match.group(3))
        out, source = pins.get(model[3][0][1][0]), pins.get(model[3][0][1][1])
        if not out or not source:
            continue
        base = out.strip().split()[0] if out.startswith("\\") else out.strip().split("[")[0]
        if base.lstrip("\\") in ports or base in ports or out.strip() in read or base in read:
            continue
        alias[out.strip()] = source
    for net in list(alias):
        seen = set()
        target = alias[net]
        while target.strip() in alias and target.strip() not in seen:
            seen.add(target.strip())
            target = alias[target.strip()]
        alias[net] = target
    return alias


def two_state(kind, args, count, known):
    # The UDPs of the cells in use, as the tables of sg13g2_udp.v define them.
    # A tied reset leaves a plain flop, so that Verilator sees one clock.
    args = [known.get(a, a) for a in args]
    constant = {"1'b0": "1'b1", "1'b1": "1'b0"}
    if kind in ("not", "buf") and len(args) == 2 and args[1] in constant:
        value = constant[args[1]] if kind == "not" else args[1]
        known[args[0]] = value
        # A net of the cell's own is folded away, but a pin must still be
        # driven (a buffer from a tie cell to a port, for example).
        if args[0].startswith(f"_sdg{count}_"):
            return []
        return [f"  assign {args[0]} = {value};"]
    if kind == "ihp_mux2":
        z, a, b, s = args
        return [f"  assign {z} = {s} ? {b} : {a};"]
    if kind == "ihp_mux4":
        z, a, b, c, d, s0, s1 = args
        return [f"  assign {z} = {s1} ? ({s0} ? {d} : {c}) : ({s0} ? {b} : {a});"]
    if kind == "ihp_dff_r":
        q, _, clk, d, r, _ = args
        state = f"_sdg{count}_state"
        if r == "1'b0":
            return [f"  reg {state};", f"  always @(posedge {clk}) {state} <= {d};", f"  assign {q} = {state};"]
        return [f"  reg {state};", f"  always @(posedge {clk} or posedge {r}) {state} <= {r} ? 1'b0 : {d};",
                f"  assign {q} = {state};"]
    if kind.startswith("ihp_"):
        sys.exit(f"inline_cells.py: no two-state form of {kind}")
    return [f"  {kind} (" + ", ".join(args) + ");"]


def main():
    args = sys.argv[1:]
    binary = args[:1] == ["--two-state"]
    if binary:
        args = args[1:]
    if len(args) != 3:
        sys.exit("usage: inline_cells.py [--two-state] CELLS.v NETLIST.v OUT.v")
    cells = read_cells(args[0])
    text = open(args[1]).read()
    count = 0
    dropped = 0
    instance = re.compile(r"^[ \t]*(sg13g2_\w+)\s+(\\\S+\s|\w+)\s*\((.*?)\);", re.S | re.M)
    alias = {}
    ties = {}

    def expand(match):
        nonlocal count, dropped
        cell, conns = match.group(1), match.group(3)
        if cell not in cells:
            sys.exit(f"inline_cells.py: no model of {cell}")
        if cells[cell] is None:
            sys.exit(f"inline_cells.py: the model of {cell} is not made of primitives")
        outputs, inputs, local, prims = cells[cell]
        pins = connections(conns)
        if any(pins.get(pin) and pins[pin].strip() in alias for pin in outputs):
            dropped += 1
            return ""
        pins = {pin: alias.get(expr.strip(), expr) for pin, expr in pins.items()}
        if binary:
            pins = {pin: ties.get(expr.strip(), expr) if pin in inputs else expr for pin, expr in pins.items()}
        count += 1
        names = {}
        declared = []
        for pin in inputs:
            names[pin] = pins.get(pin) or "1'bz"
        for pin in outputs:
            if pins.get(pin):
                names[pin] = pins[pin]
            else:
                names[pin] = f"_sdg{count}_{pin}"
                declared.append(names[pin])
        for net in local:
            if net == "notifier":
                names[net] = NOTIFIER
            elif net not in names:
                names[net] = f"_sdg{count}_{net}"
                declared.append(names[net])
        lines = []
        if declared:
            lines.append("  wire " + ", ".join(declared) + ";")
        known = {}
        for kind, args in prims:
            args = [names.get(a, a) for a in args]
            if binary:
                lines += two_state(kind, args, count, known)
            else:
                lines.append(f"  {kind} (" + ", ".join(args) + ");")
        return "\n".join(lines)

    out = []
    for module in re.split(r"(?m)^(?=module\s)", text):
        alias = buffer_aliases(module, cells, instance)
        ties = {}
        for match in instance.finditer(module):
            if match.group(1) in ("sg13g2_tiehi", "sg13g2_tielo"):
                for expr in connections(match.group(3)).values():
                    ties[expr.strip()] = "1'b1" if match.group(1) == "sg13g2_tiehi" else "1'b0"
        body = instance.sub(expand, module)
        if NOTIFIER in body:
            body = re.sub(r"\);", f");\n  reg {NOTIFIER};", body, count=1)
        out.append(body)
    with open(args[2], "w") as f:
        f.write("".join(out))
    print(f"inline_cells.py: {count} cells inlined, {dropped} buffers dropped")


if __name__ == "__main__":
    main()
