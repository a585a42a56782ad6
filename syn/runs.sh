# Look up a layout run in syn/runs.txt (sourced by synth_unit.sh and pnr_unit.sh).
# run_lookup NAME sets run_top, run_defines (Verilog -D options), run_params
# (top parameters as name-value pairs) and run_leave_out (module names), and
# returns 1 when NAME is not listed.
run_lookup() {
  local list=$root/syn/runs.txt
  local row fields item
  row=$(awk -v run="$1" '!/^#/ && $1 == run' "$list")
  [ -n "$row" ] || return 1
  read -r -a fields <<<"$row"
  if [ ${#fields[@]} -ne 5 ]; then
    echo "runs.sh: $list: the line of $1 has ${#fields[@]} fields, not 5" >&2
    exit 1
  fi
  run_top=${fields[1]}
  run_defines=
  run_params=
  run_leave_out=
  if [ "${fields[2]}" != - ]; then
    for item in ${fields[2]//,/ }; do
      run_defines+="${run_defines:+ }-D $item"
    done
  fi
  if [ "${fields[3]}" != - ]; then
    for item in ${fields[3]//,/ }; do
      run_params+="${run_params:+ }${item%%=*} ${item#*=}"
    done
  fi
  if [ "${fields[4]}" != - ]; then
    run_leave_out=${fields[4]//,/ }
  fi
  return 0
}
