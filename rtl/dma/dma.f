rtl/dma/kg_dma_skid.sv
rtl/dma/kg_dma_coalesce.sv
rtl/dma/kg_dma_ring.sv
rtl/dma/kg_dma_write.sv
rtl/dma/kg_dma_load.sv
rtl/dma/kg_dma.sv
