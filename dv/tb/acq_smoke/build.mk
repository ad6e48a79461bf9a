TOP   := apd_tb_acq_smoke
FLIST := rtl/acq/acq.f rtl/frontend/frontend.f
CPP   := dv/tb/acq_smoke/main.cpp dv/harness/check.cpp dv/harness/options.cpp
TB_SV := dv/tb/acq_smoke/apd_tb_acq_smoke.sv
