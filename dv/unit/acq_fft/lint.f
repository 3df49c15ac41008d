dv/unit/acq_fft/tb_acq_fft_lint.sv
