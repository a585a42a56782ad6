#!/usr/bin/env bash
# Synthesize one module with the flow, then count its cells and time it.
set -euo pipefail
name=$1
out=$(realpath -m "$2/$name")
root=$(cd "$(dirname "$0")/.." && pwd)
libs=$3
lefs=$4

# The second lane's sd_tune differs by its LANE parameter. The glue run
# keeps only sd_bdm and sd_lane, with every unit left as a black box. The
# flow stops at the netlist, because OpenSTA cannot read the parameters
# that the glue netlist passes to the boxes.
units="sd_fe sd_chan sd_tune sd_mf sd_det sd_est sd_trk sd_map sd_btp sd_dma sd_regs"
case $name in
  sd_tune_lane1) flow_args=(SD_TOP=sd_tune SD_NICK=$name "SD_PARAMS=LANE 1") top=sd_tune ;;
  sd_bdm_glue) flow_args=(SD_TOP=sd_bdm SD_NICK=$name "SD_BLACKBOXES=$units") top=sd_bdm ;;
  *) flow_args=(SD_TOP=$name) top=$name ;;
esac

# A layout run takes its top, defines, parameters and left-out modules from
# syn/runs.txt.
source "$root/syn/runs.sh"
if run_lookup "$name"; then
  top=$run_top
  flow_args=(SD_TOP=$top SD_NICK=$name "SD_DEFINES=$run_defines" "SD_PARAMS=$run_params"
    "SD_LEAVE_OUT=$run_leave_out")
fi

mkdir -p "$out/orfs"
start=$(date +%s)
TMPDIR=/tmp make -C "$out/orfs" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  "${flow_args[@]}" NUM_CORES=1 "results/ihp-sg13g2/$name/base/1_2_yosys.v" >"$out/orfs.log" 2>&1 || {
  echo "synth_unit.sh: flow synthesis of $name failed, see $out/orfs.log"
  exit 1
}
echo "synth_seconds $(($(date +%s) - start))" >"$out/run.txt"

netlist=$out/orfs/results/ihp-sg13g2/$name/base/1_2_yosys.v
export SD_TOP=$top SD_LIBS=$libs SD_NETLIST=$netlist SD_OUT=$out SD_SDC=$root/syn/constraint.sdc
if [ "$name" = sd_bdm_glue ]; then
  SD_BLACKBOXES=$units TMPDIR=/tmp yosys -q -l "$out/stat.log" -c "$root/syn/stat.tcl"
  echo "synth_unit.sh: $name done"
  exit 0
fi
TMPDIR=/tmp yosys -q -l "$out/stat.log" -c "$root/syn/stat.tcl"
sta -no_init -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  echo "synth_unit.sh: timing of $name failed, see $out/sta.log"
  exit 1
}
SD_LEFS=$lefs openroad -no_init -no_splash -exit "$root/syn/buffer_sta.tcl" >"$out/buffer_sta.log" 2>&1 || {
  echo "synth_unit.sh: buffered timing of $name failed, see $out/buffer_sta.log"
  exit 1
}
echo "synth_unit.sh: $name done"
