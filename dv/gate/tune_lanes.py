#!/usr/bin/env python3
# Give the two lane netlists of sd_tune their own module names and write an
# sd_tune with the LANE parameter of the RTL that picks one of them, so that
# sd_lane can stay RTL around the netlists.
# usage: tune_lanes.py LANE0.v LANE1.v OUT.v
import re
import sys


def renamed(path, name):
    with open(path) as f:
        text = f.read()
    if not re.search(r"^module sd_tune\b", text, re.M):
        sys.exit(f"tune_lanes.py: no module sd_tune in {path}")
    return re.sub(r"^module sd_tune\b", f"module {name}", text, count=1, flags=re.M), text


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: tune_lanes.py LANE0.v LANE1.v OUT.v")
    lane0, text = renamed(sys.argv[1], "sd_tune_lane0")
    lane1, _ = renamed(sys.argv[2], "sd_tune_lane1")
    body = re.search(r"^module sd_tune\b.*?\);(.*?)^endmodule", text, re.S | re.M).group(1)
    ports = re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+)\s*;", body, re.M)
    if not ports:
        sys.exit("tune_lanes.py: no ports found")
    lines = ["module sd_tune #(", "    parameter int LANE = 0", ") ("]
    lines.append(",\n".join(f"    {direction} wire {width or ''}{name}" for direction, width, name in ports))
    lines.append(");")
    for lane in (0, 1):
        lines.append(f"  if (LANE == {lane}) begin : g_lane{lane}")
        lines.append(f"    sd_tune_lane{lane} u_gate (")
        lines.append(",\n".join(f"        .{name}({name})" for _, _, name in ports))
        lines.append("    );")
        lines.append("  end")
    lines.append("endmodule")
    with open(sys.argv[3], "w") as out:
        out.write(lane0 + "\n" + lane1 + "\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
