#!/usr/bin/env python3
# Check the layout runs of make pnr: routing, router DRC and slack per corner.
import re
import sys

SUMMARY_KEYS = (
    "ws_setup_slow", "tns_setup_slow", "ws_hold_slow", "tns_hold_slow",
    "ws_setup_fast", "tns_setup_fast", "ws_hold_fast", "tns_hold_fast",
    "std_cells", "flops", "std_area", "macros", "macro_area", "core_area", "utilization",
    "routed_nets", "unrouted_nets",
)


class Missing(Exception):
    pass


def read_pairs(path):
    try:
        with open(path) as f:
            lines = f.read().splitlines()
    except OSError:
        raise Missing(f"{path} is missing")
    values = {}
    for line in lines:
        fields = line.split()
        if len(fields) != 2:
            raise Missing(f"unparsed line in {path}: {line}")
        values[fields[0]] = fields[1]
    return values


def router_violations(unit_dir, top):
    # The router's last count, and the violations in its final report
    log = f"{unit_dir}/orfs/logs/ihp-sg13g2/{top}/base/5_2_route.log"
    report = f"{unit_dir}/orfs/reports/ihp-sg13g2/{top}/base/5_route_drc.rpt"
    try:
        with open(log) as f:
            counts = re.findall(r"Number of violations = (\d+)", f.read())
    except OSError:
        raise Missing(f"{log} is missing")
    if not counts:
        raise Missing(f"{log} has no violation count")
    try:
        with open(report) as f:
            listed = sum(1 for line in f if line.startswith("violation type"))
    except OSError:
        raise Missing(f"{report} is missing")
    return int(counts[-1]), listed


def check_unit(build, top):
    unit_dir = f"{build}/{top}"
    run = read_pairs(f"{unit_dir}/run.txt")
    if run.get("flow_status") != "0":
        raise Missing(f"flow of {top} ended with status {run.get('flow_status')}, see {unit_dir}/orfs.log")
    summary = read_pairs(f"{unit_dir}/pnr_summary.txt")
    row = {"seconds": int(run["flow_seconds"])}
    for key in SUMMARY_KEYS:
        if key not in summary:
            raise Missing(f"{unit_dir}/pnr_summary.txt has no {key}")
        try:
            row[key] = float(summary[key])
        except ValueError:
            raise Missing(f"{key} in {unit_dir}/pnr_summary.txt is not a number")
    row["drc"], row["drc_listed"] = router_violations(unit_dir, top)
    problems = []
    if row["unrouted_nets"] > 0:
        problems.append(f"{int(row['unrouted_nets'])} unrouted nets")
    if row["drc"] > 0 or row["drc_listed"] > 0:
        problems.append(f"{row['drc']} router DRC violations ({row['drc_listed']} in the report)")
    for key in ("ws_setup_slow", "ws_hold_slow", "ws_setup_fast", "ws_hold_fast"):
        if row[key] < 0:
            problems.append(f"{key} {row[key]:.3f} ns")
    return row, problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py PNR_BUILD UNIT...")
    build = sys.argv[1]
    failed = False
    print(f"{'unit':8} {'cells':>7} {'flops':>6} {'area_um2':>10} {'macros':>6} {'core_um2':>10} {'util':>5} "
          f"{'setup_s':>8} {'tns_s':>8} {'hold_s':>7} {'setup_f':>8} {'hold_f':>7} {'tns_hf':>7} "
          f"{'drc':>4} {'unrouted':>8} {'minutes':>7}")
    for top in sys.argv[2:]:
        try:
            row, problems = check_unit(build, top)
        except Missing as error:
            print(f"{top:8} FAIL: {error}")
            failed = True
            continue
        print(f"{top:8} {int(row['std_cells']):7d} {int(row['flops']):6d} {row['std_area']:10.0f} "
              f"{int(row['macros']):6d} {row['core_area']:10.0f} {row['utilization']:5.2f} "
              f"{row['ws_setup_slow']:8.3f} {row['tns_setup_slow']:8.2f} {row['ws_hold_slow']:7.3f} "
              f"{row['ws_setup_fast']:8.3f} {row['ws_hold_fast']:7.3f} {row['tns_hold_fast']:7.2f} "
              f"{row['drc']:4d} {int(row['unrouted_nets']):8d} {row['seconds'] / 60:7.1f}")
        for problem in problems:
            print(f"{top:8} FAIL: {problem}")
            failed = True
    if failed:
        sys.exit("pnr_check.py: layout checks failed")
    print("pnr_check.py: every unit routed, no router DRC violation, no negative slack at slow and fast")


if __name__ == "__main__":
    main()
