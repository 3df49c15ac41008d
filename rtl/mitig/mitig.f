rtl/mitig/kg_mitig_notch_table_pkg.sv
rtl/mitig/kg_mitig_blanker.sv
rtl/mitig/kg_mitig_notch_product.sv
rtl/mitig/kg_mitig_notch.sv
rtl/mitig/kg_mitig_requant.sv
rtl/mitig/kg_mitig_window.sv
rtl/mitig/kg_mitig_band.sv
rtl/mitig/kg_mitig.sv
