rtl/dfe/kg_dfe_checker.sv
rtl/dfe/kg_dfe_bind.sv
