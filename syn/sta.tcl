# Post-synthesis timing of the whole design at the slow corner
set flow $::env(FLOW_HOME)
set lib_dir $flow/platforms/asap7/lib/NLDM
set synth_dir $::env(SYNTH_DIR)

foreach pattern {AO OA SIMPLE INVBUF} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${pattern}_RVT_SS_nldm_*.lib.gz] {
    read_liberty $lib
  }
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_list [open $::env(APD_ROOT)/syn/macros.txt]
set macros [read $macro_list]
close $macro_list
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $synth_dir/results/asap7/apd_top/base/1_2_yosys.v
link_design apd_top
read_sdc $::env(APD_ROOT)/syn/constraints.sdc

# Resets are unbuffered before placement, so only data pins are timed here.
set_false_path -from [get_cells -hierarchical *reset_sync*]

puts "SECTION setup_summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION setup_paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1
puts "SECTION end"
