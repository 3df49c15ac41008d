// ============================================================================
// kg_loop_pkg.sv : loop engine widths, state and tables
// ============================================================================

package kg_loop_pkg;
  import kg_pkg::*;

  // ==========================================================================
  // Widths and timing
  // ==========================================================================

  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int CORDIC_W = 36;  // x and y never pass 35 bits
  localparam int ANGLE_W = 24;  // z in 2^-24 cycle
  localparam int CORDIC_STEPS = 16;
  localparam int CORDIC_LATENCY = CORDIC_STEPS + 6;
  localparam int PHASE_W = 16;  // 2^-16 cycle
  localparam int MAGNITUDE_W = 34;
  localparam int ACC_W48 = 48;
  localparam int MUL_W = 17;
  localparam int PRODUCT_W = 2 * MUL_W;
  localparam int WINDOW_DUMPS = 32;
  localparam int Q_MAX = 4095;
  localparam int Q_FIRST_W = 8;  // bits of the first dump of a C/N0 window
  localparam int SUM2_W = 29;
  localparam int SUM4_W = 53;
  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int ACCEPT_INTERVAL = 32;

  // The discriminator results and the job both appear this many cycles
  // after a record is accepted.
  localparam int DISC_LATENCY = 2 * CORDIC_LATENCY + 6;
  localparam int FILTER_LATENCY = 28;

  localparam logic [15:0] LOCK_METRIC_START = 16'd16384;

  // ==========================================================================
  // Carrier discriminators
  // ==========================================================================

  // Costas two-quadrant arctangent when the pilot taps carry the data bits
  function automatic logic signed [PHASE_W-1:0] pll_error(input logic signed [PHASE_W-1:0] phase,
                                                          input logic data_enable);
    return data_enable ? phase : PHASE_W'($signed(phase[PHASE_W-2:0]));
  endfunction

  // Phase step between consecutive prompts, the cross-dot arctangent
  function automatic logic signed [PHASE_W-1:0] fll_error(
      input logic signed [PHASE_W-1:0] phase, input logic [PHASE_W-1:0] previous,
      input logic previous_valid, input logic data_enable);
    logic [PHASE_W-1:0] step;
    step = phase - previous;
    if (!previous_valid) begin
      return '0;
    end
    return data_enable ? step : PHASE_W'($signed(step[PHASE_W-2:0]));
  endfunction

  // ==========================================================================
  // Records the loop acts on
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_PASS      = 3'd0,
    OP_DUMP      = 3'd1,
    OP_START     = 3'd2,
    OP_CARRIER   = 3'd3,
    OP_CODE      = 3'd4,
    OP_TAPS      = 3'd5,
    OP_BANDWIDTH = 3'd6,
    OP_STOP      = 3'd7
  } loop_op_e;

  typedef enum logic [2:0] {
    VECTOR_P  = 3'd0,
    VECTOR_VE = 3'd1,
    VECTOR_E  = 3'd2,
    VECTOR_L  = 3'd3,
    VECTOR_VL = 3'd4,
    DIVIDE    = 3'd5
  } cordic_tag_e;

  // ==========================================================================
  // Channel loop state, one RAM row
  // ==========================================================================

  typedef struct packed {
    logic [ACC_W48-1:0] frequency;       // v
    logic [ACC_W48-1:0] frequency_rate;  // a
    logic [ACC_W48-1:0] code;            // c
    logic [PHASE_W-1:0] phase;           // p
    logic               phase_valid;
    logic [15:0]        lock_metric;     // m
    logic               mode_valid;      // a dump has been seen since the START
    loop_mode_e         last_mode;
    logic [7:0]         tong_count;
    logic               detected;
    logic [7:0]         early_count;
    logic [7:0]         late_count;
    logic [EPOCH_W-1:0] hold_epoch;
    logic               hold_valid;
    logic [15:0]        very_early;
    logic [15:0]        very_late;
    logic [5:0]         window_count;
    logic [4:0]         window_shift;
    logic [SUM2_W-1:0]  sum2;
    logic [SUM4_W-1:0]  sum4;
    logic               data_enable;     // configuration taken at the START
    logic [31:0]        aiding;
    logic [31:0]        tong;
    logic [31:0]        tong_threshold;
    logic [7:0]         bump_limit;
  } loop_state_t;

  // Everything the filters, detectors and write-back take from one record
  typedef struct packed {
    loop_op_e                         op;
    loop_mode_e                       mode;
    logic [CHANNEL_W-1:0]             channel;
    logic [BAND_W-1:0]                band;
    logic [EPOCH_W-1:0]               epoch;
    logic [SAMPLE_COUNT_W-1:0]        sample_count;
    logic [31:0]                      payload_low;
    logic [31:0]                      payload_high;
    loop_state_t                      state;
    loop_cfg_t                        cfg;
    logic [BANDWIDTH_WORDS-1:0][31:0] coef;
    loop_status_t                     status;
  } loop_job_t;

  // Window close request, from the write-back to the C/N0 close unit
  typedef struct packed {
    logic [CHANNEL_W-1:0]      channel;
    logic [BAND_W-1:0]         band;
    logic [SAMPLE_COUNT_W-1:0] sample_count;
    logic [SUM2_W-1:0]         sum2;
    logic [SUM4_W-1:0]         sum4;
    logic [31:0]               thresholds;    // table word 7 of the entry in use
    logic [3:0]                bandwidth;
  } window_close_t;

  // ==========================================================================
  // Bandwidth table words
  // ==========================================================================

  localparam int COEF_K1 = 0;
  localparam int COEF_K2 = 1;
  localparam int COEF_K3 = 2;
  localparam int COEF_F1 = 3;
  localparam int COEF_F2 = 4;
  localparam int COEF_D1 = 5;
  localparam int COEF_D2 = 6;
  localparam int COEF_THRESHOLDS = 7;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================

  // Bits without leading zeros, 0 for 0
  function automatic logic [6:0] bit_length(input logic [63:0] value);
    logic [6:0] length;
    length = '0;
    for (int index = 0; index < 64; index++) begin
      if (value[index]) begin
        length = 7'(index + 1);
      end
    end
    return length;
  endfunction

  // floor((value + 2^15) / 2^16) of a loop output kept in 50 bits
  function automatic logic signed [ACC_W48-14:0] round_rate(input logic [ACC_W48+1:0] value);
    logic [ACC_W48+2:0] sum;
    sum = {value[ACC_W48+1], value} + (ACC_W48 + 3)'(32768);
    return sum[ACC_W48+2:16];
  endfunction

  // sat_48 of a sum formed in 50 bits
  function automatic logic [ACC_W48-1:0] saturate_48(input logic [ACC_W48+1:0] value);
    if (value[ACC_W48+1:ACC_W48-1] == 3'b000 || value[ACC_W48+1:ACC_W48-1] == 3'b111) begin
      return value[ACC_W48-1:0];
    end
    return value[ACC_W48+1] ? {1'b1, {(ACC_W48 - 1) {1'b0}}} : {1'b0, {(ACC_W48 - 1) {1'b1}}};
  endfunction

  // Largest code rate of a sub-band
  function automatic logic [31:0] code_rate_max(input logic [BAND_W-1:0] band);
    return (band == BAND_G1) ? 32'h4000_0000 : 32'h8000_0000;
  endfunction

  // 256 log2 of the sub-band rate, rounded
  function automatic logic [12:0] band_log(input logic [BAND_W-1:0] band);
    case (band)
      BAND_G1: return 13'd5961;
      BAND_L5: return 13'd6473;
      default: return 13'd6217;
    endcase
  endfunction

  // ==========================================================================
  // Constant tables
  // ==========================================================================

  // round(2^24 atan(2^-i) / 2 pi)
  localparam logic [ANGLE_W-1:0] ATAN_TABLE[CORDIC_STEPS] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  // round(256 log2(1 + f / 64)), worked out bit by bit at elaboration by
  // repeated squaring with 30 fraction bits, which rounds every entry as
  // double precision does.
  function automatic logic [7:0] log_entry(input int fraction);
    longint value;
    longint result;
    value  = (longint'(64) + longint'(fraction)) << 24;
    result = 0;
    for (int bit_index = 1; bit_index <= 16; bit_index++) begin
      value = (value * value) >>> 30;
      if (value >= (longint'(1) << 31)) begin
        value  = value >>> 1;
        result = result | (longint'(1) << (16 - bit_index));
      end
    end
    return 8'((result + 128) >>> 8);
  endfunction

  function automatic logic [63:0][7:0] log_table();
    logic [63:0][7:0] table_value;
    for (int fraction = 0; fraction < 64; fraction++) begin
      table_value[fraction] = log_entry(fraction);
    end
    return table_value;
  endfunction

  localparam logic [63:0][7:0] LOG_TABLE = log_table();

endpackage
