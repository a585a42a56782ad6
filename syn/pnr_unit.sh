#!/usr/bin/env bash
# Lay out one module with the flow, then time it per corner and check it.
set -uo pipefail
name=$1
out=$(realpath -m "$2/$name")
root=$(cd "$(dirname "$0")/.." && pwd)
shift 2

# Every layout run is listed in syn/runs.txt.
source "$root/syn/runs.sh"
if ! run_lookup "$name"; then
  echo "pnr_unit.sh: $name is not a run of syn/runs.txt"
  exit 1
fi
top=$run_top
flow_args=(SD_NICK=$name "SD_DEFINES=$run_defines" "SD_PARAMS=$run_params" "SD_LEAVE_OUT=$run_leave_out")

mkdir -p "$out/orfs"
start=$(date +%s)
TMPDIR=/tmp make -C "$out/orfs" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  SD_TOP="$top" "${flow_args[@]}" "$@" finish >"$out/orfs.log" 2>&1
status=$?
echo "flow_status $status" >"$out/run.txt"
echo "flow_seconds $(($(date +%s) - start))" >>"$out/run.txt"
if [ $status -ne 0 ]; then
  echo "pnr_unit.sh: flow of $name failed, see $out/orfs.log"
  exit 1
fi

results=$out/orfs/results/ihp-sg13g2/$name/base
export SD_TOP=$top SD_RESULTS=$results SD_OUT=$out SD_SDC=$root/syn/constraint.sdc
openroad -no_init -no_splash -exit "$root/syn/pnr_sta.tcl" >"$out/pnr_sta.log" 2>&1 || {
  echo "pnr_unit.sh: timing of $name failed, see $out/pnr_sta.log"
  exit 1
}

# Cells after the run's own flow synthesis, the base of the hold buffer share
SD_NETLIST=$results/1_2_yosys.v SD_LIBS=$SD_SLOW_LIBS TMPDIR=/tmp \
  yosys -q -l "$out/stat.log" -c "$root/syn/stat.tcl" >/dev/null 2>&1 || {
  echo "pnr_unit.sh: cell count of $name failed, see $out/stat.log"
  exit 1
}
echo "pnr_unit.sh: $name done"
