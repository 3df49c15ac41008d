rtl/cmdq/kg_cmdq_checker.sv
rtl/cmdq/kg_cmdq_bind.sv
