rtl/common/kg_pkg.sv
rtl/common/kg_if_raw_sample.sv
rtl/common/kg_if_band_sample.sv
rtl/common/kg_if_timebase.sv
rtl/common/kg_if_ring_status.sv
rtl/common/kg_if_ring_read.sv
rtl/common/kg_if_axil.sv
rtl/common/kg_if_axi.sv
rtl/common/kg_if_record.sv
rtl/common/kg_if_command.sv
rtl/common/kg_if_window.sv
rtl/common/kg_if_codemem.sv
rtl/common/kg_if_dispatch.sv
rtl/common/kg_if_writeback.sv
rtl/common/kg_if_stage.sv
rtl/common/kg_if_loop_stage.sv
rtl/common/kg_if_dump.sv
rtl/common/kg_if_acq_frame.sv
rtl/common/kg_if_tic.sv
rtl/common/kg_sync2.sv
rtl/common/kg_carry_save_sum.sv
rtl/common/kg_clear_tree.sv
rtl/common/kg_async_fifo.sv
rtl/common/kg_cdc_handshake.sv
rtl/common/kg_clock_gate.sv
rtl/common/kg_fifo.sv
rtl/common/kg_ram_sp.sv
rtl/common/kg_ram_1r1w.sv
