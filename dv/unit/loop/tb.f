-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/loop/loop.f
-f rtl/loop/loop_checkers.f
dv/unit/loop/tb_loop.sv
