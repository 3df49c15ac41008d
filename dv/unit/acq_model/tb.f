dv/model/kg_model_dpi.sv
dv/model/kg_acq_dpi.sv
dv/unit/acq_model/tb_acq_model.sv
