# 333 MHz, times in ps
set clock_period 3000
set io_delay [expr {$clock_period * 0.2}]

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# resets are unbuffered before placement, so only data pins are timed
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $io_delay -clock core_clk $data_inputs
set_output_delay $io_delay -clock core_clk [all_outputs]
set_false_path -from [get_ports rst_ni]
