rtl/loop/kg_loop_checker.sv
rtl/loop/kg_loop_bind.sv
