// ============================================================================
// kg_time_pkg.sv : measurement and time constants and formats
// ============================================================================

package kg_time_pkg;
  import kg_pkg::*;

  // ==========================================================================
  // TIC rules
  // ==========================================================================

  localparam int TIC_LEAD           = 64;    // counts ahead of the newest sample
  localparam int TIC_LEAD_CEIL      = TIC_LEAD + 7;
  localparam int TIC_SPACING        = 8192;  // one G1 block
  localparam int TIC_ALIGN          = 3;     // T is a multiple of 8
  localparam int TIC_SLOT_W         = 1;
  localparam int TIC_NUMBER_W       = 8;
  localparam int TIC_OUTSTANDING_W  = CHANNEL_W + 2;  // signed

  // ==========================================================================
  // Event tagger and PPS generator
  // ==========================================================================

  localparam int EVENT_FIFO_LOG2    = 3;     // eight entries
  localparam int PPS_FIFO_LOG2      = 1;     // two entries
  localparam int EVENT_NUMBER_W     = 8;
  localparam int DROP_W             = 16;
  localparam int PPS_PERIOD_MIN     = 64;
  localparam int PPS_MARGIN         = 16;
  localparam int FRACTION_W         = 32;

  typedef struct packed {
    logic        enable;
    logic [31:0] period;
    logic [31:0] fraction;
    logic [31:0] width;
  } pps_settings_t;

  // One transfer carries everything waiting, applied in field order
  typedef struct packed {
    logic               disarm;
    logic               config_valid;
    pps_settings_t      settings;
    logic               arm;
    logic [COUNT_W-1:0] start;
    logic               step;
    logic [31:0]        step_value;
  } pps_command_t;

  typedef struct packed {
    logic [EVENT_NUMBER_W-1:0] number;
    logic [COUNT_W-1:0]        count;
  } event_tag_t;

  typedef struct packed {
    logic [EVENT_NUMBER_W-1:0] number;
    logic [COUNT_W-1:0]        count;
    logic [FRACTION_W-1:0]     qerr;
  } pps_tag_t;

  typedef struct packed {
    logic [DROP_W-1:0] pps;
    logic [DROP_W-1:0] events;
  } drop_counts_t;

  // ==========================================================================
  // Measurement records
  // ==========================================================================

  localparam int RECORD_W           = RECORD_BITS;

  function automatic logic [RECORD_W-1:0] not_latched_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel,
      input logic [TIC_NUMBER_W-1:0] number, input logic [COUNT_W-1:0] tic_count);
    tic_latch_record_t record;
    record                = '0;
    record.header.kind    = REC_TIC_LATCH;
    record.header.band    = band;
    record.header.channel = channel;
    record.tic_number     = number;
    record.not_latched    = 1'b1;
    record.tic_count      = tic_count;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] done_record(
      input logic [TIC_NUMBER_W-1:0] number, input logic [COUNT_W-1:0] tic_count,
      input logic stopped, input logic aborted, input logic [7:0] written);
    tic_done_record_t record;
    record                 = '0;
    record.header.kind     = REC_TIC_DONE;
    record.tic_number      = number;
    record.tic_count       = tic_count;
    record.channel_stopped = stopped;
    record.aborted         = aborted;
    record.latch_records   = written;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] event_record(input event_tag_t tag);
    event_record_t record;
    record              = '0;
    record.header.kind  = REC_EVENT;
    record.event_number = tag.number;
    record.edge_count   = tag.count;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] pps_record(input pps_tag_t tag);
    pps_record_t record;
    record              = '0;
    record.header.kind  = REC_PPS;
    record.pps_number   = tag.number;
    record.edge_count   = tag.count;
    record.quantization = tag.qerr;
    return record;
  endfunction

  // next == base + 1 without a carry chain: the bits that differ form a run
  // from bit 0, and next has only the top bit of that run set. The wrap
  // from all ones to zero is the one run without a top.
  function automatic logic count_follows(input logic [COUNT_W-1:0] next,
                                         input logic [COUNT_W-1:0] base);
    logic [COUNT_W:0] differ;
    logic             follows;
    differ  = {1'b0, next ^ base};
    follows = differ[0];
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      if (differ[bit_index+1] && (!differ[bit_index] || next[bit_index])) follows = 1'b0;
      if (differ[bit_index] && !differ[bit_index+1] && !next[bit_index]) follows = 1'b0;
    end
    return follows || (next == '0 && base == '1);
  endfunction

  function automatic logic [RECORD_W-1:0] timebase_record(input logic [7:0] restarts,
                                                          input logic [COUNT_W-1:0] first_count);
    timebase_record_t record;
    record               = '0;
    record.header.kind   = REC_TIMEBASE;
    record.restarts      = restarts;
    record.restart_count = first_count;
    return record;
  endfunction

endpackage
