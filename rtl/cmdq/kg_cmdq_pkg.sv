// ============================================================================
// kg_cmdq_pkg.sv : entry formats and checks of the command queue
// ============================================================================

package kg_cmdq_pkg;
  import kg_pkg::*;

  localparam int ENTRY_W = $clog2(CMD_QUEUE_DEPTH);

  localparam logic [31:0] CODE_RATE_MAX = 32'h8000_0000;
  localparam logic [31:0] CODE_RATE_MAX_G1 = 32'h4000_0000;
  localparam logic signed [TAP_OFFSET_W-1:0] TAP_HIGH = TAP_OFFSET_W'(TAP_OFFSET_MAX);
  localparam logic signed [TAP_OFFSET_W-1:0] TAP_LOW = -TAP_HIGH;
  localparam logic [3:0] LOOP_MODE_LAST = 4'(LOOP_BYPASS);
  localparam logic [7:0] BANDWIDTH_LAST = 8'(BANDWIDTH_ENTRIES - 1);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [ENTRY_W-1:0] entry_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] last_epoch;    // order check, since the last START
    logic [EPOCH_W-1:0] staged_epoch;
    entry_t             head;
    entry_t             tail;
  } channel_record_t;

  // Command as stored, without its channel
  typedef struct packed {
    logic [31:0]          payload_high;
    logic [31:0]          payload_low;
    logic [EPOCH_W-1:0]   epoch;
    logic [CMD_TAG_W-1:0] tag;
    logic [3:0]           argument;
    command_e             opcode;
  } entry_word_t;

  typedef struct packed {
    logic [31:0]          payload_high;
    logic [31:0]          payload_low;
    logic [EPOCH_W-1:0]   epoch;
    logic [CMD_TAG_W-1:0] tag;
    logic [3:0]           opcode;
    command_status_e      status;
    logic [CHANNEL_W-1:0] channel;
    logic [BAND_W-1:0]    band;
  } status_record_t;

  typedef struct packed {
    logic set_busy;
    logic clear_busy;
    logic set_active;
    logic clear_active;
    logic set_known;
    logic clear_known;
    logic write_nonempty;
    logic nonempty;
  } flag_update_t;

  // Sequencer
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PUSH_ACCEPT,
    ST_PUSH_LOOKUP,
    ST_PUSH_COMPARE,
    ST_PUSH_DECIDE,
    ST_PUSH_APPLY,
    ST_STAGE_ACCEPT,
    ST_CHANNEL_READ,
    ST_CHANNEL_LOAD,
    ST_POP_READ,
    ST_POP_EMIT,
    ST_WALK_READ,
    ST_WALK_COMPARE,
    ST_WALK_EVAL,
    ST_PRESENT_READ,
    ST_PRESENT_LOAD,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    OP_STAGE,
    OP_PRESENT,
    OP_RESULT
  } operation_e;

  typedef enum logic [1:0] {
    POP_ONE,
    POP_STAGED,
    POP_ALL
  } pop_mode_e;

  typedef enum logic [1:0] {
    TURN_STAGE,
    TURN_PUSH,
    TURN_PRESENT
  } turn_e;

  // ==========================================================================
  // Entry checks
  // ==========================================================================

  // Epochs count modulo 2^32, so one precedes another when their 32-bit
  // difference is negative
  function automatic logic epoch_before(input logic [EPOCH_W-1:0] epoch,
                                        input logic [EPOCH_W-1:0] reference);
    logic [EPOCH_W-1:0] difference;
    difference = epoch - reference;
    return difference[EPOCH_W-1];
  endfunction

  function automatic logic tap_out_of_range(input logic [TAP_OFFSET_W-1:0] offset);
    return $signed(offset) < TAP_LOW || $signed(offset) > TAP_HIGH;
  endfunction

  function automatic logic field_error(
      input command_e opcode, input logic [3:0] argument, input logic [31:0] payload_high,
      input logic [31:0] payload_low, input logic [BAND_W-1:0] band);
    logic [31:0] rate_max;
    logic        taps_bad;
    rate_max = (band == BAND_G1) ? CODE_RATE_MAX_G1 : CODE_RATE_MAX;
    taps_bad = tap_out_of_range(payload_low[15:0]) || tap_out_of_range(payload_low[31:16]) ||
        tap_out_of_range(payload_high[15:0]) || tap_out_of_range(payload_high[31:16]);
    case (opcode)
      CMD_START, CMD_STOP, CMD_CARRIER, CMD_SLEW: return argument != '0;
      CMD_CODE_RATE: return argument != '0 || payload_low > rate_max;
      CMD_TAP_OFFSETS: return argument != '0 || taps_bad;
      CMD_LOOP_MODE: return argument > LOOP_MODE_LAST;
      CMD_BANDWIDTH: return argument != '0 || payload_low[7:0] > BANDWIDTH_LAST;
      default: return 1'b1;
    endcase
  endfunction

  // Last pushed of a type wins, so fields are overwritten in list order
  function automatic chan_update_t merge_command(
      input chan_update_t update, input command_e opcode, input logic [1:0] mode,
      input logic [31:0] payload_high, input logic [31:0] payload_low);
    chan_update_t merged = update;
    case (opcode)
      CMD_STOP: merged.stop = 1'b1;
      CMD_CODE_RATE: begin
        merged.code_rate_valid = 1'b1;
        merged.code_rate       = payload_low;
      end
      CMD_CARRIER: begin
        merged.carrier_rate_valid = 1'b1;
        merged.carrier_rate       = payload_low;
      end
      CMD_SLEW: begin
        merged.slew_valid = 1'b1;
        merged.slew_value = payload_low;
      end
      CMD_TAP_OFFSETS: begin
        merged.taps_valid  = 1'b1;
        merged.tap_offsets = {payload_high, payload_low};
      end
      CMD_LOOP_MODE: begin
        merged.loop_mode_valid = 1'b1;
        merged.loop_mode       = loop_mode_e'(mode);
      end
      CMD_BANDWIDTH: begin
        merged.bandwidth_valid = 1'b1;
        merged.bandwidth       = payload_low[7:0];
      end
      default:  ;
    endcase
    return merged;
  endfunction

endpackage
