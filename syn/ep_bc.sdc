# 64 MHz system clock
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# inputs other than the clock, and every output, have separate maximum and minimum delays
set input_ports [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $input_ports
set_input_delay -min 0.50 -clock clk $input_ports
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0.00 -clock clk [all_outputs]

# rx pins are asynchronous and enter through two-flop synchronizers
set_false_path -from [get_ports {rx_p_i* rx_n_i*}]

# the raw reset enters the core through the reset synchronizer and clears the
# encoders' pin flops directly
# the pin flops' release needs no timing because rst_ni is held low over at
# least two clock edges, so the core is in reset by then, and their D inputs
# keep the reset values until the core leaves reset
set_false_path -from [get_ports rst_ni]

set_driving_cell -lib_cell sg13g2_buf_2 $input_ports
set_load 0.02 [all_outputs]
