-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
rtl/dfe/kg_dfe_trig.sv
-f rtl/acq/acq_fft.f
-f rtl/acq/acq_search.f
-f rtl/acq/acq_fft_checkers.f
-f rtl/acq/acq_search_checkers.f
-f dv/checkers/acq.f
dv/model/kg_acq_dpi.sv
dv/unit/acq_search/tb_acq_search.sv
