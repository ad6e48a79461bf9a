TOP       := apd_tb_track
FLIST     := rtl/apd.f
TB_SV     := dv/tb/track/apd_tb_track.sv
CPP       := dv/tb/track/main.cpp dv/models/rx_float.cpp dv/harness/check.cpp dv/harness/options.cpp \
             dv/harness/pn_code.cpp dv/harness/if_generator.cpp \
             dv/models/frontend_model.cpp dv/tb/track/holdin_monitor.cpp
TB_VFLAGS := -CFLAGS -I$(CURDIR)/sw/include
