dv/cover/kg_dma_cover.sv
dv/cover/kg_halfband_cover.sv
dv/cover/kg_blanker_cover.sv
dv/cover/kg_requant_cover.sv
dv/cover/kg_cover_binds.sv
