rtl/common/checkers/kg_fifo_checker.sv
rtl/common/checkers/kg_async_fifo_checker.sv
rtl/common/checkers/kg_cdc_handshake_checker.sv
rtl/common/checkers/kg_common_binds.sv
