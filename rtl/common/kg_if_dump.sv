// ============================================================================
// kg_if_dump.sv : ordered records from the dump queue to the loop engine
// ============================================================================

interface kg_if_dump;
  import kg_pkg::*;

  logic                                 valid;
  logic                                 ready;
  logic       [RECORD_BEATS*BEAT_W-1:0] data;  // beat 0 in the low bits
  dump_side_t                           side;

  modport source(output valid, input ready, output data, output side);
  modport sink(input valid, output ready, input data, input side);
endinterface
