TOP       := apd_tb_acq
FLIST     := rtl/apd.f
TB_SV     := dv/tb/acq/apd_tb_acq.sv
CPP       := dv/tb/acq_stats/main.cpp dv/tb/acq_stats/holdin.cpp dv/tb/acq_stats/estimate.cpp dv/tb/acq_stats/handover.cpp dv/tb/acq_stats/handover_rtl.cpp dv/models/acq_float.cpp dv/models/acq_handover.cpp dv/models/codegen_model.cpp \
             dv/harness/options.cpp dv/harness/pn_code.cpp
TB_VFLAGS := -MAKEFLAGS OPT_FAST=-O2
