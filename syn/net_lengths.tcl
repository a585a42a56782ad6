# Estimated wire length of every net of a layout database (OpenROAD).
foreach var {SD_ODB SD_MODE SD_LIBS SD_OUT} {
  if {![info exists ::env($var)]} {
    puts "net_lengths.tcl: $var is not set"
    exit 1
  }
}
foreach lib $::env(SD_LIBS) {
  read_liberty $lib
}
read_db $::env(SD_ODB)

# UNIT WIRE
# Every layer gets 1 fF per um and almost no resistance, so the wire
# capacitance of a net reads as its estimated length.
foreach layer {Metal1 Metal2 Metal3 Metal4 Metal5 TopMetal1 TopMetal2} {
  set_layer_rc -layer $layer -resistance 1e-12 -capacitance 1e-3
}
set_wire_rc -signal -resistance 1e-12 -capacitance 1e-3
set_wire_rc -clock -resistance 1e-12 -capacitance 1e-3
switch $::env(SD_MODE) {
  placement {
    estimate_parasitics -placement
  }
  global_routing {
    estimate_parasitics -global_routing
  }
  default {
    puts "net_lengths.tcl: SD_MODE is placement or global_routing"
    exit 1
  }
}

set scene [sta::find_scene [lindex [sta::scenes] 0]]
set out [open $::env(SD_OUT) w]
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set sta_net [get_nets -quiet [$net getName]]
  if {$sta_net eq ""} {
    continue
  }
  set length [expr {[sta::Net_wire_capacitance $sta_net $scene max] * 1e15}]
  puts $out "[$net getName] [format %.3f $length] [$net getSigType]"
}
close $out
exit 0
