// ============================================================================
// kg_if_tic.sv : TIC slots and channel progress, time unit and scheduler
// ============================================================================

interface kg_if_tic #(
    parameter int NUM_CHANNELS = 128
);
  import kg_pkg::*;

  // Slots of the TICs set and not yet completed
  logic [TIC_SLOTS-1:0]                   slot_valid;
  logic [TIC_SLOTS-1:0][COUNT_W-1:0]      slot_count;    // T, a multiple of 8
  logic [TIC_SLOTS-1:0][NUM_CHANNELS-1:0] pending;

  // Channel flags of the scheduler
  logic [NUM_CHANNELS-1:0]                active;        // START accepted, not idle
  logic [NUM_CHANNELS-1:0]                ahead;         // active, not held or halting, next block not complete
  logic [NUM_CHANNELS-1:0][BAND_W-1:0]    band;

  // One committed write-back, other than an overrun without a latch. It is
  // presented no later than the cycle in which its channel leaves ahead low.
  logic                                   resolve_valid;
  logic [CHANNEL_W-1:0]                   resolve_channel;
  logic                                   resolve_latched;
  logic [INDEX_W-1:0]                     resolve_next;  // next uncorrelated sample

  // A channel stopped, for any reason
  logic                                   stop_valid;
  logic [CHANNEL_W-1:0]                   stop_channel;
  logic [INDEX_W-1:0]                     stop_next;     // next uncorrelated sample

  modport time_unit(
      output slot_valid, output slot_count, output pending,
      input active, input ahead, input band,
      input resolve_valid, input resolve_channel, input resolve_latched, input resolve_next,
      input stop_valid, input stop_channel, input stop_next
  );
  modport scheduler(
      input slot_valid, input slot_count, input pending,
      output active, output ahead, output band,
      output resolve_valid, output resolve_channel, output resolve_latched, output resolve_next,
      output stop_valid, output stop_channel, output stop_next
  );
endinterface
