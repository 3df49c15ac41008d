-f rtl/common/common.f
-f rtl/common/checkers/checkers.f
-f rtl/dma/dma.f
-f rtl/dma/dma_checkers.f
dv/unit/dma/tb_dma.sv
