TOP   := apd_tb_dll_smoke
FLIST := rtl/codegen/codegen.f rtl/dll/dll.f rtl/frontend/frontend.f
CPP   := dv/tb/dll_smoke/main.cpp dv/harness/check.cpp dv/harness/options.cpp dv/harness/pn_code.cpp
TB_SV := dv/tb/dll_smoke/apd_tb_dll_smoke.sv
