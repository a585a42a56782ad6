# Static timing of the synthesized netlist at the slow corner (OpenSTA).
foreach var {SD_TOP SD_NETLIST SD_SDC SD_LIBS SD_OUT} {
  if {![info exists ::env($var)]} {
    puts "sta.tcl: $var is not set"
    exit 1
  }
}

foreach lib $::env(SD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SD_NETLIST)
link_design $::env(SD_TOP)
read_sdc $::env(SD_SDC)
# The SDC runs at global scope and its loops set variables of their own
# (out among them), so the output folder is read after it.
set out $::env(SD_OUT)

# The reset net is unbuffered before placement, so paths from i_rst_n are
# left to the layout flow. Buffered netlists time them.
if {![info exists ::env(SD_BUFFERED)]} {
  set_false_path -from [get_ports i_rst_n]
}

# SETUP
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out/sta_paths.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 3 > $out/sta_endpoints.txt

# HOLD
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -digits 3 > $out/sta_hold_paths.txt

# DESIGN CHECKS
check_setup -verbose > $out/sta_check_setup.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out/sta_drv.txt

set summary [open $out/sta_summary.txt w]
puts $summary "ws_setup [format %.3f [sta::worst_slack -max]]"
puts $summary "tns_setup [format %.3f [sta::total_negative_slack -max]]"
puts $summary "ws_hold [format %.3f [sta::worst_slack -min]]"
puts $summary "tns_hold [format %.3f [sta::total_negative_slack -min]]"
close $summary
exit 0
