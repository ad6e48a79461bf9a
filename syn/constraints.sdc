# Single clock at 333.33 MHz (ASAP7 units are picoseconds)
set clk_period 3000
set clock_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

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

# In a unit layout the delays count from the clock at a register clock pin of the unit, since
# the neighbour's flops sit at the same insertion delay once the units' clocks are balanced.
# The whole design counts from the clock pin.
set reference {}
if {!$whole_design} {
  set reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set port_max_delay [expr {$clk_period * 0.30}]
set_input_delay -max $port_max_delay -clock clk {*}$reference $timed_inputs
set_output_delay -max $port_max_delay -clock clk {*}$reference [all_outputs]

# The minimum delays split one hold path between the units that it joins. An input may change
# port_hold_time after the edge, and an output must hold until then. STA adds the uncertainty
# to every hold check, so the output minimum is the uncertainty less port_hold_time, which
# counts the uncertainty once across the boundary, in the receiving unit. 30 ps lies below the
# fastest clock-to-output of an ASAP7 flop at BC (33.8 ps for a DFFHQNx1 at its lightest load).
set port_hold_time 30
set_input_delay -min $port_hold_time -clock clk {*}$reference $timed_inputs
set_output_delay -min [expr {$clock_uncertainty - $port_hold_time}] -clock clk {*}$reference \
  [all_outputs]

# The tick input is asynchronous and enters through a two-flop synchronizer, and rst_n of
# the whole design only reaches the reset synchronizers.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}
