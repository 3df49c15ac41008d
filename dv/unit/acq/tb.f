-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
+incdir+dv/unit/acq
rtl/dfe/kg_dfe_trig.sv
rtl/acq/kg_acq_accum_pkg.sv
-f rtl/acq/acq_control.f
dv/unit/acq/tb_acq.sv
-f rtl/acq/acq_control_checkers.f
