#!/usr/bin/env bash
# Top-level test in Verilator with some units taken from synthesized netlists.
# usage: run_top.sh BUILD TEST CELLS.v UNIT=NETLIST...
#
# The cells are the functions of the Liberty file, written out by Yosys,
# because Verilator leaves the delayed clock and data nets of the PDK's
# Verilog flops undriven once it drops their specify blocks.
set -euo pipefail
build=$(realpath -m "$1")
test=$2
cells=$(realpath "$3")
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# RTL of every unit that is not replaced, packages of all of them
declare -A netlist
for pair in "$@"; do
  unit=${pair%%=*}
  netlist[$unit]=$(realpath "${pair#*=}")
  test -f "${netlist[$unit]}" || { echo "run_top.sh: ${netlist[$unit]} missing"; exit 1; }
done
mkdir -p "$build"
files=$build/files.f
: >"$files"
for file in $(syn/flist.sh rtl/sd_bdm.f); do
  dir=$(basename "$(dirname "$file")")
  keep=1
  for unit in "${!netlist[@]}"; do
    if [ "$dir" = "${unit#sd_}" ] && [[ $file != *_pkg.sv ]]; then
      keep=0
    fi
  done
  [ $keep = 1 ] && echo "$file" >>"$files"
done
for unit in "${!netlist[@]}"; do
  echo "${netlist[$unit]}" >>"$files"
done
echo "$cells" >>"$files"
grep -v '^-f rtl/sd_bdm.f' dv/top/files.f >>"$files"

verilator --binary --timing --assert -O2 -j 4 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module tb -Mdir "$build/obj" -o Vtb \
  -f "$files" >"$build/build.log" 2>&1 || {
  echo "run_top.sh: build failed, see $build/build.log"
  exit 1
}
mkdir -p "$build/out"
(cd "$build/out" && timeout 3600 "$build/obj/Vtb" +verilator+rand+reset+2 +verilator+seed+7 "+test=$test") \
  >"$build/$test.log" 2>&1 || true
if grep -q "^TEST PASSED" "$build/$test.log"; then
  echo "run_top.sh: $test passed with netlists of ${!netlist[*]}"
else
  echo "run_top.sh: $test failed, see $build/$test.log"
  exit 1
fi
