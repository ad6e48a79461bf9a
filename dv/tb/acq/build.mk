TOP    := apd_tb_acq
FLIST  := rtl/apd.f
TB_SV  := dv/tb/acq/apd_acq_rf_monitor.sv dv/tb/acq/apd_tb_acq.sv
CPP    := dv/tb/acq/main.cpp dv/models/acq_model.cpp dv/models/codegen_model.cpp
