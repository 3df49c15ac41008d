rtl/ring/kg_ring_checker.sv
rtl/ring/kg_ring_binds.sv
