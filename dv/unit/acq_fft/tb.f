-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/acq/acq_fft.f
-f rtl/acq/acq_fft_checkers.f
+incdir+dv/unit/acq_fft
dv/unit/acq_fft/tb_acq_fft.sv
