# Single clock at 333.33 MHz (ASAP7 units are picoseconds)
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# The ADC, VGA, APB and stream partners are synchronous to clk. Each gets separate
# maximum and minimum delays so that setup and hold are both checked at the ports.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr $clk_period * 0.30] -clock clk $data_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $data_inputs
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# The tick input is asynchronous and enters through a two-flop synchronizer.
set_false_path -from [get_ports tick]

# rst_n is asynchronous and only reaches the reset synchronizers, whose release is timed
# on their own outputs.
set_false_path -from [get_ports rst_n]
