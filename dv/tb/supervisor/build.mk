TOP    := apd_tb_supervisor
FLIST  := rtl/supervisor/supervisor.f
TB_SV  := dv/tb/supervisor/apd_tb_supervisor.sv
CPP    := dv/tb/supervisor/main.cpp dv/tb/supervisor/supervisor_model.cpp dv/harness/check.cpp \
          dv/harness/options.cpp
