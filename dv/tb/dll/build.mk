TOP    := apd_tb_dll
FLIST  := rtl/apd.f
TB_SV  := dv/tb/dll/apd_tb_dll.sv
CPP    := dv/tb/dll/main.cpp dv/models/dll_model.cpp dv/models/codegen_model.cpp
