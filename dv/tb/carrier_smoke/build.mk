TOP := apd_carrier
FLIST := rtl/apd.f
CPP := dv/tb/carrier_smoke/main.cpp dv/tb/carrier_smoke/lock_model.cpp dv/harness/check.cpp dv/harness/options.cpp
