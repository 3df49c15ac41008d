-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/loop/loop.f
-f rtl/loop/loop_checkers.f
-f dv/checkers/loop.f
dv/unit/loop/tb_loop.sv
