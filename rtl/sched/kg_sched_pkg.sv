// ============================================================================
// kg_sched_pkg.sv : scheduler words, records and helper types
// ============================================================================

package kg_sched_pkg;
  import kg_pkg::*;

  // ==========================================================================
  // Channel window words
  // ==========================================================================

  localparam int CFG_WORDS = 26;
  localparam int CFG_W = CFG_WORDS * 32;
  localparam int WORD_STATE = 32;
  localparam int WORD_EPOCH = 33;
  localparam int WORD_CODE_RATE = 34;
  localparam int WORD_CARRIER_RATE = 35;

  localparam int WORD_CTRL = 0;
  localparam int WORD_CODE = 1;
  localparam int WORD_SECONDARY = 2;
  localparam int WORD_SECONDARY_DATA = 3;
  localparam int WORD_PILOT_LFSR1 = 4;
  localparam int WORD_PILOT_INIT1 = 5;
  localparam int WORD_PILOT_LFSR2 = 6;
  localparam int WORD_PILOT_INIT2 = 7;
  localparam int WORD_DATA_LFSR1 = 8;
  localparam int WORD_DATA_INIT1 = 9;
  localparam int WORD_DATA_LFSR2 = 10;
  localparam int WORD_DATA_INIT2 = 11;
  localparam int WORD_PILOT_BASE = 12;
  localparam int WORD_DATA_BASE = 13;
  localparam int WORD_TAPS_EARLY = 14;
  localparam int WORD_TAPS_LATE = 15;
  localparam int WORD_START_FRACTION = 16;
  localparam int WORD_START_CHIP = 17;
  localparam int WORD_START_CARRIER = 18;
  localparam int WORD_START_CYCLES = 19;
  localparam int WORD_START_CODE_RATE = 20;
  localparam int WORD_START_CARRIER_RATE = 21;
  localparam int WORD_AIDING = 22;
  localparam int WORD_TONG = 23;
  localparam int WORD_TONG_THRESHOLD = 24;
  localparam int WORD_BUMP = 25;

  typedef logic [CFG_WORDS-1:0][31:0] cfg_words_t;

  // Writable bits of each configuration word, reserved bits clear
  function automatic logic [31:0] cfg_mask(input int word);
    case (word)
      WORD_CTRL:                                                            return 32'h00FF_03FF;
      WORD_CODE:                                                            return 32'h00FF_3FFF;
      WORD_SECONDARY:                                                       return 32'h0FFF_FFFF;
      WORD_SECONDARY_DATA:                                                  return 32'h0000_0FFF;
      WORD_PILOT_LFSR1, WORD_PILOT_LFSR2, WORD_DATA_LFSR1, WORD_DATA_LFSR2: return 32'h3FFF_3FFF;
      WORD_PILOT_INIT1, WORD_PILOT_INIT2, WORD_DATA_INIT1, WORD_DATA_INIT2: return 32'h0000_3FFF;
      WORD_PILOT_BASE, WORD_DATA_BASE:                                      return 32'h0007_FFFF;
      WORD_START_CHIP:                                                      return 32'hFF7F_3FFF;
      WORD_BUMP:                                                            return 32'h0000_00FF;
      default:                                                              return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic chan_cfg_t cfg_decode(input cfg_words_t words);
    chan_cfg_t cfg;
    cfg.band                    = words[WORD_CTRL][1:0];
    cfg.pilot.memory            = words[WORD_CTRL][2];
    cfg.data.memory             = words[WORD_CTRL][3];
    cfg.data_enable             = words[WORD_CTRL][4];
    cfg.modulation              = modulation_e'(words[WORD_CTRL][6:5]);
    cfg.loop_mode               = loop_mode_e'(words[WORD_CTRL][8:7]);
    cfg.dump_enable             = words[WORD_CTRL][9];
    cfg.bandwidth               = words[WORD_CTRL][23:16];
    cfg.length                  = words[WORD_CODE][13:0];
    cfg.periods                 = words[WORD_CODE][23:16];
    cfg.pilot.lfsr1.feedback    = words[WORD_PILOT_LFSR1][13:0];
    cfg.pilot.lfsr1.output_mask = words[WORD_PILOT_LFSR1][29:16];
    cfg.pilot.lfsr1.init        = words[WORD_PILOT_INIT1][13:0];
    cfg.pilot.lfsr2.feedback    = words[WORD_PILOT_LFSR2][13:0];
    cfg.pilot.lfsr2.output_mask = words[WORD_PILOT_LFSR2][29:16];
    cfg.pilot.lfsr2.init        = words[WORD_PILOT_INIT2][13:0];
    cfg.pilot.base              = words[WORD_PILOT_BASE][18:0];
    cfg.pilot.secondary_length  = words[WORD_SECONDARY][7:0];
    cfg.pilot.secondary_word    = words[WORD_SECONDARY][27:16];
    cfg.data.lfsr1.feedback     = words[WORD_DATA_LFSR1][13:0];
    cfg.data.lfsr1.output_mask  = words[WORD_DATA_LFSR1][29:16];
    cfg.data.lfsr1.init         = words[WORD_DATA_INIT1][13:0];
    cfg.data.lfsr2.feedback     = words[WORD_DATA_LFSR2][13:0];
    cfg.data.lfsr2.output_mask  = words[WORD_DATA_LFSR2][29:16];
    cfg.data.lfsr2.init         = words[WORD_DATA_INIT2][13:0];
    cfg.data.base               = words[WORD_DATA_BASE][18:0];
    cfg.data.secondary_length   = words[WORD_SECONDARY][15:8];
    cfg.data.secondary_word     = words[WORD_SECONDARY_DATA][11:0];
    cfg.aiding                  = words[WORD_AIDING];
    cfg.tong                    = words[WORD_TONG];
    cfg.tong_threshold          = words[WORD_TONG_THRESHOLD];
    cfg.bump_limit              = words[WORD_BUMP][7:0];
    return cfg;
  endfunction

  // Tap offsets in context order: VE, E, L, VL
  function automatic logic [TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] taps_decode(input logic [31:0] early,
                                                                           input logic [31:0] late);
    return {late[31:16], late[15:0], early[31:16], early[15:0]};
  endfunction

  // ==========================================================================
  // Sub-band limits
  // ==========================================================================

  function automatic logic [9:0] min_epoch_chips(input logic [BAND_W-1:0] band);
    return (band == BAND_G1) ? 10'(MIN_EPOCH_CHIPS_G1) : 10'(MIN_EPOCH_CHIPS_L1);
  endfunction

  function automatic logic [31:0] max_code_rate(input logic [BAND_W-1:0] band);
    return (band == BAND_G1) ? 32'h4000_0000 : 32'h8000_0000;
  endfunction

  // ==========================================================================
  // Slew and stop types
  // ==========================================================================

  typedef struct packed {
    logic [CODE_LENGTH_W-1:0] chip;
    logic [PERIOD_W-1:0]      period;
    logic                     lengthened;
    logic [7:0]               fraction;
    component_state_t         pilot;
    component_state_t         data;
  } slew_position_t;

  typedef enum logic [1:0] {
    HALT_COMMAND  = 2'd0,
    HALT_OVERRUN  = 2'd1,
    HALT_TIMEBASE = 2'd2
  } halt_e;

  localparam logic [7:0] REASON_COMMAND = 8'd1;
  localparam logic [7:0] REASON_OVERRUN = 8'd2;
  localparam logic [7:0] REASON_TIMEBASE = 8'd3;
  localparam logic [7:0] REASON_CONFIG = 8'd5;

  localparam int RECORD_W = RECORD_BEATS * BEAT_W;

  function automatic logic [RECORD_W-1:0] stop_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel, input logic [7:0] reason,
      input logic [EPOCH_W-1:0] epoch, input logic [INDEX_W-1:0] next_sample);
    channel_stop_record_t record;
    record                = '0;
    record.header.kind    = REC_CHANNEL_STOP;
    record.header.band    = band;
    record.header.channel = channel;
    record.reason         = reason;
    record.epoch          = epoch;
    record.next_sample    = next_sample;
    return record;
  endfunction

  // Blocks between the newest complete block and a channel's next block,
  // saturated. Negative means the next block is not complete yet.
  localparam int LAG_W = 8;
  localparam int LAG_BEHIND = 4;
  localparam int LAG_INTACT = INTACT_BLOCKS - 1;
  localparam logic [LAG_W-1:0] LAG_MIN = {1'b1, {(LAG_W - 1) {1'b0}}};
  localparam logic [LAG_W-1:0] LAG_MAX = {1'b0, {(LAG_W - 1) {1'b1}}};

  // ==========================================================================
  // Block distances
  // ==========================================================================

  localparam int PART_W = BLOCK_INDEX_W / 3;

  // The tests below look at the low width bits of their operands, and are
  // written without a carry chain.

  // next == base + 1. The bits that differ form a run from bit 0, and next
  // has only the top bit of that run set. The wrap from all ones to zero is
  // the one run without a top.
  function automatic logic block_follows(input block_index_t next, input block_index_t base,
                                         input int width);
    logic [BLOCK_INDEX_W:0] differ;
    logic                   follows;
    logic                   next_zero;
    logic                   base_ones;

    differ    = '0;
    next_zero = 1'b1;
    base_ones = 1'b1;
    for (int bit_index = 0; bit_index < BLOCK_INDEX_W; bit_index++) begin
      if (bit_index < width) begin
        differ[bit_index] = next[bit_index] ^ base[bit_index];
        next_zero         = next_zero && !next[bit_index];
        base_ones         = base_ones && base[bit_index];
      end
    end

    follows = differ[0];
    for (int bit_index = 0; bit_index < BLOCK_INDEX_W; bit_index++) begin
      if (bit_index < width) begin
        if (differ[bit_index+1] && (!differ[bit_index] || next[bit_index])) follows = 1'b0;
        if (differ[bit_index] && !differ[bit_index+1] && !next[bit_index]) follows = 1'b0;
      end
    end
    return follows || (next_zero && base_ones);
  endfunction

  // left < right, by a tree of pairs of bit groups
  function automatic logic block_less(input block_index_t left, input block_index_t right,
                                      input int width);
    logic [BLOCK_INDEX_W-1:0] less;
    logic [BLOCK_INDEX_W-1:0] equal;

    for (int bit_index = 0; bit_index < BLOCK_INDEX_W; bit_index++) begin
      less[bit_index]  = (bit_index < width) && !left[bit_index] && right[bit_index];
      equal[bit_index] = (bit_index >= width) || (left[bit_index] == right[bit_index]);
    end
    for (int span = 1; span < BLOCK_INDEX_W; span = span * 2) begin
      for (
          int bit_index = 0; bit_index + span < BLOCK_INDEX_W; bit_index = bit_index + 2 * span
      ) begin
        less[bit_index]  = less[bit_index+span] || (equal[bit_index+span] && less[bit_index]);
        equal[bit_index] = equal[bit_index+span] && equal[bit_index];
      end
    end
    return less[0];
  endfunction

  // Rate commands applied at the newest boundary of a channel
  localparam int RATE_CODE = 0;
  localparam int RATE_CARRIER = 1;

endpackage
