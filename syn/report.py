#!/usr/bin/env python3
# Summary of make synth: cells, area and slack per unit, and the worst paths.
import json
import re
import sys


def fail(message):
    sys.exit(f"report.py: {message}")


def macro_areas(libs):
    areas = {}
    for lib in libs:
        text = open(lib).read()
        for match in re.finditer(r"\bcell\s*\(\s*\"?(RM_IHPSG13\w+)\"?\s*\)\s*\{.*?\barea\s*:\s*([0-9.eE+-]+)", text, re.S):
            areas[match.group(1)] = float(match.group(2))
    return areas


def read_stat(path, areas):
    with open(path) as f:
        design = json.load(f)["design"]
    unit = {"cells": 0, "flops": 0, "macros": 0, "macro_area": 0.0}
    for kind, count in design["num_cells_by_type"].items():
        if kind.startswith("RM_IHPSG13"):
            if kind not in areas:
                fail(f"no Liberty area for macro {kind}")
            unit["macros"] += count
            unit["macro_area"] += areas[kind] * count
        elif kind.startswith("sg13g2_"):
            unit["cells"] += count
            if kind.startswith(("sg13g2_df", "sg13g2_sdf")):
                unit["flops"] += count
        elif not kind.startswith("sd_"):
            fail(f"cell {kind} in {path} is neither a standard cell, a macro nor a module")
    # Yosys leaves out the area of a netlist without library cells, which
    # the glue of sd_bdm is.
    if "area" not in design:
        if unit["cells"] or unit["macros"]:
            fail(f"{path} has cells but no area")
        design["area"] = 0.0
    unit["area"] = design["area"] - unit["macro_area"]
    return unit


def read_summary(path, keys):
    values = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) != 2:
                fail(f"unparsed line in {path}: {line.strip()}")
            values[fields[0]] = float(fields[1])
    for key in keys:
        if key not in values:
            fail(f"{path} has no {key}")
    return values


def read_endpoints(path):
    # report_checks -format end: endpoint, required, arrival, slack
    rows = []
    row_re = re.compile(r"^(\S+) \(([^)]*)\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((VIOLATED|MET)\)$")
    with open(path) as f:
        for line in f:
            match = row_re.match(line.strip())
            if match:
                rows.append((match.group(1), float(match.group(5))))
    if not rows:
        fail(f"no endpoints parsed from {path}")
    return rows


def read_paths(path):
    paths = []
    start = end = None
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line.startswith("Startpoint:"):
                start = line.split(":", 1)[1].split(" (")[0].strip()
            elif line.startswith("Endpoint:"):
                end = line.split(":", 1)[1].split(" (")[0].strip()
            elif line.endswith("slack (VIOLATED)") or line.endswith("slack (MET)"):
                if start is None or end is None:
                    fail(f"slack without start or end point in {path}")
                paths.append((float(line.split()[0]), start, end))
                start = end = None
    if not paths:
        fail(f"no paths parsed from {path}")
    return paths


# Units that sit once in each lane. sd_tune is listed per lane already.
LANE_UNITS = ("sd_mf", "sd_det", "sd_est", "sd_trk", "sd_map")


def main():
    if "--" not in sys.argv or len(sys.argv) < 6:
        sys.exit("usage: report.py SYNTH_DIR ARITH.txt SUMMARY UNIT... -- MACRO_LIB...")
    split = sys.argv.index("--")
    synth_dir, arith_path, out_path = sys.argv[1:4]
    tops = sys.argv[4:split]
    areas = macro_areas(sys.argv[split + 1:])

    rows = {}
    all_paths = []
    buffered_paths = []
    for top in tops:
        base = f"{synth_dir}/units/{top}"
        row = read_stat(f"{base}/stat.json", areas)
        row.update(read_summary(f"{base}/sta_summary.txt", ("ws_setup", "tns_setup", "ws_hold", "tns_hold")))
        endpoints = read_endpoints(f"{base}/sta_endpoints.txt")
        row["endpoints"] = len(endpoints)
        row["violating"] = sum(1 for _, value in endpoints if value < 0)
        buffered = read_summary(f"{base}/buffered_summary.txt", ("ws_setup", "tns_setup", "inserted"))
        row["ws_buffered"] = buffered["ws_setup"]
        row["tns_buffered"] = buffered["tns_setup"]
        row["inserted"] = int(buffered["inserted"])
        endpoints = read_endpoints(f"{base}/buffered_endpoints.txt")
        row["violating_buffered"] = sum(1 for _, value in endpoints if value < 0)
        rows[top] = row
        all_paths += [(value, top, start, end) for value, start, end in read_paths(f"{base}/sta_paths.txt")]
        buffered_paths += [(value, top, start, end)
                           for value, start, end in read_paths(f"{base}/buffered_paths.txt")]

    glue = read_stat(f"{synth_dir}/units/sd_bdm_glue/stat.json", areas)
    whole = read_summary(f"{synth_dir}/whole/sta_summary.txt", ("ws_setup", "tns_setup", "ws_hold", "tns_hold"))
    whole_endpoints = read_endpoints(f"{synth_dir}/whole/sta_endpoints.txt")
    whole_paths = read_paths(f"{synth_dir}/whole/sta_paths.txt")
    total = {key: glue[key] for key in ("cells", "flops", "area", "macros", "macro_area")}
    for top in tops:
        copies = 2 if top in LANE_UNITS else 1
        for key in total:
            total[key] += copies * rows[top][key]

    with open(arith_path) as f:
        arith = f.read()
    arith_count = re.match(r"paths through more than one multiply or \d+-bit add: (\d+)", arith)
    if not arith_count:
        fail(f"{arith_path} has no count line")

    with open(out_path, "w") as out:
        out.write("UNITS AT THE SLOW CORNER (1.08 V, 125 C), 15.625 ns, one instance each\n")
        out.write("unbuffered netlist, then after repair_design (buffered)\n")
        out.write(f"{'unit':13} {'cells':>7} {'flops':>6} {'area_um2':>10} {'macros':>6} {'macro_um2':>10} "
                  f"{'ws_setup':>9} {'tns_setup':>10} {'viol':>6} {'ends':>6} {'ws_hold':>8} "
                  f"{'buffers':>7} {'ws_buf':>8} {'tns_buf':>9} {'viol_buf':>8}\n")
        for top in tops:
            r = rows[top]
            out.write(f"{top:13} {r['cells']:7d} {r['flops']:6d} {r['area']:10.0f} {r['macros']:6d} {r['macro_area']:10.0f} "
                      f"{r['ws_setup']:9.3f} {r['tns_setup']:10.1f} {r['violating']:6d} {r['endpoints']:6d} {r['ws_hold']:8.3f} "
                      f"{r['inserted']:7d} {r['ws_buffered']:8.3f} {r['tns_buffered']:9.1f} {r['violating_buffered']:8d}\n")
        out.write(f"{'glue':13} {glue['cells']:7d} {glue['flops']:6d} {glue['area']:10.0f}\n")

        out.write("\nWHOLE DESIGN, BOTH LANES (cells before buffering, timing of the glue joined with the buffered units)\n")
        out.write(f"cells {total['cells']}  flops {total['flops']}  cell area {total['area']:.0f} um2  "
                  f"macros {total['macros']}  macro area {total['macro_area']:.0f} um2\n")
        whole_violating = sum(1 for _, value in whole_endpoints if value < 0)
        out.write(f"ws_setup {whole['ws_setup']:.3f}  tns_setup {whole['tns_setup']:.1f}  "
                  f"violating {whole_violating} of {len(whole_endpoints)}  ws_hold {whole['ws_hold']:.3f}\n")
        for value, start, end in whole_paths:
            out.write(f"{value:8.3f}  {start}\n{'':10}-> {end}\n")

        buffered_paths.sort()
        out.write("\nWORST 20 BUFFERED SETUP PATHS OVER ALL UNITS\n")
        for value, top, start, end in buffered_paths[:20]:
            out.write(f"{value:8.3f}  {top:13} {start}\n{'':23}-> {end}\n")

        all_paths.sort()
        out.write("\nWORST 20 UNBUFFERED SETUP PATHS OVER ALL UNITS\n")
        for value, top, start, end in all_paths[:20]:
            out.write(f"{value:8.3f}  {top:8} {start}\n{'':18}-> {end}\n")
        for top in tops:
            out.write(f"\nWORST SETUP PATHS IN {top}\n")
            for value, unit, start, end in all_paths:
                if unit == top and value < 0:
                    out.write(f"{value:8.3f}  {start}\n{'':10}-> {end}\n")
        out.write(f"\nARITHMETIC CHAINS: {arith_count.group(1)} (see {arith_path})\n")
    print(open(out_path).read())


if __name__ == "__main__":
    main()
