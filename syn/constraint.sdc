# 64 MHz system clock
set clk_period 15.625
set clk_port [get_ports i_clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 0.3 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# PORT TIMING
# The ADC, APB and AXI sides are taken to launch and capture on flops of the
# same clock, with a quarter of the period outside the block.
set io_max [expr {0.25 * $clk_period}]
set in_min 0.5
set out_min -0.3
set in_ports [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay -clock clk -max $io_max $in_ports
set_input_delay -clock clk -min $in_min $in_ports
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $in_ports
set_load 0.006 [all_outputs]
