# Slow-corner timing of a synthesized netlist after buffering (OpenROAD).
# Cells sit unplaced and wires are not estimated, so the slack measures
# logic depth and buffered fanout, not wire length.
foreach var {SD_TOP SD_NETLIST SD_SDC SD_LIBS SD_LEFS SD_OUT} {
  if {![info exists ::env($var)]} {
    puts "buffer_sta.tcl: $var is not set"
    exit 1
  }
}

foreach lef $::env(SD_LEFS) {
  read_lef $lef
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

initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 20 -site CoreSite
set before [llength [[ord::get_db_block] getInsts]]
repair_design -verbose
set after [llength [[ord::get_db_block] getInsts]]

# The buffered netlist is flat. The whole-design run joins these.
write_verilog $out/buffered.v

# SETUP
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out/buffered_paths.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 3 > $out/buffered_endpoints.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/buffered_drv.txt

set summary [open $out/buffered_summary.txt w]
puts $summary "ws_setup [format %.3f [sta::worst_slack -max]]"
puts $summary "tns_setup [format %.3f [sta::total_negative_slack -max]]"
puts $summary "inserted [expr {$after - $before}]"
close $summary
exit 0
