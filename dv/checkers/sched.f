dv/checkers/kg_sched_dump_queue_order_checker.sv
dv/checkers/kg_sched_dump_queue_bind.sv
