rtl/codemem/kg_codemem_checker.sv
rtl/codemem/kg_codemem_binds.sv
