#!/usr/bin/env python3
# Check the layout runs of make pnr: routing, router DRC, slack per corner and hold buffers.
import json
import os
import re
import sys

SUMMARY_KEYS = (
    "ws_setup_slow", "tns_setup_slow", "ws_hold_slow", "tns_hold_slow",
    "ws_setup_fast", "tns_setup_fast", "ws_hold_fast", "tns_hold_fast",
    "std_cells", "flops", "std_area", "macros", "macro_area", "core_area", "utilization",
    "routed_nets", "unrouted_nets",
    "ref_arrival_in_slow", "ref_arrival_out_slow", "tree_min_slow", "tree_max_slow",
    "ref_arrival_in_fast", "ref_arrival_out_fast", "tree_min_fast", "tree_max_fast",
)

# Hold buffers above this share of the synthesized cells are fixed in the RTL
# or the floorplan, not accepted from the flow.
HOLD_SHARE_LIMIT = 0.05

# Hold repair runs after clock tree synthesis and after global routing.
HOLD_LOGS = ("4_1_cts.log", "5_1_grt.log")

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "syn_runs_table.rst"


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


def read_runs():
    # run, top, defines, parameters, left-out modules (syn/runs.txt)
    path = f"{ROOT}/syn/runs.txt"
    runs = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 5:
                sys.exit(f"pnr_check.py: unparsed line in {path}: {line.strip()}")
            name, top, defines, params, left_out = fields
            runs[name] = {
                "top": top,
                "defines": [] if defines == "-" else defines.split(","),
                "params": [] if params == "-" else params.split(","),
                "left_out": [] if left_out == "-" else left_out.split(","),
            }
    return runs


def router_violations(log_dir, report_dir):
    # The router's last count, and the violations in its final report
    log = f"{log_dir}/5_2_route.log"
    report = f"{report_dir}/5_route_drc.rpt"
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


def hold_buffers(log_dir):
    # Every hold repair says either that it found no violation or how many
    # endpoints failed, and then how many buffers it inserted, if any.
    total = 0
    for name in HOLD_LOGS:
        log = f"{log_dir}/{name}"
        try:
            with open(log) as f:
                text = f.read()
        except OSError:
            raise Missing(f"{log} is missing")
        repairs = re.findall(r"No hold violations found\.|Found \d+ endpoints with hold violations\.", text)
        if not repairs:
            raise Missing(f"{log} has no hold repair report")
        total += sum(int(n) for n in re.findall(r"Inserted (\d+) hold buffers\.", text))
    return total


def synth_cells(path):
    # Standard cells of the run's flow synthesis (yosys stat -json)
    try:
        with open(path) as f:
            design = json.load(f)["design"]
    except (OSError, ValueError, KeyError):
        raise Missing(f"{path} is missing or unreadable")
    return sum(count for kind, count in design["num_cells_by_type"].items() if kind.startswith("sg13g2_"))


def check_run(build, name):
    run_dir = f"{build}/{name}"
    log_dir = f"{run_dir}/orfs/logs/ihp-sg13g2/{name}/base"
    report_dir = f"{run_dir}/orfs/reports/ihp-sg13g2/{name}/base"
    run = read_pairs(f"{run_dir}/run.txt")
    if run.get("flow_status") != "0":
        raise Missing(f"flow of {name} ended with status {run.get('flow_status')}, see {run_dir}/orfs.log")
    summary = read_pairs(f"{run_dir}/pnr_summary.txt")
    row = {"seconds": int(run["flow_seconds"])}
    for key in SUMMARY_KEYS:
        if key not in summary:
            if key.startswith(("ref_arrival", "tree_")):
                raise Missing(f"{run_dir}/pnr_summary.txt has no {key}: the final SDC of {name} times "
                              "no port from a reference flop, or its paths were not reported")
            raise Missing(f"{run_dir}/pnr_summary.txt has no {key}")
        try:
            row[key] = float(summary[key])
        except ValueError:
            raise Missing(f"{key} in {run_dir}/pnr_summary.txt is not a number")
    row["drc"], row["drc_listed"] = router_violations(log_dir, report_dir)
    row["hold_buffers"] = hold_buffers(log_dir)
    row["cells"] = synth_cells(f"{run_dir}/stat.json")
    if row["cells"] == 0:
        raise Missing(f"{run_dir}/stat.json counts no standard cell")
    row["hold_share"] = row["hold_buffers"] / row["cells"]
    problems = []
    if row["unrouted_nets"] > 0:
        problems.append(f"{int(row['unrouted_nets'])} unrouted nets")
    if row["drc"] > 0 or row["drc_listed"] > 0:
        problems.append(f"{row['drc']} router DRC violations ({row['drc_listed']} in the report)")
    for key in ("ws_setup_slow", "ws_hold_slow", "ws_setup_fast", "ws_hold_fast"):
        if row[key] < 0:
            problems.append(f"{key} {row[key]:.3f} ns")
    # ports are captured and launched at the corner's own tree
    for corner in ("slow", "fast"):
        low, high = row[f"tree_min_{corner}"], row[f"tree_max_{corner}"]
        for side in ("in", "out"):
            arrival = row[f"ref_arrival_{side}_{corner}"]
            if not low <= arrival <= high:
                problems.append(f"port clock at {arrival:.3f} ns on the {side}put paths, outside the "
                                f"{corner} tree's {low:.3f} to {high:.3f} ns")
    if row["hold_share"] > HOLD_SHARE_LIMIT:
        problems.append(f"{row['hold_buffers']} hold buffers, {100 * row['hold_share']:.1f} % of "
                        f"{row['cells']} cells, over {100 * HOLD_SHARE_LIMIT:.0f} %")
    return row, problems


def table_row(name, run, row):
    # One row of the table of runs in doc/units/syn.rst
    modules = f"``{run['top']}``"
    if run["left_out"]:
        modules += " without " + ", ".join(f"``{m}``" for m in run["left_out"])
    defines = ", ".join(f"``{d}``" for d in run["defines"] + run["params"]) or "none"
    cells = [
        f"``{name}``", modules, defines, f"{row['cells']:,}",
        f"{row['hold_buffers']:,} ({100 * row['hold_share']:.1f} %)", f"{int(row['routed_nets']):,}",
        f"{row['drc']}",
        f"{row['ws_setup_slow']:.3f} / {row['ws_hold_slow']:.3f}",
        f"{row['ws_setup_fast']:.3f} / {row['ws_hold_fast']:.3f}",
        f"{row['seconds'] / 3600:.1f} h",
    ]
    lines = [f"   * - {cells[0]}"] + [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(lines)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py PNR_BUILD RUN...")
    build = sys.argv[1]
    runs = read_runs()
    failed = False
    rows = []
    print(f"{'run':18} {'cells':>7} {'hold':>6} {'share':>6} {'nets':>7} {'drc':>4} {'unrouted':>8} "
          f"{'setup_s':>8} {'hold_s':>7} {'setup_f':>8} {'hold_f':>7} {'tns_hf':>7} "
          f"{'ref_s':>6} {'ref_f':>6} {'util':>5} {'hours':>5}")
    for name in sys.argv[2:]:
        if name not in runs:
            print(f"{name:18} FAIL: not a run of syn/runs.txt")
            failed = True
            continue
        try:
            row, problems = check_run(build, name)
        except Missing as error:
            print(f"{name:18} FAIL: {error}")
            failed = True
            continue
        print(f"{name:18} {row['cells']:7d} {row['hold_buffers']:6d} {100 * row['hold_share']:5.1f}% "
              f"{int(row['routed_nets']):7d} {row['drc']:4d} {int(row['unrouted_nets']):8d} "
              f"{row['ws_setup_slow']:8.3f} {row['ws_hold_slow']:7.3f} "
              f"{row['ws_setup_fast']:8.3f} {row['ws_hold_fast']:7.3f} {row['tns_hold_fast']:7.2f} "
              f"{row['ref_arrival_in_slow']:6.3f} {row['ref_arrival_in_fast']:6.3f} "
              f"{row['utilization']:5.2f} {row['seconds'] / 3600:5.1f}")
        rows.append(table_row(name, runs[name], row))
        for problem in problems:
            print(f"{name:18} FAIL: {problem}")
            failed = True
    with open(f"{build}/{TABLE}", "w") as f:
        f.write("\n".join(rows) + "\n")
    print(f"pnr_check.py: table rows of the finished runs in {build}/{TABLE}")
    if failed:
        sys.exit("pnr_check.py: layout checks failed")
    print("pnr_check.py: every run routed, no router DRC violation, no negative slack at slow and fast, "
          f"hold buffers within {100 * HOLD_SHARE_LIMIT:.0f} % of cells")


if __name__ == "__main__":
    main()
