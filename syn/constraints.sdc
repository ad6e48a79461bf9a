# Single clock at 333.33 MHz (ASAP7 units are picoseconds)
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ASYNCHRONOUS INPUTS
# The whole design takes rst_n asynchronously into its reset synchronizers, whose release
# is timed on their own outputs. A layout unit instead receives a synchronized reset from
# a flop, so there rst_n and chain_rst_n are timed like data.
set whole_design [expr {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "apd_top"}]
set async_inputs [get_ports -quiet tick]
if {$whole_design} {
  set async_inputs [concat $async_inputs [get_ports rst_n]]
}

# PORT DELAYS
# The ADC, VGA, APB and stream partners, and at a unit boundary the neighbouring units, are
# synchronous to clk. Each port gets separate maximum and minimum delays so that setup and
# hold are both checked at the ports.
set timed_inputs [all_inputs -no_clocks]
foreach port $async_inputs {
  set timed_inputs [lsearch -inline -all -not -exact $timed_inputs $port]
}
set port_max_delay [expr {$clk_period * 0.30}]
set_input_delay -max $port_max_delay -clock clk $timed_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]

# The minimum delays must add up across a unit boundary. Every output holds its old value
# for port_hold_time after the edge, and every input is assumed to change no earlier than
# that, so the driver and the receiver check the two halves of one hold path. 30 ps lies
# below the fastest clock-to-output of an ASAP7 flop at the BC corner (33.8 ps for a
# DFFHQNx1 at its lightest load).
set port_hold_time 30
set_input_delay -min $port_hold_time -clock clk $timed_inputs
set_output_delay -min [expr {-$port_hold_time}] -clock clk [all_outputs]

# The tick input is asynchronous and enters through a two-flop synchronizer, and rst_n of
# the whole design only reaches the reset synchronizers.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}
