# Remove the instances of the modules of SD_LEAVE_OUT, their nets becoming pins.
set top $::env(DESIGN_NAME)

# INSTANCES
# Each module is a black box (SYNTH_BLACKBOXES) instantiated in the top.
set selection {}
foreach module $::env(SD_LEAVE_OUT) {
  set cells [split [string trim [tee -q -s result.string select -list $top/t:$module]] "\n"]
  if { [llength $cells] == 0 } {
    error "leave_out.tcl: $module has no instance in $top"
  }
  # Instances in generate blocks (g_lane[0].u_lane) are renamed to plain
  # identifiers, so that the pins and their names need no escapes.
  yosys cd $top
  foreach cell $cells {
    set name [string range $cell [string length $top/] end]
    set plain [regsub -all {[^A-Za-z0-9_]+} $name _]
    if { $plain ne $name } {
      yosys rename $name $plain
    }
  }
  yosys cd ..
  lappend selection $top/t:$module
}
expose -evert -sep _ {*}$selection

# PIN PRUNING
# Ports whose nets reach no cell of the run are dropped: the clock and reset
# of the removed instances, and nets that pass between a removed instance and
# a port or another removed instance. They are wires between blocks, not
# logic of this run.
set json $::env(RESULTS_DIR)/leave_out.json
write_json $json
set unused [exec $::env(PYTHON_EXE) $::env(SD_ROOT)/syn/leave_out.py $json $top]
foreach port $unused {
  if { $port eq "i_clk" } {
    continue
  }
  delete -port $top/w:$port
}
puts "leave_out.tcl: [llength $unused] ports without logic dropped: [join $unused { }]"
file delete $json
