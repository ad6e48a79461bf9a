rtl/frontend/apd_frontend_pkg.sv
rtl/frontend/apd_frontend_sine_rom.sv
rtl/frontend/apd_frontend_nco.sv
rtl/frontend/apd_frontend_mixer.sv
rtl/frontend/apd_frontend_cic.sv
rtl/frontend/apd_frontend_halfband.sv
rtl/frontend/apd_frontend_agc.sv
rtl/frontend/apd_frontend.sv
