dv/checkers/kg_time_event_drop_checker.sv
dv/checkers/kg_time_event_bind.sv
