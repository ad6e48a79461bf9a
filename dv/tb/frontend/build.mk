TOP    := apd_tb_frontend
FLIST  := rtl/apd.f
TB_SV  := dv/tb/frontend/apd_tb_frontend.sv
CPP    := dv/tb/frontend/main.cpp dv/models/frontend_model.cpp
