-f rtl/common/common.f
-y rtl/common/macros
+libext+.sv
-f rtl/ring/ring.f
-f rtl/ring/ring_checkers.f
dv/unit/ring/tb_ring.sv
