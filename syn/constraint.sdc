# 64 MHz system clock
set clk_period 15.625
set clk_port [get_ports i_clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_transition 0.15 [get_clocks clk]

# UNCERTAINTY
# Setup keeps 0.3 ns for period jitter and the skew left after the tree.
# A hold check launches and captures on the same edge, so jitter cancels, and
# after clock tree synthesis the skew is in the propagated clock: 0.1 ns
# covers on-chip variation of the tree.
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORT TIMING
# The ADC, APB and AXI sides launch and capture on flops of the same clock in
# the chip, with a quarter of the period outside the block. Those flops sit
# on the same tree as the unit's own, so every port is timed from the clock's
# arrival at one of the unit's own flops (the reference flop). Before clock
# tree synthesis that arrival is the ideal edge. Afterwards it is the tree's
# insertion delay at each corner, so a hold check at the fast corner
# captures with the fast corner's tree and a setup check at the slow corner
# with the slow corner's tree.
set io_max [expr {0.25 * $clk_period}]
set in_min 0.5
set out_min -0.3
set in_ports [lsearch -inline -all -not -exact [all_inputs] $clk_port]

# The reference flop is the first flop by name that drives an output port,
# because dead logic removal at floorplan keeps it and every stage then picks
# the same one. A unit without such a flop takes the first flop whose output
# has a load.
set ref_names {}
foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match sg13g2_* [get_property $cell ref_name]]} {
    lappend ref_names [get_full_name $pin]
  }
}
set ref_pin {}
foreach rule {port load} {
  foreach name [lsort $ref_names] {
    set cell [get_cells -of_objects [get_pins $name]]
    set loads 0
    foreach out [get_pins -of_objects $cell -filter "direction == output"] {
      set net [get_nets -quiet -of_objects $out]
      if {$net eq "" || $net eq "NULL"} {
        continue
      }
      incr loads [llength [get_ports -quiet [get_full_name $net]]]
      if {$rule eq "load"} {
        incr loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
      }
    }
    if {$loads > 0} {
      set ref_pin [get_pins $name]
      break
    }
  }
  if {$ref_pin ne ""} {
    break
  }
}
if {$ref_pin eq ""} {
  error "constraint.sdc: no standard-cell flop on clk with a load to time the ports from"
}

set_input_delay -clock clk -reference_pin $ref_pin -max $io_max $in_ports
set_input_delay -clock clk -reference_pin $ref_pin -min $in_min $in_ports
set_output_delay -clock clk -reference_pin $ref_pin -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $ref_pin -min $out_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $in_ports
set_load 0.006 [all_outputs]
