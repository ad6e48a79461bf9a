rtl/symsync/apd_symsync_pkg.sv
rtl/symsync/apd_symsync_nco.sv
rtl/symsync/apd_symsync_timing.sv
rtl/symsync/apd_symsync_dttl.sv
rtl/symsync/apd_symsync_ambiguity.sv
rtl/symsync/apd_symsync_loop.sv
rtl/symsync/apd_symsync.sv
