# one coder lane at 333 MHz, times in ps
set clock_period 3000
set io_delay [expr {$clock_period * 0.2}]

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# ports of the lane
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay $io_delay -clock core_clk $data_inputs
set_output_delay $io_delay -clock core_clk [all_outputs]

# The reset comes from the engine's synchronizer and is not buffered before
# placement, so its recovery path is timed only in the layout.
set_false_path -from [get_ports rst_ni]
