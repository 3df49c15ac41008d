-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
+incdir+dv/unit/acq
rtl/dfe/kg_dfe_trig.sv
-f rtl/acq/acq.f
-f rtl/acq/acq_checkers.f
-f dv/checkers/acq.f
dv/model/kg_acq_dpi.sv
dv/unit/acq/tb_acq_engine.sv
