-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
+incdir+dv/unit/acq
rtl/dfe/kg_dfe_trig.sv
-f rtl/acq/acq.f
-f rtl/acq/acq_checkers.f
-f dv/checkers/acq.f
dv/unit/acq/tb_acq_first_cycle.sv
