`verilator_config
// The shared package holds widths for every unit, and a unit lint sees only its own users.
lint_off -rule UNUSEDPARAM -file "*rtl/common/apd_pkg.sv"
