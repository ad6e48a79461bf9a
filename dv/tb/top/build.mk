TOP := apd_top
FLIST := rtl/apd.f
CPP := $(wildcard dv/tb/top/*.cpp) $(wildcard dv/harness/*.cpp) dv/models/rx_float.cpp \
       dv/models/rx_receiver.cpp
TB_VFLAGS := -CFLAGS -I$(CURDIR)/sw/include
