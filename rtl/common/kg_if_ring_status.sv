// ============================================================================
// kg_if_ring_status.sv : per-band block progress of the sample rings
// ============================================================================

interface kg_if_ring_status;
  import kg_pkg::*;

  logic [BANDS-1:0]                         valid;    // newest is meaningful
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0]      newest;   // newest complete block
  logic [BANDS-1:0]                         writing_valid;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0]      writing;  // block whose first word was written last
  logic [BANDS-1:0]                         complete; // pulse: newest advanced this cycle

  modport source(output valid, output newest, output writing_valid, output writing, output complete);
  modport sink(input valid, input newest, input writing_valid, input writing, input complete);
endinterface
