`verilator_config
// The last synchronizer stage is by design both a shift-chain data bit and the
// asynchronous reset of the logic it releases.
lint_off -rule SYNCASYNCNET -file "*rtl/common/apd_reset_sync.sv"
// The coast rate goes to the acquisition unit, which reads it from the fast-pass handover on.
lint_off -rule UNUSEDSIGNAL -file "*rtl/apd_top.sv" -match "*codegen_chain_coast_rate*"
