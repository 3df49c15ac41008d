// ============================================================================
// kg_if_record.sv : whole ring records toward the DMA
// ============================================================================

interface kg_if_record #(
    parameter int BEATS = 4
);
  import kg_pkg::*;

  logic                    valid;
  logic                    ready;
  logic [BEATS*BEAT_W-1:0] data;  // beat 0 in the low bits

  modport source(output valid, input ready, output data);
  modport sink(input valid, output ready, input data);
endinterface
