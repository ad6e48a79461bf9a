rtl/common/apd_pkg.sv
rtl/common/apd_reset_sync.sv
rtl/common/apd_sync_2ff.sv
rtl/common/apd_ram_1p.sv
rtl/common/apd_rf_1r1w.sv
