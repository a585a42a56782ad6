#!/usr/bin/env python3
"""Draw 30 mutant lines across the units into dv/mutants.tsv.

Lines are drawn once with shuf from a fixed random source, half of them in
control logic. The mutants are deliberate test bugs, applied to a copy only.
A row whose line is gone leaves the table, and `--add CLASS N SEED unit...`
then appends N new rows of that class drawn from a new source; rows are
never drawn again.
"""
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttests\n"

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r">>>", ">>"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|_en\b|count|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|input|output|logic|parameter|localparam|typedef|import|module|endmodule|`)")


def candidates(unit):
    rows = []
    for path in sorted(Path("rtl", unit).glob("*.sv")):
        text = path.read_text().splitlines()
        if any("generated" in line.lower() for line in text[:5]):
            continue
        in_assertions = False
        for number, line in enumerate(text, 1):
            if line.strip().startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if in_assertions:
                if line.strip().startswith("`endif"):
                    in_assertions = False
                continue
            if SKIP.match(line) or "<=" not in line and "=" not in line and "if" not in line:
                continue
            code = line.split("//")[0]
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = code.replace(re.search(pattern, code).group(0), replacement, 1)
                    new_line = new + line[len(code):]
                    kind = "control" if CONTROL.search(code) else "datapath"
                    rows.append((str(path), number, kind, line, new_line))
                    break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    Path("/tmp/mutant_seed").write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/mutant_seed"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True).stdout
    return [line for line in out.splitlines() if line]


def add(klass, count, seed, units):
    text = TABLE.read_text().splitlines()
    taken = {(r.split("\t")[2], r.split("\t")[5]) for r in text[1:]}
    # the first draw numbered its rows M01 to M30
    last = max(30, max(int(r.split("\t")[0][1:]) for r in text[1:]))
    pool = [row + (unit,) for unit in units for row in candidates(unit)]
    subset = [r for r in pool if r[2] == klass and (r[0], r[3].strip()) not in taken]
    rows = []
    for key in shuf([str(i) for i in range(len(subset))], count, seed):
        path, number, kind, old, new, unit = subset[int(key)]
        rows.append([unit, path, str(number), kind, old.strip(), new.strip(), unit])
    rows.sort(key=lambda r: (r[1], int(r[2])))
    lines = [f"M{last + i:02d}\t" + "\t".join(r) for i, r in enumerate(rows, 1)]
    TABLE.write_text("\n".join(text) + "\n" + "\n".join(lines) + "\n")


def main():
    if sys.argv[1:2] == ["--add"]:
        add(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5:])
        return
    if TABLE.exists():
        sys.exit("dv/mutants.tsv exists: lines are drawn once")
    units = sys.argv[1:]
    pool = [row + (unit,) for unit in units for row in candidates(unit)]
    rows = []
    for kind in ("control", "datapath"):
        subset = [r for r in pool if r[2] == kind]
        for key in shuf([str(i) for i in range(len(subset))], 15, kind):
            path, number, klass, old, new, unit = subset[int(key)]
            rows.append([unit, path, str(number), klass, old.strip(), new.strip(), unit])
    rows.sort(key=lambda r: (r[1], int(r[2])))
    lines = [f"M{i:02d}\t" + "\t".join(r) for i, r in enumerate(rows, 1)]
    TABLE.write_text(HEADER + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
