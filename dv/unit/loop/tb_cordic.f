-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/loop/loop.f
dv/unit/loop/tb_loop_cordic.sv
