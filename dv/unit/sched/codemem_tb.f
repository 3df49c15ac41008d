-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/common/checkers/checkers.f
-f rtl/codemem/codemem.f
-f rtl/codemem/codemem_checkers.f
dv/unit/sched/tb_codemem.sv
