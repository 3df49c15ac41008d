rtl/codemem/kg_codemem.sv
