rtl/supervisor/apd_supervisor_esn0_pkg.sv
rtl/supervisor/apd_supervisor_dropout.sv
rtl/supervisor/apd_supervisor.sv
rtl/supervisor/apd_supervisor_log2.sv
rtl/supervisor/apd_supervisor_telemetry.sv
