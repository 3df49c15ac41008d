rtl/common/kg_sync2.sv
rtl/common/kg_fifo.sv
rtl/common/kg_async_fifo.sv
rtl/common/kg_cdc_handshake.sv
rtl/common/checkers/kg_fifo_checker.sv
rtl/common/checkers/kg_async_fifo_checker.sv
rtl/common/checkers/kg_cdc_handshake_checker.sv
rtl/common/checkers/kg_common_binds.sv
+incdir+dv/unit/common
dv/unit/common/tb_cdc_clocks.sv
dv/unit/common/tb_cdc_handshake.sv
