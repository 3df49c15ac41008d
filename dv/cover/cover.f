dv/cover/kg_dma_cover.sv
dv/cover/kg_halfband_cover.sv
dv/cover/kg_blanker_cover.sv
dv/cover/kg_requant_cover.sv
dv/cover/kg_cmdq_cover.sv
dv/cover/kg_sched_cover.sv
dv/cover/kg_corr_cover.sv
dv/cover/kg_interrupt_cover.sv
dv/cover/kg_clock_stop_cover.sv
dv/cover/kg_tic_cover.sv
dv/cover/kg_acq_job_cover.sv
dv/cover/kg_reset_cover.sv
dv/cover/kg_cover_binds.sv
