rtl/sched/kg_sched_checker.sv
rtl/sched/kg_sched_binds.sv
