// ============================================================================
// kg_if_loop_stage.sv : loop engine writes to the loop stage
// ============================================================================

interface kg_if_loop_stage;
  import kg_pkg::*;

  logic                     valid;
  logic                     ready;
  logic [CHANNEL_W-1:0]     channel;
  chan_update_t             update;  // rates and slew for update.epoch

  modport loop(output valid, input ready, output channel, output update);
  modport scheduler(input valid, output ready, input channel, input update);
endinterface
