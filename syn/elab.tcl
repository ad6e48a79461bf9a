# Whole-design elaboration: no latch, no combinational loop, no undriven or multiply driven net
set flow $::env(FLOW_HOME)
foreach lib [glob $flow/platforms/asap7/lib/NLDM/fakeregfile_*.lib $flow/platforms/asap7/lib/NLDM/fakeram7_*.lib] {
  yosys read_liberty -lib $lib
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
