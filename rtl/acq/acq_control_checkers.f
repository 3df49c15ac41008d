rtl/acq/kg_acq_control_checker.sv
rtl/acq/kg_acq_capture_checker.sv
rtl/acq/kg_acq_control_binds.sv
