#!/usr/bin/env bash
# Lay out one module with the flow, then time it per corner and check it.
set -uo pipefail
name=$1
out=$(realpath -m "$2/$name")
root=$(cd "$(dirname "$0")/.." && pwd)
shift 2

# A run named <unit>_lc2 lays the unit out with 2 channels per lane.
case $name in
  *_lc2) top=${name%_lc2} flow_args=(SD_NICK=$name "SD_DEFINES=-D SD_LANE_CHANNELS=2") ;;
  *) top=$name flow_args=() ;;
esac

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
