-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/common/checkers/checkers.f
-f rtl/sched/sched.f
-f rtl/sched/sched_checkers.f
-f dv/checkers/sched.f
dv/unit/sched/tb_sched.sv
