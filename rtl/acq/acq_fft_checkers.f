rtl/acq/kg_acq_fft_checker.sv
rtl/acq/kg_acq_fft_binds.sv
