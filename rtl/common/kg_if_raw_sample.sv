// ============================================================================
// kg_if_raw_sample.sv : core-side ADC sample stream
// ============================================================================

interface kg_if_raw_sample;
  import kg_pkg::*;

  logic                     valid;
  logic                     first;  // first sample after a timebase restart
  logic [COUNT_W-1:0]       count;
  logic [ADC_W-1:0]         l1_i;   // offset-binary codes
  logic [ADC_W-1:0]         l1_q;
  logic [ADC_W-1:0]         l5;

  modport source(output valid, output first, output count, output l1_i, output l1_q, output l5);
  modport sink(input valid, input first, input count, input l1_i, input l1_q, input l5);
endinterface
