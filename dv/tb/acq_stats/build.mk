TOP       := apd_tb_acq
FLIST     := rtl/apd.f
TB_SV     := dv/tb/acq/apd_tb_acq.sv
CPP       := dv/tb/acq_stats/main.cpp dv/models/acq_float.cpp dv/harness/options.cpp dv/harness/pn_code.cpp
TB_VFLAGS := -MAKEFLAGS OPT_FAST=-O2
