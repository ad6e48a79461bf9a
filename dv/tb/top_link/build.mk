TOP := apd_top
FLIST := rtl/apd.f
CPP := $(wildcard dv/tb/top_link/*.cpp) dv/tb/top/top_bench.cpp dv/tb/top/chain_driver.cpp \
       $(wildcard dv/harness/*.cpp)
TB_VFLAGS := -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -I$(CURDIR)/dv/tb/top
