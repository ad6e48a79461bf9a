TOP    := apd_tb_codegen
FLIST  := rtl/apd.f
TB_SV  := dv/tb/codegen/apd_tb_codegen.sv
CPP    := dv/tb/codegen/main.cpp dv/models/codegen_model.cpp
