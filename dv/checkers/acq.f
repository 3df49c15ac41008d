dv/checkers/kg_acq_accum_start_checker.sv
dv/checkers/kg_acq_accum_bind.sv
