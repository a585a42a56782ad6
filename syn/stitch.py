#!/usr/bin/env python3
# Join the unit netlists and the glue of sd_bdm into one netlist.
# Each unit keeps its own submodules under a prefix, because two units may
# hold different modules of the same name (RAM wrappers of other sizes).
import re
import sys

NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
MODULE_RE = re.compile(r"^module " + NAME + r"(\s*\(.*)$")
INSTANCE_RE = re.compile(r"^(\s+)" + NAME + r"(\s+(?:#\(|" + NAME + r"\s*\().*)$")


def fail(message):
    sys.exit(f"stitch.py: {message}")


def renamed(name, prefix):
    if name.startswith("\\"):
        return "\\" + prefix + name[1:]
    return prefix + name


def unit_lines(path, top, nick):
    with open(path) as f:
        text = f.read()
    modules = [m.group(1) for m in re.finditer(r"^module " + NAME, text, re.M)]
    if top not in modules:
        fail(f"{path} does not define {top}")
    names = {name: renamed(name, nick + "__") for name in modules}
    names[top] = nick
    for line in text.splitlines():
        match = MODULE_RE.match(line)
        if match:
            yield f"module {names[match.group(1)]}{match.group(2)}"
            continue
        match = INSTANCE_RE.match(line)
        if match and match.group(2) in names:
            yield f"{match.group(1)}{names[match.group(2)]}{match.group(3)}"
            continue
        yield line


def glue_lines(path, units):
    # A unit instance in the glue carries its parameters. Only LANE matters,
    # and it picks the netlist of the matching lane.
    with open(path) as f:
        lines = f.read().splitlines()
    out = []
    index = 0
    found = set()
    while index < len(lines):
        line = lines[index]
        match = re.match(r"^(\s+)(\w+) #\($", line)
        if match and match.group(2) in units:
            cell = match.group(2)
            lane = None
            index += 1
            while not lines[index].lstrip().startswith(")"):
                param = re.match(r"^\s+\.LANE\((\d+)'b([01]+)\),?$", lines[index])
                if param:
                    lane = int(param.group(2), 2)
                index += 1
            tail = re.match(r"^\s+\)\s+(\S+ \()$", lines[index])
            if not tail:
                fail(f"unexpected line after parameters of {cell} in {path}: {lines[index]}")
            if cell == "sd_tune" and lane == 1:
                cell = "sd_tune_lane1"
            found.add(cell)
            out.append(f"{match.group(1)}{cell} {tail.group(1)}")
        else:
            out.append(line)
        index += 1
    return out, found


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: stitch.py OUT.v GLUE.v NICK:TOP:NETLIST...")
    out_path, glue_path = sys.argv[1:3]
    units = {}
    for spec in sys.argv[3:]:
        nick, top, path = spec.split(":", 2)
        units[nick] = (top, path)
    tops = {top for top, _ in units.values()}
    glue, found = glue_lines(glue_path, tops)
    plain = re.findall(r"^\s+(sd_\w+) (?!#)\S+ \($", "\n".join(glue), re.M)
    found |= set(plain)
    missing = found - set(units)
    if missing:
        fail(f"no netlist for {' '.join(sorted(missing))}")
    with open(out_path, "w") as out:
        out.write("\n".join(glue) + "\n")
        for nick, (top, path) in units.items():
            for line in unit_lines(path, top, nick):
                out.write(line + "\n")
    print(f"stitch.py: {out_path} holds the glue and {len(units)} unit netlists")


if __name__ == "__main__":
    main()
