rtl/cmdq/kg_cmdq_checker.sv
rtl/cmdq/kg_cmdq_record_fifo_checker.sv
rtl/cmdq/kg_cmdq_bind.sv
