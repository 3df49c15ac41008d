-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/common/checkers/checkers.f
-f rtl/corr/corr.f
-f rtl/replica/replica.f
-f rtl/replica/replica_checkers.f
-f rtl/corr/corr_checkers.f
dv/unit/corr/tb_corr.sv
