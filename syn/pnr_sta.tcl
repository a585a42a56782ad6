# Timing per corner and routing state of a finished layout (OpenROAD).
foreach var {SD_TOP SD_RESULTS SD_OUT SD_SLOW_LIBS SD_FAST_LIBS} {
  if {![info exists ::env($var)]} {
    puts "pnr_sta.tcl: $var is not set"
    exit 1
  }
}
set results $::env(SD_RESULTS)
set out $::env(SD_OUT)

define_corners slow fast
foreach lib $::env(SD_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(SD_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set summary [open $out/pnr_summary.txt w]

# PORT CLOCK LATENCY
# From clock tree synthesis on, vclk carries the tree's insertion delay as
# its source latency (syn/clock_tree.tcl). A final SDC without it leaves the
# summary without these lines, which syn/pnr_check.py reports as a failure.
set early {}
set late {}
set sdc [open $results/6_final.sdc]
foreach line [split [read $sdc] "\n"] {
  if {![regexp {^set_clock_latency .*-source.* ([-0-9.]+) \[get_clocks \{?vclk\}?\]$} $line -> value]} {
    continue
  }
  if {[string first -late $line] < 0} {
    lappend early $value
  }
  if {[string first -early $line] < 0} {
    lappend late $value
  }
}
close $sdc
if {[llength $early] > 0 && [llength $late] > 0} {
  puts $summary "vclk_latency_early [format %.3f [tcl::mathfunc::min {*}$early]]"
  puts $summary "vclk_latency_late [format %.3f [tcl::mathfunc::max {*}$late]]"
}

# TIMING PER CORNER
foreach corner {slow fast} {
  foreach {check min_max} {setup -max hold -min} {
    puts $summary "ws_${check}_$corner [format %.3f [sta::worst_slack $min_max -corner $corner]]"
    puts $summary "tns_${check}_$corner [format %.3f [sta::total_negative_slack $min_max -corner $corner]]"
    report_checks -path_delay [string range $min_max 1 end] -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 > $out/paths_${check}_$corner.txt
  }
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt

# CELLS AND AREA
set block [ord::get_db_block]
set std_cells 0
set std_area 0
set macros 0
set macro_area 0
set physical 0
set flops 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE" || [string match *fill* [$master getName]] \
      || [string match *decap* [$master getName]] || [string match *antenna* [$master getName]]} {
    incr physical
  } else {
    incr std_cells
    set std_area [expr {$std_area + $area}]
    if {[$master isSequential]} {
      incr flops
    }
  }
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $summary "std_cells $std_cells"
puts $summary "flops $flops"
puts $summary "std_area [format %.1f [expr {double($std_area) / $dbu / $dbu}]]"
puts $summary "macros $macros"
puts $summary "macro_area [format %.1f [expr {double($macro_area) / $dbu / $dbu}]]"
puts $summary "core_area [format %.1f $core_area]"
puts $summary "die_um [format %.1f [expr {double([$die dx]) / $dbu}]]x[format %.1f [expr {double([$die dy]) / $dbu}]]"
puts $summary "utilization [format %.3f [expr {(double($std_area) + $macro_area) / $dbu / $dbu / $core_area}]]"

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $summary "routed_nets $routed"
puts $summary "unrouted_nets $unrouted"
close $summary
exit 0
