# Whole-design elaboration: no latch, no combinational loop, no undriven or multiply driven net
set flow $::env(FLOW_HOME)
set macro_list [open syn/macros.txt]
set macros [read $macro_list]
close $macro_list
foreach macro $macros {
  yosys read_liberty -lib $flow/platforms/asap7/lib/NLDM/$macro.lib
}
yosys read_slang -f rtl/apd.f --top apd_top
yosys hierarchy -check -top apd_top
yosys proc
yosys flatten
yosys opt_clean

# Latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys check -assert -noinit -nolatches
yosys stat -width
