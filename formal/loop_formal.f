kg_pkg.sv
kg_if_dump.sv
kg_if_record.sv
kg_if_loop_stage.sv
kg_ram_1r1w.sv
kg_clear_tree.sv
kg_carry_save_sum.sv
kg_loop_pkg.sv
kg_loop_multiply.sv
kg_loop_cordic.sv
kg_loop_discriminator.sv
kg_loop_filter.sv
kg_loop_cn0.sv
kg_loop_close.sv
kg_loop_mode.sv
kg_loop_writeback.sv
kg_loop.sv
kg_loop_order_checker.sv
kg_loop_formal.sv
