TOP   := apd_tb_frontend_smoke
FLIST := rtl/frontend/frontend.f
CPP   := dv/tb/frontend_smoke/main.cpp dv/harness/check.cpp dv/harness/options.cpp
TB_SV := dv/tb/frontend_smoke/apd_tb_frontend_smoke.sv
