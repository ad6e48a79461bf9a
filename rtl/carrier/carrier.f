rtl/carrier/apd_carrier_pkg.sv
rtl/carrier/apd_carrier_despread.sv
rtl/carrier/apd_carrier_loop.sv
rtl/carrier/apd_carrier_lockdet.sv
rtl/carrier/apd_carrier_average.sv
rtl/carrier/apd_carrier.sv
