// ============================================================================
// kg_if_writeback.sv : context write-back from one engine
// ============================================================================

interface kg_if_writeback;
  import kg_pkg::*;

  logic                     valid;
  logic                     ready;
  logic [CHANNEL_W-1:0]     channel;
  chan_state_t              state;
  logic                     boundary;     // an epoch ended in this block
  logic                     update_used;  // the staged update was applied
  logic                     stopped;      // STOP applied at the boundary
  logic                     overrun;      // slot check failed, epoch in progress not dumped
  logic                     tic_latched;

  modport engine(
      output valid, input ready, output channel, output state, output boundary,
      output update_used, output stopped, output overrun, output tic_latched
  );
  modport scheduler(
      input valid, output ready, input channel, input state, input boundary,
      input update_used, input stopped, input overrun, input tic_latched
  );
endinterface
