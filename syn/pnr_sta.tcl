# Timing per corner, area and clock skew of the routed block
# The block is timed against the repository's constraints, not the copy that the flow carried
# through its steps, so a routed block can be signed off again after the constraints change.
source $::env(SCRIPTS_DIR)/load.tcl
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/7_apd_signoff.sdc
load_design 6_final.odb 7_apd_signoff.sdc
set_propagated_clock [all_clocks]

# Without the extracted parasitics the figures would be estimates, so a missing file fails.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "SECTION error missing $spef"
  exit 1
}
read_spef $spef

# CELLS AND AREA
set physical_only [find_physical_only_masters]
set logic_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr logic_cells
  }
}
puts "SECTION area"
puts "logic_cells $logic_cells"
puts "macros $macros"
report_design_area

# CORNERS
foreach corner $::env(CORNERS) {
  puts "SECTION corner $corner"
  puts "setup_ws [format %.1f [sta::worst_slack -scene $corner -max]]"
  puts "setup_tns [format %.1f [sta::total_negative_slack -scene $corner -max]]"
  puts "hold_ws [format %.1f [sta::worst_slack -scene $corner -min]]"
  puts "hold_tns [format %.1f [sta::total_negative_slack -scene $corner -min]]"
  report_clock_skew -scenes $corner -setup -digits 1
}

# WORST PATHS
puts "SECTION paths"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -digits 1
puts "SECTION end"
