rtl/loop/kg_loop_pkg.sv
rtl/loop/kg_loop_multiply.sv
rtl/loop/kg_loop_cordic.sv
rtl/loop/kg_loop_discriminator.sv
rtl/loop/kg_loop_filter.sv
rtl/loop/kg_loop_cn0.sv
rtl/loop/kg_loop_close.sv
rtl/loop/kg_loop_mode.sv
rtl/loop/kg_loop_writeback.sv
rtl/loop/kg_loop.sv
