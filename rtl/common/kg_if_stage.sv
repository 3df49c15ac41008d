// ============================================================================
// kg_if_stage.sv : scheduler and command queue exchange
// ============================================================================

interface kg_if_stage;
  import kg_pkg::*;

  // Requests from the scheduler, one stage write answers each
  logic                     req_valid;
  logic                     req_ready;
  stage_request_e           req_kind;
  logic [CHANNEL_W-1:0]     req_channel;
  logic [EPOCH_W-1:0]       req_epoch;

  // Command stage write, after the request's status records were accepted.
  // STAGE_NEXT and STAGE_APPLIED are answered with update.valid set and
  // update.epoch the staged epoch even when no field is staged, so the engine
  // marks that boundary used and the next epoch gets staged in turn.
  logic                     stage_valid;
  logic                     stage_ready;
  logic [CHANNEL_W-1:0]     stage_channel;
  chan_update_t             stage_update;  // slew positioned fields left zero

  // START at the head of an idle channel's list
  logic                     start_valid;
  logic                     start_ready;
  logic [CHANNEL_W-1:0]     start_channel;
  logic [INDEX_W-1:0]       start_sample;
  logic [EPOCH_W-1:0]       start_epoch;
  logic                     start_done;    // pulse, in start order
  logic                     start_ok;      // configuration passed its checks

  // START accepted by the queue: the channel window treats the channel as
  // active from this pulse on
  logic                     start_queued;
  logic [CHANNEL_W-1:0]     start_queued_channel;

  // Channel-stop record queued, for any reason but CONFIG. The queue's entry
  // checks take the channel as idle from this pulse on.
  logic                     stop_queued;
  logic [CHANNEL_W-1:0]     stop_queued_channel;

  modport scheduler(
      output req_valid, input req_ready, output req_kind, output req_channel, output req_epoch,
      input stage_valid, output stage_ready, input stage_channel, input stage_update,
      input start_valid, output start_ready, input start_channel, input start_sample,
      input start_epoch, output start_done, output start_ok, input start_queued,
      input start_queued_channel, output stop_queued, output stop_queued_channel
  );
  modport queue(
      input req_valid, output req_ready, input req_kind, input req_channel, input req_epoch,
      output stage_valid, input stage_ready, output stage_channel, output stage_update,
      output start_valid, input start_ready, output start_channel, output start_sample,
      output start_epoch, input start_done, input start_ok, output start_queued,
      output start_queued_channel, input stop_queued, input stop_queued_channel
  );
endinterface
