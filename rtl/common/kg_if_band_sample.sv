// ============================================================================
// kg_if_band_sample.sv : one sub-band sample stream
// ============================================================================

interface kg_if_band_sample #(
    parameter int WIDTH = kg_pkg::DFE_W
);
  import kg_pkg::*;

  logic                     valid;
  logic                     first;    // first sample after a timebase restart, only with valid
  logic [INDEX_W-1:0]       index;    // sub-band sample index
  logic signed [WIDTH-1:0]  i;
  logic signed [WIDTH-1:0]  q;
  logic                     blanked;  // zeroed by the pulse blanker

  modport source(output valid, output first, output index, output i, output q, output blanked);
  modport sink(input valid, input first, input index, input i, input q, input blanked);
endinterface
