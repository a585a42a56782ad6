#!/usr/bin/env bash
# Synthesize one module with the flow, then count its cells and time it.
set -euo pipefail
top=$1
out=$(realpath -m "$2/$top")
root=$(cd "$(dirname "$0")/.." && pwd)
libs=$3

mkdir -p "$out/orfs"
TMPDIR=/tmp make -C "$out/orfs" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  SD_TOP="$top" NUM_CORES=1 synth >"$out/orfs.log" 2>&1 || {
  echo "synth_unit.sh: flow synthesis of $top failed, see $out/orfs.log"
  exit 1
}

netlist=$out/orfs/results/ihp-sg13g2/$top/base/1_2_yosys.v
export SD_TOP=$top SD_LIBS=$libs SD_NETLIST=$netlist SD_OUT=$out SD_SDC=$root/syn/constraint.sdc
TMPDIR=/tmp yosys -q -l "$out/stat.log" -c "$root/syn/stat.tcl"
sta -no_init -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  echo "synth_unit.sh: timing of $top failed, see $out/sta.log"
  exit 1
}
echo "synth_unit.sh: $top done"
