dv/checkers/kg_loop_order_checker.sv
dv/checkers/kg_loop_bind.sv
