rtl/hostif/apd_hostif_pkg.sv
rtl/hostif/apd_hostif_map_pkg.sv
rtl/hostif/apd_hostif_apb.sv
rtl/hostif/apd_hostif_config.sv
rtl/hostif/apd_hostif_control.sv
rtl/hostif/apd_hostif_stream.sv
rtl/hostif/apd_hostif.sv
