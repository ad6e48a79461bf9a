rtl/dll/apd_dll_pkg.sv
rtl/dll/apd_dll_corr.sv
rtl/dll/apd_dll_disc.sv
rtl/dll/apd_dll_filter.sv
rtl/dll/apd_dll.sv
