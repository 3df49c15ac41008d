// ============================================================================
// kg_load_select.sv : load engine start and settings select
// ============================================================================

module kg_load_select
  import kg_pkg::*;
(
    input  logic      firmware_start,
    input  load_cfg_t firmware_cfg,
    input  logic      acq_start,
    input  load_cfg_t acq_cfg,
    output logic      start,
    output load_cfg_t cfg
);

  // A snapshot-from-memory job runs the load engine with its own settings. A
  // firmware start in the same cycle is lost, as a start while busy would be.
  assign start = firmware_start || acq_start;
  assign cfg   = acq_start ? acq_cfg : firmware_cfg;

endmodule
