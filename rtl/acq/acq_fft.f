rtl/acq/kg_acq_fft_pkg.sv
rtl/acq/kg_acq_fft_twiddle_pkg.sv
rtl/acq/kg_acq_fft_frame_delay.sv
rtl/acq/kg_acq_fft_delay.sv
rtl/acq/kg_acq_fft_entry.sv
rtl/acq/kg_acq_fft_scale.sv
rtl/acq/kg_acq_fft_butterfly.sv
rtl/acq/kg_acq_fft_rom.sv
rtl/acq/kg_acq_fft_twiddle.sv
rtl/acq/kg_acq_fft_cross.sv
rtl/acq/kg_acq_fft_forward.sv
rtl/acq/kg_acq_fft_inverse.sv
