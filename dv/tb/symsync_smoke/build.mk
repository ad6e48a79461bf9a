TOP := apd_symsync
FLIST := rtl/symsync/symsync.f
CPP := dv/tb/symsync_smoke/main.cpp
