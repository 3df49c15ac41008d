// ============================================================================
// kg_if_dispatch.sv : block dispatch from the scheduler to one engine
// ============================================================================

interface kg_if_dispatch;
  import kg_pkg::*;

  logic                     valid;
  logic                     ready;        // engine can take its next block
  logic [CHANNEL_W-1:0]     channel;
  logic [BLOCK_INDEX_W-1:0] block;        // block of the channel's sub-band
  logic                     start;        // first block after START
  logic [INDEX_W-1:0]       start_sample; // n0, when start is set
  chan_cfg_t                cfg;
  chan_state_t              state;
  chan_update_t             update;       // merged command and loop stage
  logic [INDEX_W-1:0]       tic_sample;   // pending TIC sample of the sub-band
  logic                     tic_valid;    // channel is pending on that TIC

  modport scheduler(
      output valid, input ready, output channel, output block, output start, output start_sample,
      output cfg, output state, output update, output tic_sample, output tic_valid
  );
  modport engine(
      input valid, output ready, input channel, input block, input start, input start_sample,
      input cfg, input state, input update, input tic_sample, input tic_valid
  );
endinterface
