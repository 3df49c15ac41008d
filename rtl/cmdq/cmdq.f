rtl/cmdq/kg_cmdq_pkg.sv
rtl/cmdq/kg_cmdq_links.sv
rtl/cmdq/kg_cmdq_flags.sv
rtl/cmdq/kg_cmdq_starts.sv
rtl/cmdq/kg_cmdq_push.sv
rtl/cmdq/kg_cmdq_record_fifo.sv
rtl/cmdq/kg_cmdq_status.sv
rtl/cmdq/kg_cmdq_sequencer.sv
rtl/cmdq/kg_cmdq.sv
