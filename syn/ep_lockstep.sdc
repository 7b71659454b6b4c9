# 100 MHz system clock, shared with both cores and the system ports
set clock_period 10.0
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# inputs other than the clock, and every output, have separate maximum and minimum delays
set input_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $input_ports
set_input_delay -min 0.50 -clock clk $input_ports
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0.00 -clock clk [all_outputs]

# the raw reset enters through the reset synchronizer, and where it also
# holds the outputs low it acts asynchronously
set_false_path -from [get_ports rst_ni]

set_driving_cell -lib_cell sg13g2_buf_2 $input_ports
set_load 0.02 [all_outputs]
