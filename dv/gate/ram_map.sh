#!/usr/bin/env bash
# Compare the RAM wrappers, mapped onto the PDK's functional macro models,
# with the flop model in Icarus. usage: ram_map.sh BUILD SRAM_MODELS...
set -euo pipefail
build=$(realpath -m "$1")
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"

# The wrappers declare empty macro modules for elaboration without the
# Liberty files. They are cut off here, so the PDK models take their place.
for wrapper in sd_ram_sp sd_ram_tp; do
  python3 - "$root/rtl/common/$wrapper.sv" "$build/$wrapper.sv" <<'PY'
import sys
text = open(sys.argv[1]).read()
marker = "`ifdef SYNTHESIS\n// MACRO PORT DECLARATIONS"
if marker not in text:
    sys.exit(f"ram_map.sh: no macro declarations in {sys.argv[1]}")
open(sys.argv[2], "w").write(text.split(marker)[0])
PY
done

iverilog -g2012 -DSYNTHESIS -DFUNCTIONAL -o "$build/ram_map.vvp" -s tb_ram_map \
  "$build/sd_ram_sp.sv" "$build/sd_ram_tp.sv" "$root/rtl/common/sd_ram_model.sv" "$root/rtl/common/sd_ram_rows.sv" \
  "$root/dv/gate/tb_ram_map.sv" "$@" >"$build/build.log" 2>&1 || {
  echo "ram_map.sh: Icarus build failed, see $build/build.log"
  exit 1
}
vvp -n "$build/ram_map.vvp" >"$build/ram_map.log" 2>&1 || true
if grep -q '^TEST PASSED' "$build/ram_map.log"; then
  echo "ram_map.sh: mapped wrappers match the flop model"
else
  echo "ram_map.sh: mismatch or no result, see $build/ram_map.log"
  exit 1
fi
