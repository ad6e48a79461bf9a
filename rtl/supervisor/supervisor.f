rtl/supervisor/apd_supervisor_dropout.sv
rtl/supervisor/apd_supervisor.sv
