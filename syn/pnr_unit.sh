#!/usr/bin/env bash
# Lay out one module with the flow, then time it per corner and check it.
set -uo pipefail
name=$1
out=$(realpath -m "$2/$name")
root=$(cd "$(dirname "$0")/.." && pwd)
shift 2

# A reduced run takes its top and defines from syn/reduced.txt.
reduced=$(awk -v run="$name" '$1 == run { $1 = ""; print }' "$root/syn/reduced.txt")
if [ -n "$reduced" ]; then
  read -r top defines <<<"$reduced"
  flow_args=(SD_NICK=$name "SD_DEFINES=$defines")
else
  top=$name flow_args=()
fi

mkdir -p "$out/orfs"
start=$(date +%s)
TMPDIR=/tmp make -C "$out/orfs" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  SD_TOP="$top" "${flow_args[@]}" "$@" finish >"$out/orfs.log" 2>&1
status=$?
echo "flow_status $status" >"$out/run.txt"
echo "flow_seconds $(($(date +%s) - start))" >>"$out/run.txt"
if [ $status -ne 0 ]; then
  echo "pnr_unit.sh: flow of $top failed, see $out/orfs.log"
  exit 1
fi

results=$out/orfs/results/ihp-sg13g2/$name/base
export SD_TOP=$top SD_RESULTS=$results SD_OUT=$out SD_SDC=$root/syn/constraint.sdc
openroad -no_init -no_splash -exit "$root/syn/pnr_sta.tcl" >"$out/pnr_sta.log" 2>&1 || {
  echo "pnr_unit.sh: timing of $top failed, see $out/pnr_sta.log"
  exit 1
}
echo "pnr_unit.sh: $top done"
