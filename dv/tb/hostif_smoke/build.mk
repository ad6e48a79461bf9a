TOP := apd_hostif
FLIST := rtl/apd.f
CPP := dv/tb/hostif_smoke/main.cpp dv/harness/check.cpp dv/harness/options.cpp
TB_VFLAGS := -CFLAGS -I$(CURDIR)/sw/include
