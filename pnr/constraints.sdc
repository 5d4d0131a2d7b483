# one engine unit at 333 MHz, times in ps
set clock_period 3000
set input_delay_max [expr {$clock_period * 0.2}]
set input_delay_min 0
set output_delay_max [expr {$clock_period * 0.2}]
set output_delay_min 0

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# every port but the clock, the reset included
set clock_port [get_ports clk_i]
set reset_port [get_ports rst_ni]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -max $input_delay_max -clock core_clk $inputs
set_input_delay -min $input_delay_min -clock core_clk $inputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]

# The reset reaches every flip-flop of the unit and is not buffered until
# placement, so synthesis and placement time data pins only. The exception is
# removed once the cells are placed (pnr/time_reset.tcl), so the clock tree,
# routing and the final timing check its recovery and removal.
set_false_path -from $reset_port
