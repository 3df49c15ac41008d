rtl/dfe/kg_dfe_trig.sv
rtl/dfe/kg_dfe_nco.sv
rtl/dfe/kg_dfe_mixer.sv
rtl/dfe/kg_dfe_halfband.sv
rtl/dfe/kg_dfe_band.sv
rtl/dfe/kg_dfe.sv
