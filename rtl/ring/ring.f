rtl/ring/kg_ring.sv
