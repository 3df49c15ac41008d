+incdir+dv/top
dv/model/tb_loop_model.sv
