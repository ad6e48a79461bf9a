TOP := apd_carrier
FLIST := rtl/apd.f
CPP := dv/tb/carrier_smoke/main.cpp dv/harness/check.cpp dv/harness/options.cpp
