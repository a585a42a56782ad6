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
# Every port is timed from the clock's arrival at the reference flop of the
# SDC. Per corner, the summary gives that arrival, read from the worst hold
# path of the inputs and of the outputs, and the range of the tree's
# insertion delay over every flop. A missing line fails syn/pnr_check.py.
set ref_pin {}
set sdc [open $results/6_final.sdc]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set_(input|output)_delay .*-reference_pin \[get_pins (\{[^\}]+\}|\S+)\]} $line -> kind pin]} {
    set ref_pin [string trim $pin "{}"]
    break
  }
}
close $sdc
set in_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
if {$ref_pin ne ""} {
  foreach corner {slow fast} {
    foreach {side objects} [list in [list -from $in_ports] out [list -to [all_outputs]]] {
      report_checks -path_delay min -corner $corner {*}$objects -format full_clock_expanded -digits 3 \
        > $out/paths_port_${side}_$corner.txt
      set file [open $out/paths_port_${side}_$corner.txt]
      set path [read $file]
      close $file
      foreach line [split $path "\n"] {
        if {[string first " ^ $ref_pin (" $line] > 0 && [regexp {^\s+\S+\s+(\S+) \^ } $line -> arrival]} {
          puts $summary "ref_arrival_${side}_$corner $arrival"
          break
        }
      }
    }
    report_clock_latency -scenes $corner -digits 3 > $out/clock_latency_$corner.txt
    set file [open $out/clock_latency_$corner.txt]
    set latency [read $file]
    close $file
    if {[regexp {\n\s+(\S+)\s+(\S+) latency\n} $latency -> tree_min tree_max]} {
      puts $summary "tree_min_$corner $tree_min"
      puts $summary "tree_max_$corner $tree_max"
    }
  }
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
