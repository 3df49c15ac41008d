rtl/dma/kg_dma_checker.sv
rtl/dma/kg_dma_bind.sv
