rtl/mitig/kg_mitig_checker.sv
rtl/mitig/kg_mitig_notch_checker.sv
rtl/mitig/kg_mitig_bind.sv
