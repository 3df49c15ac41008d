// ============================================================================
// kg_if_timebase.sv : timebase restart and sample-path state
// ============================================================================

interface kg_if_timebase;
  import kg_pkg::*;

  logic                     restart;     // one-cycle pulse, every consumer drops its state
  logic                     open;        // samples are flowing with valid counts
  logic [COUNT_W-1:0]       first_count; // count of the first sample after the restart
  logic [COUNT_W-1:0]       count;       // count of the newest sample delivered

  modport source(output restart, output open, output first_count, output count);
  modport sink(input restart, input open, input first_count, input count);
endinterface
