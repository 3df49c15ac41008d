rtl/corr/kg_corr_checker.sv
rtl/corr/kg_corr_binds.sv
