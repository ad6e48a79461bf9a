# Synthesized netlist flattened over the cell functions of the slow-corner Liberty files
set flow $::env(FLOW_HOME)
set lib_dir $flow/platforms/asap7/lib/NLDM

# CELLS
# The macros are read as black boxes, because their Liberty files have no function.
# The testbench build supplies rtl/macro_models in their place.
foreach pattern {AO OA SIMPLE INVBUF} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${pattern}_RVT_SS_nldm_*.lib.gz] {
    yosys read_liberty -ignore_miss_func $lib
  }
}
yosys read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_list [open syn/macros.txt]
set macros [read $macro_list]
close $macro_list
foreach macro $macros {
  yosys read_liberty -lib $lib_dir/$macro.lib
}

# NETLIST
yosys read_verilog $::env(SYNTH_NETLIST)
yosys hierarchy -check -top apd_top
yosys flatten
yosys opt_clean
yosys stat
yosys write_verilog -noattr $::env(NETLIST_DIR)/apd_top_flat.v
