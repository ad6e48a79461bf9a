rtl/acq/apd_acq_pkg.sv
rtl/acq/apd_acq_segment.sv
rtl/acq/apd_acq_codeline.sv
rtl/acq/apd_acq_correlators.sv
rtl/acq/apd_acq_lane.sv
rtl/acq/apd_acq_energy.sv
rtl/acq/apd_acq_ctrl.sv
rtl/acq/apd_acq_holdin.sv
rtl/acq/apd_acq_divider.sv
rtl/acq/apd_acq_handover.sv
rtl/acq/apd_acq.sv
