-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/acq/acq_fft.f
-f rtl/acq/acq_fft_checkers.f
+incdir+dv/unit/acq_fft
dv/model/kg_acq_dpi.sv
dv/unit/acq_model/tb_acq_fft_exact.sv
