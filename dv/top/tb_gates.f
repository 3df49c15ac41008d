rtl/common/kg_pkg.sv
-f rtl/common/macros/macros.f
+incdir+dv/top
dv/model/kg_model_dpi.sv
dv/model/kg_channel_dpi.sv
dv/model/kg_acq_dpi.sv
dv/top/tb_top_pkg.sv
dv/top/tb_axil_driver.sv
dv/top/tb_axil_checker.sv
dv/top/tb_axi_memory.sv
dv/top/tb_axi_checker.sv
dv/top/tb_adc_driver.sv
dv/top/tb_sample_monitor.sv
dv/top/tb_watchdog.sv
dv/top/tb_top.sv
dv/top/tb_gates_top.sv
