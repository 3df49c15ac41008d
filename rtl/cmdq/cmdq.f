rtl/cmdq/kg_cmdq_links.sv
rtl/cmdq/kg_cmdq.sv
