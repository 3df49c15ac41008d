rtl/common/kg_pkg.sv
-f rtl/common/macros/macros.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_gates_top.sv
dv/top/tb_gates_reset.sv
