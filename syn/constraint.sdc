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
# on the same tree as the unit's own, so the ports are timed against a
# virtual clock of the same period whose source latency is that tree's
# insertion delay.
create_clock -name vclk -period $clk_period
set_clock_uncertainty -setup 0.3 [get_clocks vclk]
set_clock_uncertainty -hold 0.1 [get_clocks vclk]

set io_max [expr {0.25 * $clk_period}]
set in_min 0.5
set out_min -0.3
set in_ports [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay -clock vclk -max $io_max $in_ports
set_input_delay -clock vclk -min $in_min $in_ports
set_output_delay -clock vclk -max $io_max [all_outputs]
set_output_delay -clock vclk -min $out_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $in_ports
set_load 0.006 [all_outputs]

# INSERTION DELAY
# Clock tree insertion delay, i_clk to flop clock pins, of sd_fe after clock
# tree synthesis with placement parasitics (report_clock_latency on the
# flow's 4_1_cts.odb): rising edges 0.624 to 0.670 ns slow, 0.338 to
# 0.388 ns fast. The early latency is the smallest over both corners, the
# late latency the largest.
# Before clock tree synthesis clocks are ideal and the latency is zero:
# syn/clock_tree.tcl sets sd_clock_tree and reads this file again just
# before the tree is built, so every stage from then on carries it.
set tree_early 0.338
set tree_late 0.670
if {[info exists ::sd_clock_tree]} {
  set_clock_latency -source -early $tree_early [get_clocks vclk]
  set_clock_latency -source -late $tree_late [get_clocks vclk]
}
