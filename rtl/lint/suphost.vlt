`verilator_config
// The wrapper holds no signal path, so package constants that only the signal path uses are
// unused here. The run on apd_top checks them.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"
// The chain reset is the asynchronous reset of the supervisor and also a data bit that the host
// interface samples. In apd_top it is the last stage of the chain reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*syn/apd_suphost.sv" -match "*chain_rst_n*"
