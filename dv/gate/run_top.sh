#!/usr/bin/env bash
# Top-level test in Verilator with some units taken from synthesized netlists.
# usage: run_top.sh BUILD TEST CELLS.v [MODEL.v | UNIT=NETLIST]...
# CELLS.v is the PDK's cell library and the models are its functional SRAM
# models, read with FUNCTIONAL. sd_tune takes two netlists, sd_tune=LANE0.v
# and sd_tune_lane1=LANE1.v. The other lane units have no lane parameter,
# so one netlist serves both lanes.
#
# sd_bdm=CHIP.v takes the whole chip from the netlist of syn/stitch.py and
# no unit netlist beside it. Only the packages of the RTL are kept, and the
# lane tap of the testbench is left out, because the netlist has no sd_lane
# to bind it into. GATE_DRY_RUN=1 writes and prints the file list and stops
# before the cells are inlined.
#
# Each netlist has its cells replaced by their primitives, with the flops
# written as always blocks (inline_cells.py --two-state). Verilator needs
# about 9 KB per cell instance of a cell library, and it cannot run the
# PDK's flop UDPs.
set -euo pipefail
build=$(realpath -m "$1")
test=$2
cells=$(realpath "$3")
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# RTL of every unit that is not replaced, packages of all of them
declare -A netlist
models=()
for pair in "$@"; do
  if [[ $pair != *=* ]]; then
    test -f "$pair" || { echo "run_top.sh: $pair missing"; exit 1; }
    models+=("$(realpath "$pair")")
    continue
  fi
  unit=${pair%%=*}
  netlist[$unit]=$(realpath "${pair#*=}")
  test -f "${netlist[$unit]}" || { echo "run_top.sh: ${netlist[$unit]} missing"; exit 1; }
done
names="${!netlist[*]}"
chip=0
if [ -n "${netlist[sd_bdm]:-}" ]; then
  [ ${#netlist[@]} = 1 ] || {
    echo "run_top.sh: sd_bdm takes the whole chip, with no unit netlist beside it"
    exit 1
  }
  chip=1
fi
dry=${GATE_DRY_RUN:-0}
mkdir -p "$build/netlists"
for unit in "${!netlist[@]}"; do
  [ "$dry" = 1 ] || python3 dv/gate/inline_cells.py --two-state "$cells" "${netlist[$unit]}" "$build/netlists/$unit.v" >/dev/null
  netlist[$unit]=$build/netlists/$unit.v
done
files=$build/files.f
: >"$files"
for file in $(syn/flist.sh rtl/sd_bdm.f); do
  dir=$(basename "$(dirname "$file")")
  keep=1
  if [ $chip = 1 ] && [[ $file != *_pkg.sv ]]; then
    keep=0
  fi
  for unit in "${!netlist[@]}"; do
    if [ "$dir" = "${unit#sd_}" ] && [[ $file != *_pkg.sv ]]; then
      keep=0
    fi
  done
  [ $keep = 1 ] && echo "$file" >>"$files"
done
if [ -n "${netlist[sd_tune]:-}" ] || [ -n "${netlist[sd_tune_lane1]:-}" ]; then
  [ -n "${netlist[sd_tune]:-}" ] && [ -n "${netlist[sd_tune_lane1]:-}" ] || {
    echo "run_top.sh: sd_tune needs the netlists of both lanes"
    exit 1
  }
  [ "$dry" = 1 ] || python3 dv/gate/tune_lanes.py "${netlist[sd_tune]}" "${netlist[sd_tune_lane1]}" "$build/sd_tune_lanes.v"
  unset 'netlist[sd_tune]' 'netlist[sd_tune_lane1]'
  echo "$build/sd_tune_lanes.v" >>"$files"
fi
for unit in "${!netlist[@]}"; do
  echo "${netlist[$unit]}" >>"$files"
done
printf '%s\n' "${models[@]}" >>"$files"
if [ $chip = 1 ]; then
  grep -v -e '^-f rtl/sd_bdm.f' -e '^dv/top/sd_top_lane_tap.sv' dv/top/files.f >>"$files"
else
  grep -v '^-f rtl/sd_bdm.f' dv/top/files.f >>"$files"
fi
if [ "$dry" = 1 ]; then
  cat "$files"
  exit 0
fi

# Wall time and peak memory of each step go to *.time. /usr/bin/time gives
# the largest single process, and the sampler adds up the step's whole
# process tree, which is what a parallel compile takes from the machine.
peak_tree() {
  ps -eo pid=,ppid=,rss= | awk -v root="$1" '
    { parent[$1] = $2; rss[$1] = $3 }
    END {
      for (pid in rss) {
        for (up = pid; up != "" && up != 0 && up != root; up = parent[up]) {}
        if (up == root) sum += rss[pid]
      }
      print sum + 0
    }'
}
measure() {
  local record=$1 pid peak=0 sum status=0
  shift
  /usr/bin/time -f "%e s, %M KB" -o "$record" "$@" &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    sum=$(peak_tree "$pid")
    ((sum > peak)) && peak=$sum
    sleep 5
  done
  wait "$pid" || status=$?
  echo "$peak KB in all processes" >>"$record"
  return $status
}

# The C++ is split into files and functions of a few thousand statements,
# and every file is compiled on its own by GATE_JOBS jobs. Output groups are
# off and parallel builds forced, because Verilator would otherwise join the
# files again into one translation unit per build job, or into one in all. The fast code is compiled at -O1 rather
# than -Os to shorten the compile of the long straight code of a netlist.
jobs=${GATE_JOBS:-3}
measure "$build/verilate.time" \
  verilator --cc --exe --main --timing --assert -O2 --verilate-jobs "$jobs" \
  --output-split 20000 --output-split-cfuncs 4000 --output-groups 0 \
  --x-assign unique --x-initial unique -DFUNCTIONAL \
  -Wno-fatal -Wno-lint -Wno-style --top-module tb -Mdir "$build/obj" -o Vtb \
  -f "$files" >"$build/build.log" 2>&1 || {
  echo "run_top.sh: Verilator failed, see $build/build.log"
  exit 1
}
measure "$build/compile.time" \
  make -j "$jobs" -C "$build/obj" -f Vtb.mk VM_PARALLEL_BUILDS=1 OPT_FAST=-O1 >>"$build/build.log" 2>&1 || {
  echo "run_top.sh: C++ compile failed, see $build/build.log"
  exit 1
}
mkdir -p "$build/out"
(cd "$build/out" && /usr/bin/time -f "%e s, %M KB" -o "$build/$test.time" timeout "${GATE_TIMEOUT:-14400}" \
  "$build/obj/Vtb" +verilator+rand+reset+2 +verilator+seed+7 "+test=$test") >"$build/$test.log" 2>&1 || true
if grep -q "^TEST PASSED" "$build/$test.log"; then
  echo "run_top.sh: $test passed with netlists of $names"
  for step in verilate compile "$test"; do
    echo "  $step: $(sed ':a;N;s/\n/, /;ba' "$build/$step.time")"
  done
else
  echo "run_top.sh: $test failed, see $build/$test.log"
  exit 1
fi
