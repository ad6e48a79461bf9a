`verilator_config
// The last synchronizer stage is by design both a shift-chain data bit and the
// asynchronous reset of the logic it releases.
lint_off -rule SYNCASYNCNET -file "*rtl/common/apd_reset_sync.sv"
