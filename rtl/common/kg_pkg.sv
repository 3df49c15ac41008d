// ============================================================================
// kg_pkg.sv : shared widths, fields, states and record formats
// ============================================================================

package kg_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================

  localparam int CHANNELS_MAX       = 128;
  localparam int ENGINES_MAX        = 4;
  localparam int LANES_MAX          = 8;
  localparam int FFT_POINTS_MAX     = 16384;

  localparam int DEFAULT_CHANNELS   = 128;
  localparam int DEFAULT_ENGINES    = 2;
  localparam int DEFAULT_LANES      = 8;
  localparam int DEFAULT_FFT_POINTS = 16384;

  localparam int CHANNEL_W          = 7;
  localparam int ENGINE_W           = 2;

  // ==========================================================================
  // Time base and sample formats
  // ==========================================================================

  localparam int COUNT_W            = 64;  // receiver sample count
  localparam int INDEX_W            = 64;  // sub-band sample index
  localparam int ADC_W              = 4;   // offset-binary ADC code
  localparam int CODE_W             = 4;   // signed sub-band component, -7 to +7
  localparam int DFE_W              = 14;  // front-end output component
  localparam int MIXER_W            = 13;
  localparam int TRIG_W             = 8;   // front-end sine and cosine words
  localparam int NCO_W              = 32;
  localparam int RAW_SPACING_MIN    = 6;   // core cycles between raw samples

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic signed [CODE_W-1:0] q;
    logic signed [CODE_W-1:0] i;
  } cplx4_t;

  typedef struct packed {
    logic signed [DFE_W-1:0] q;
    logic signed [DFE_W-1:0] i;
  } cplx14_t;

  // ==========================================================================
  // Sub-bands
  // ==========================================================================

  localparam int BANDS              = 3;
  localparam int BAND_W             = 2;

  typedef enum logic [BAND_W-1:0] {
    BAND_L1 = 2'd0,
    BAND_G1 = 2'd1,
    BAND_L5 = 2'd2
  } band_e;

  // Decimation from the receiver count, as a shift
  localparam int DECIM_SHIFT_L1     = 2;
  localparam int DECIM_SHIFT_G1     = 3;
  localparam int DECIM_SHIFT_L5     = 1;

  function automatic int decim_shift(input band_e band);
    case (band)
      BAND_L1: decim_shift = DECIM_SHIFT_L1;
      BAND_G1: decim_shift = DECIM_SHIFT_G1;
      default: decim_shift = DECIM_SHIFT_L5;
    endcase
  endfunction

  // ==========================================================================
  // Half-band filter
  // ==========================================================================

  localparam int HB_TAPS            = 11;
  localparam int HB_SHIFT           = 9;
  localparam int HB_COEF_W          = 10;

  typedef logic signed [HB_COEF_W-1:0] hb_coef_t;

  localparam hb_coef_t HB_COEF[HB_TAPS] = '{
    10'sd3,
    10'sd0,
    -10'sd25,
    10'sd0,
    10'sd150,
    10'sd256,
    10'sd150,
    10'sd0,
    -10'sd25,
    10'sd0,
    10'sd3
  };

  // ==========================================================================
  // Rings and blocks
  // ==========================================================================

  localparam int LANES_PER_WORD     = 8;
  localparam int WORD_W             = LANES_PER_WORD * 2 * CODE_W;  // 64
  localparam int RING_SAMPLES       = 8192;
  localparam int RING_WORDS         = RING_SAMPLES / LANES_PER_WORD;  // 1,024
  localparam int RING_WORD_ADDR_W   = 10;
  localparam int BLOCK_SAMPLES      = 1024;
  localparam int BLOCK_WORDS        = BLOCK_SAMPLES / LANES_PER_WORD;  // 128
  localparam int BLOCK_SHIFT        = 10;
  localparam int RING_SLOTS         = 8;
  localparam int INTACT_BLOCKS      = 7;
  localparam int BLOCK_INDEX_W      = INDEX_W - BLOCK_SHIFT;  // 54

  typedef logic [WORD_W-1:0] ring_word_t;
  typedef logic [BLOCK_INDEX_W-1:0] block_index_t;

  // ==========================================================================
  // Code and carrier
  // ==========================================================================

  localparam int LFSR_STAGES_MAX    = 14;
  localparam int CODE_LENGTH_W      = 14;  // primary length up to 16,383 chips
  localparam int SECONDARY_MAX      = 128;
  localparam int SECONDARY_W        = 7;
  localparam int CHIP_FRAC_W        = 32;
  localparam int CARRIER_CYCLES_W   = 32;
  localparam int REPLICA_PHASES     = 64;
  localparam int TAPS               = 6;
  localparam int ACC_W              = 32;
  localparam int EPOCH_W            = 32;
  localparam int TAP_OFFSET_W       = 16;  // signed, 1/256 chip units

  typedef enum logic [2:0] {
    TAP_VE = 3'd0,
    TAP_E  = 3'd1,
    TAP_P  = 3'd2,
    TAP_L  = 3'd3,
    TAP_VL = 3'd4,
    TAP_DP = 3'd5
  } tap_e;

  typedef enum logic [1:0] {
    MOD_BPSK       = 2'd0,
    MOD_BOC11      = 2'd1,
    MOD_CBOC_PILOT = 2'd2,
    MOD_CBOC_DATA  = 2'd3
  } modulation_e;

  typedef enum logic [0:0] {
    CODE_SRC_LFSR   = 1'b0,
    CODE_SRC_MEMORY = 1'b1
  } code_source_e;

  // Minimum epoch length in chips and largest code rate, per sub-band
  localparam int MIN_EPOCH_CHIPS_L1 = 512;
  localparam int MIN_EPOCH_CHIPS_G1 = 256;
  localparam int MIN_EPOCH_CHIPS_L5 = 512;

  // ==========================================================================
  // Channel state and loop modes
  // ==========================================================================

  typedef enum logic [1:0] {
    CHAN_IDLE    = 2'd0,
    CHAN_PENDING = 2'd1,  // started, waiting for its start sample
    CHAN_ACTIVE  = 2'd2,
    CHAN_STOPPED = 2'd3
  } channel_state_e;

  typedef enum logic [1:0] {
    LOOP_OPEN     = 2'd0,  // rates from commands only
    LOOP_TRACKING = 2'd1,
    LOOP_TONG     = 2'd2,
    LOOP_BYPASS   = 2'd3   // external vector tracking
  } loop_mode_e;

  // ==========================================================================
  // Loop engine exchange
  // ==========================================================================

  // Travels with every record from the dump queue into the loop engine
  typedef struct packed {
    loop_mode_e                   mode;            // mode in force at the dump's epoch
    logic                         ring;            // the record goes on to the dump ring
  } dump_side_t;

  // Channel configuration the loop engine keeps, from the channel window
  typedef struct packed {
    logic                         data_enable;
    logic [3:0]                   bandwidth;       // CH_CTRL.BANDWIDTH[3:0]
    logic [15:0]                  very_early;      // CH_TAPS_EARLY[15:0]
    logic [15:0]                  very_late;       // CH_TAPS_LATE[31:16]
    logic [31:0]                  start_code_rate;
    logic [31:0]                  start_carrier_rate;
    logic [31:0]                  aiding;
    logic [31:0]                  tong;
    logic [31:0]                  tong_threshold;
    logic [7:0]                   bump_limit;
  } loop_cfg_t;

  // Loop fields of CH_STATE
  typedef struct packed {
    logic [3:0]                   bandwidth;       // [29:26]
    logic                         cn0_lock;        // [25]
    logic                         phase_lock;      // [24]
    logic [7:0]                   cn0;             // [23:16], dB-Hz
  } loop_status_t;

  // ==========================================================================
  // Channel commands
  // ==========================================================================

  localparam int CMD_WORDS          = 4;
  localparam int CMD_W              = 32 * CMD_WORDS;
  localparam int CMD_QUEUE_DEPTH    = 256;
  localparam int CMD_TAG_W          = 8;

  typedef enum logic [3:0] {
    CMD_START       = 4'd1,
    CMD_STOP        = 4'd2,
    CMD_CODE_RATE   = 4'd3,
    CMD_CARRIER     = 4'd4,
    CMD_SLEW        = 4'd5,
    CMD_TAP_OFFSETS = 4'd6,
    CMD_LOOP_MODE   = 4'd7,
    CMD_BANDWIDTH   = 4'd8
  } command_e;

  typedef enum logic [3:0] {
    STATUS_APPLIED      = 4'd0,
    STATUS_BAD_CHANNEL  = 4'd1,
    STATUS_BAD_FIELD    = 4'd2,
    STATUS_OUT_OF_ORDER = 4'd3,
    STATUS_LATE         = 4'd4,
    STATUS_STOPPED      = 4'd5,  // channel stopped with the command queued
    STATUS_NOT_IDLE     = 4'd6,  // start on a channel that is not idle
    STATUS_QUEUE_FULL   = 4'd7   // refused push, never in a record
  } command_status_e;

  // Four 32-bit words, written to CMD_WORD0..CMD_WORD3, pushed by the write to CMD_WORD3
  typedef struct packed {
    logic [31:0]          payload_high;  // word 3
    logic [31:0]          payload_low;   // word 2
    logic [EPOCH_W-1:0]   epoch;         // word 1
    logic [CMD_TAG_W-1:0] tag;           // word 0 [31:24]
    logic [8:0]           reserved;      // word 0 [23:15]
    logic [CHANNEL_W-1:0] channel;       // word 0 [14:8]
    logic [3:0]           argument;      // word 0 [7:4]
    command_e             opcode;        // word 0 [3:0]
  } command_t;

  // ==========================================================================
  // Stop reasons
  // ==========================================================================

  typedef enum logic [2:0] {
    STOP_NONE     = 3'd0,
    STOP_COMMAND  = 3'd1,
    STOP_OVERRUN  = 3'd2,
    STOP_TIMEBASE = 3'd3,
    STOP_CONFIG   = 3'd5
  } stop_reason_e;

  // ==========================================================================
  // Ring records
  // ==========================================================================

  localparam int BEAT_W             = 128;
  localparam int BEAT_BYTES         = 16;

  typedef enum logic [3:0] {
    REC_DUMP         = 4'h1,
    REC_COMMAND      = 4'h2,
    REC_CHANNEL_STOP = 4'h3,
    REC_TIC_LATCH    = 4'h4,
    REC_TIC_DONE     = 4'h5,
    REC_EVENT        = 4'h6,
    REC_PPS          = 4'h7,
    REC_ACQ_BIN      = 4'h8,
    REC_ACQ_SUMMARY  = 4'h9,
    REC_SNAPSHOT     = 4'hA,
    REC_TIMEBASE     = 4'hB,
    REC_ACQ_JOB      = 4'hC
  } record_e;

  typedef enum logic [1:0] {
    RING_DUMP     = 2'd0,
    RING_MEASURE  = 2'd1,
    RING_ACQ      = 2'd2,
    RING_SNAPSHOT = 2'd3
  } ring_e;

  localparam int RINGS              = 4;

  // Dump flag bits, record bits [23:16]
  localparam int FLAG_FIRST         = 0;   // first epoch after start
  localparam int FLAG_SLEW          = 1;   // epoch started with a slew
  localparam int FLAG_RATE          = 2;   // epoch started with a rate change
  localparam int FLAG_PHASE_LOCK    = 5;   // loop phase lock
  localparam int FLAG_FINAL         = 6;   // last dump before a stop
  localparam int FLAG_RING_OFF      = 7;   // DUMP_ENABLE clear, engine to scheduler only

  // ==========================================================================
  // Sample path configuration and status
  // ==========================================================================

  localparam int GAIN_W             = 8;
  localparam int HIST_BINS          = 16;
  localparam int HIST_COUNT_W       = 25;
  localparam int ADC_PATHS          = 2;   // L1 pair and L5
  localparam int CONVERTERS         = 3;   // L1 I, L1 Q, L5

  typedef enum logic [1:0] {
    CONV_L1_I = 2'd0,
    CONV_L1_Q = 2'd1,
    CONV_L5   = 2'd2
  } converter_e;

  typedef struct packed {
    logic                         sample_enable;
    logic [23:0]                  stop_timeout;      // core cycles
    logic [4:0]                   histogram_log2;    // window 2^10 .. 2^24 samples
    logic [ADC_PATHS-1:0]         agc_loop;          // 1: loop, 0: manual word
    logic [ADC_PATHS-1:0][GAIN_W-1:0] agc_manual;
    logic [15:0]                  agc_low;           // outer fraction, units of 2^-16
    logic [15:0]                  agc_high;
    logic [3:0]                   agc_step;
  } ingest_cfg_t;

  typedef struct packed {
    logic                         open;
    logic                         clock_lost;
    logic [15:0]                  restarts;
    logic [COUNT_W-1:0]           first_count;       // count of the first sample after restart
    logic [COUNT_W-1:0]           latest_count;
    logic [ADC_PATHS-1:0][GAIN_W-1:0] agc_gain;
    logic [15:0]                  histogram_sequence;
    logic [CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] histogram;
  } ingest_status_t;

  typedef struct packed {
    logic                         restart;           // timebase restarted
    logic                         clock_lost;        // clock-stop watchdog fired
    logic                         histogram_done;
  } ingest_event_t;

  typedef struct packed {
    logic [BANDS-1:0][NCO_W-1:0]  nco_frequency;
  } dfe_cfg_t;

  localparam int BLANK_THRESHOLD_W  = 15;
  localparam int BLANK_HOLD_W       = 10;
  localparam int SCALE_W            = 12;
  localparam int SCALE_SHIFT        = 13;
  localparam int QUANT_COUNT_W      = 11;
  localparam int NOTCHES            = 2;
  localparam int WINDOW_SAMPLES     = 1024;

  typedef struct packed {
    logic                         blank_enable;
    logic [BLANK_THRESHOLD_W-1:0] blank_threshold;
    logic [BLANK_HOLD_W-1:0]      blank_hold;
    logic [NOTCHES-1:0]           notch_enable;
    logic [3:0]                   notch_mu_shift;
    logic                         scale_adaptive;
    logic [SCALE_W-1:0]           scale;
    logic [QUANT_COUNT_W-1:0]     scale_low;
    logic [QUANT_COUNT_W-1:0]     scale_high;
  } mitig_band_cfg_t;

  typedef struct packed {
    logic [31:0]                  power_in;          // window sum / 1,024
    logic [31:0]                  power_out;         // window sum
    logic [QUANT_COUNT_W-1:0]     blank_count;
    logic [SCALE_W-1:0]           scale;
    logic [15:0]                  window_sequence;
    logic [NOTCHES-1:0][15:0]     notch_frequency;
  } mitig_band_status_t;

  typedef mitig_band_cfg_t    [BANDS-1:0] mitig_cfg_t;
  typedef mitig_band_status_t [BANDS-1:0] mitig_status_t;

  // ==========================================================================
  // Code memory
  // ==========================================================================

  localparam int CODEMEM_WORDS      = 4096;
  localparam int CODEMEM_ADDR_W     = 12;
  localparam int CODEMEM_W          = 128;
  localparam int CODEMEM_BIT_ADDR_W = 19;

  // ==========================================================================
  // DMA and rings in memory
  // ==========================================================================

  localparam int AXI_ADDR_W         = 40;
  localparam int AXI_ID_W           = 4;
  localparam int AXIL_ADDR_W        = 16;
  localparam int RING_PTR_W         = 24;
  localparam int RECORD_BEATS       = 4;
  localparam int SNAPSHOT_BEATS     = 16;
  localparam int BURST_MAX          = 16;
  localparam int OUTSTANDING_MAX    = 8;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]        base;
    logic [4:0]                   size_log2;
    logic                         enable;
    logic [RING_PTR_W-1:0]        read_pointer;
    logic [15:0]                  irq_count;
    logic [23:0]                  irq_timeout;
  } ring_cfg_t;

  typedef struct packed {
    logic [RING_PTR_W-1:0]        write_pointer;
    logic                         full;
    logic [1:0]                   error_response;
    logic [31:0]                  discarded;
  } ring_status_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]        address;
    logic [13:0]                  words;
    logic [12:0]                  target_word;
    logic                         to_snapshot;
  } load_cfg_t;

  // ==========================================================================
  // Scheduler and engines
  // ==========================================================================

  localparam int OCCUPANCY_W        = 48;

  typedef struct packed {
    logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] busy;
    logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] total;
    logic [31:0]                  overrun_count;
    logic [7:0]                   active_channels;
    logic [8:0]                   command_level;
    logic [31:0]                  command_refused;
  } sched_status_t;

  // ==========================================================================
  // Acquisition transform
  // ==========================================================================

  localparam int ACQ_DATA_W         = 16;  // transform component, two's complement
  localparam int ACQ_DATA_MAX       = 32767;  // saturation limit, symmetric
  localparam int ACQ_EXP_W          = 8;   // frame exponent, unsigned
  localparam int ACQ_SIZE_W         = 4;   // log2 N
  localparam int ACQ_LOG2_MIN       = 10;
  localparam int ACQ_LOG2_MAX       = 14;  // log2 FFT_POINTS_MAX
  localparam int ACQ_FRAME_TAG_W    = 8;   // carried unchanged through a transform
  localparam int ACQ_TWIDDLE_W      = 16;
  localparam int ACQ_TWIDDLE_FRAC   = 14;  // 1.0 is 16,384
  localparam int ACQ_TWIDDLE_POINTS = FFT_POINTS_MAX;
  localparam int ACQ_SHIFT_W        = 2;
  localparam int ACQ_SHIFT_MAX      = 2;   // per scaling stage
  localparam int ACQ_SHIFT_TRAIN    = 2;   // every scaling stage of a training frame
  localparam int ACQ_LEVEL_BITS     = 13;  // magnitude bits wanted after a shift
  localparam int ACQ_LEVEL_W        = 4;   // bit length of a peak, 0 to 15
  localparam int ACQ_REPLICA_SCALE  = 12;  // build replica enters as value x 2^12

  typedef struct packed {
    logic signed [ACQ_DATA_W-1:0] q;
    logic signed [ACQ_DATA_W-1:0] i;
  } acq_cplx_t;

  // Element 0 is stream position 2t and element 1 position 2t + 1
  typedef acq_cplx_t [1:0] acq_pair_t;

  // ==========================================================================
  // Acquisition and time registers
  // ==========================================================================

  localparam int DOPPLER_BINS_MAX   = 64;
  localparam int BANDWIDTH_ENTRIES  = 16;
  localparam int BANDWIDTH_WORDS    = 8;

  typedef enum logic [2:0] {
    ACQ_JOB_CAPTURE       = 3'd0,
    ACQ_JOB_SEARCH        = 3'd1,
    ACQ_JOB_SPECTRUM      = 3'd2,
    ACQ_JOB_SNAPSHOT_OUT  = 3'd3,
    ACQ_JOB_SNAPSHOT_IN   = 3'd4
  } acq_job_e;

  typedef struct packed {
    logic                         bin_records;
    acq_job_e                     job;
    logic [1:0]                   source;
    logic                         raw_l5;
    logic [3:0]                   size_log2;
    logic [3:0]                   blocks;
    logic [5:0]                   doppler_bins;
    logic [31:0]                  mixer;
    logic [31:0]                  decimation;
    logic [16:0]                  length;
    logic [3:0]                   cache_slot;
    logic [13:0]                  window;
    logic [AXI_ADDR_W-1:0]        address;
    logic [7:0][31:0]             code;
  } acq_cfg_t;

  // ==========================================================================
  // Acquisition control
  // ==========================================================================

  localparam int ACQ_DECIM_STEP_W   = 24;  // ACQ_DECIM below 2^24
  localparam int ACQ_LEVEL_IN_W     = 5;   // capture input level, -15 to +15
  localparam int ACQ_SUM_W          = 21;  // up to 256 mixed samples of 13 bits
  localparam int ACQ_LENGTH_W       = 17;
  localparam int ACQ_JOB_NUMBER_W   = 8;

  typedef enum logic [7:0] {
    ACQ_STATUS_DONE         = 8'd0,
    ACQ_STATUS_TIMEBASE     = 8'd1,
    ACQ_STATUS_ABORTED      = 8'd2,
    ACQ_STATUS_SATURATED    = 8'd3,
    ACQ_STATUS_SLOT_REFUSED = 8'd4,
    ACQ_STATUS_OVERRUN      = 8'd5,
    ACQ_STATUS_BAD_SETTING  = 8'd6,
    ACQ_STATUS_LOAD_ERROR   = 8'd7
  } acq_status_e;

  // Registers ACQ_STATUS, ACQ_CYCLES and ACQ_FIRST
  typedef struct packed {
    logic                         busy;
    logic [ACQ_JOB_NUMBER_W-1:0]  job_number;
    acq_status_e                  result;
    logic [31:0]                  cycles;
    logic [COUNT_W-1:0]           first_count;
  } acq_status_t;

  localparam int TIC_SLOTS          = 2;   // TICs pending at once

  typedef struct packed {
    logic                         tic_periodic;
    logic [31:0]                  tic_period;
    logic [COUNT_W-1:0]           tic_next;
    logic                         event_enable;
    logic                         pps_enable;
    logic [31:0]                  pps_period;
    logic [31:0]                  pps_fraction;
    logic [31:0]                  pps_width;
    logic [COUNT_W-1:0]           pps_start;
  } time_cfg_t;

  typedef struct packed {
    logic                         refused_clear;  // TIC_STATUS.REFUSED written with 1
    logic                         tic_arm;     // TIC_NEXT_HI written
    logic                         tic_now;
    logic                         pps_arm;     // PPS_START_HI written
    logic                         pps_step;    // PPS_STEP written
    logic [31:0]                  pps_step_value;
  } time_command_t;

  typedef struct packed {
    logic [15:0]                  pps_dropped;
    logic [15:0]                  events_dropped;
    logic                         tic_armed;
    logic [1:0]                   tic_pending;
    logic [7:0]                   tic_number;
    logic                         tic_refused;
  } time_status_t;

  // Interrupt sources, bit positions of INT_STATUS
  localparam int INT_RING0          = 0;
  localparam int INT_ACQ_DONE       = 4;
  localparam int INT_TIC_DONE       = 5;
  localparam int INT_EVENT          = 6;
  localparam int INT_PPS            = 7;
  localparam int INT_HISTOGRAM      = 8;
  localparam int INT_RING_ERROR     = 9;
  localparam int INT_OVERRUN        = 10;
  localparam int INT_CLOCK_LOST     = 11;
  localparam int INT_TIMEBASE       = 12;
  localparam int INT_CMD_REFUSED    = 13;
  localparam int INT_LOAD_ERROR     = 14;
  localparam int INT_SOURCES        = 15;

  // ==========================================================================
  // Channel context
  // ==========================================================================

  localparam int PERIOD_W           = 9;   // m counts to 2M - 1 in a lengthened epoch
  localparam int SAMPLE_COUNT_W     = 24;
  localparam int TAP_OFFSET_MAX     = 2048;
  localparam int TAP_OFFSETS        = 4;   // VE, E, L, VL

  typedef struct packed {
    logic [13:0]                  feedback;
    logic [13:0]                  output_mask;
    logic [13:0]                  init;
  } lfsr_cfg_t;

  typedef struct packed {
    logic                         memory;          // code source
    lfsr_cfg_t                    lfsr1;
    lfsr_cfg_t                    lfsr2;
    logic [CODEMEM_BIT_ADDR_W-1:0] base;
    logic [7:0]                   secondary_length;
    logic [CODEMEM_ADDR_W-1:0]    secondary_word;
  } component_cfg_t;

  typedef struct packed {
    logic [BAND_W-1:0]            band;
    logic                         data_enable;
    modulation_e                  modulation;
    loop_mode_e                   loop_mode;
    logic                         dump_enable;
    logic [7:0]                   bandwidth;
    logic [CODE_LENGTH_W-1:0]     length;
    logic [7:0]                   periods;
    component_cfg_t               pilot;
    component_cfg_t               data;
    logic [31:0]                  aiding;
    logic [31:0]                  tong;
    logic [31:0]                  tong_threshold;
    logic [7:0]                   bump_limit;
  } chan_cfg_t;

  typedef struct packed {
    logic [13:0]                  lfsr1;
    logic [13:0]                  lfsr2;
    logic [SECONDARY_W-1:0]       secondary;
  } component_state_t;

  typedef struct packed {
    logic [INDEX_W-1:0]           next_sample;     // next uncorrelated sample
    logic                         started;         // start sample reached
    logic [EPOCH_W-1:0]           epoch;
    logic [PERIOD_W-1:0]          period;
    logic                         lengthened;
    logic [CODE_LENGTH_W-1:0]     chip;
    logic [CHIP_FRAC_W-1:0]       fraction;
    component_state_t             pilot;
    component_state_t             data;
    logic [31:0]                  carrier_phase;
    logic [CARRIER_CYCLES_W-1:0]  carrier_cycles;
    logic [31:0]                  code_rate;
    logic [31:0]                  carrier_rate;
    logic [TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] tap_offsets;  // VE, E, L, VL
    logic [TAPS-1:0][1:0][ACC_W-1:0] accumulators;       // [tap][Q, I]
    logic [SAMPLE_COUNT_W-1:0]    sample_count;
    logic [7:0]                   flags;
  } chan_state_t;

  // Staged update, applied at the first sample of epoch `epoch`
  typedef struct packed {
    logic                         valid;
    logic [EPOCH_W-1:0]           epoch;
    logic                         code_rate_valid;
    logic [31:0]                  code_rate;
    logic                         carrier_rate_valid;
    logic [31:0]                  carrier_rate;
    logic                         taps_valid;
    logic [TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] tap_offsets;
    logic                         slew_valid;
    logic [31:0]                  slew_value;      // S, from the command
    logic [7:0]                   slew_fraction;   // s_f
    logic [CODE_LENGTH_W-1:0]     slew_chip;       // r
    logic [PERIOD_W-1:0]          slew_period;     // (s mod ML) div L
    logic                         slew_lengthened;
    component_state_t             slew_pilot;      // LFSR states at r, secondary moved by q
    component_state_t             slew_data;
    logic                         stop;
    logic                         loop_mode_valid;
    loop_mode_e                   loop_mode;
    logic                         bandwidth_valid;
    logic [7:0]                   bandwidth;
    logic                         loop_valid;      // loop engine supplied a field
  } chan_update_t;

  // Replica window reaches this many chips behind the prompt chip. Context
  // LFSR states, and positioned states of a slew or start, are those of chip
  // (j - REPLICA_BACK_CHIPS) mod L, so the window can be refilled forward.
  localparam int REPLICA_BACK_CHIPS = 16;

  // ==========================================================================
  // Scheduler and command queue exchange
  // ==========================================================================

  typedef enum logic [1:0] {
    STAGE_NEXT    = 2'd0,  // stage the commands of epoch req_epoch
    STAGE_APPLIED = 2'd1,  // staged commands applied at req_epoch, stage the next
    STAGE_FINAL   = 2'd2,  // staged commands applied at req_epoch, channel stopping
    STAGE_RETIRE  = 2'd3   // channel stopped, retire everything queued
  } stage_request_e;

  // ==========================================================================
  // Record layouts
  // ==========================================================================

  localparam int RECORD_BITS        = RECORD_BEATS * BEAT_W;  // 512

  // Bits [23:16] of the header are kind-specific and sit in each record.
  typedef struct packed {
    logic [2:0]                   reserved0;         // [15:13]
    logic [CHANNEL_W-1:0]         channel;           // [12:6]
    logic [BAND_W-1:0]            band;              // [5:4]
    record_e                      kind;              // [3:0]
  } record_header_t;

  typedef struct packed {
    logic                         reserved1;         // [7]
    logic                         final_dump;        // [6]
    logic                         phase_lock;        // [5]
    logic                         loop;              // [4]
    logic                         reserved0;         // [3]
    logic                         rate;              // [2]
    logic                         slew;              // [1]
    logic                         first;             // [0]
  } dump_flags_t;

  // Kind 1
  typedef struct packed {
    logic [TAPS-1:0][1:0][ACC_W-1:0] sums;           // [511:128], [tap][Q, I]
    logic [39:0]                  last_sample;       // [127:88]
    logic [SAMPLE_COUNT_W-1:0]    sample_count;      // [87:64]
    logic [EPOCH_W-1:0]           epoch;             // [63:32]
    logic [7:0]                   reserved0;         // [31:24]
    dump_flags_t                  flags;             // [23:16]
    record_header_t               header;            // [15:0]
  } dump_record_t;

  // Kind 2
  typedef struct packed {
    logic [351:0]                 reserved2;         // [511:160]
    logic [31:0]                  payload_high;      // [159:128]
    logic [31:0]                  payload_low;       // [127:96]
    logic [EPOCH_W-1:0]           epoch;             // [95:64]
    logic [23:0]                  reserved1;         // [63:40]
    logic [CMD_TAG_W-1:0]         tag;               // [39:32]
    logic [3:0]                   reserved0;         // [31:28]
    command_e                     opcode;            // [27:24]
    logic [7:0]                   status;            // [23:16]
    record_header_t               header;            // [15:0]
  } command_record_t;

  // Kind 3
  typedef struct packed {
    logic [351:0]                 reserved1;         // [511:160]
    logic [INDEX_W-1:0]           next_sample;       // [159:96]
    logic [EPOCH_W-1:0]           epoch;             // [95:64]
    logic [39:0]                  reserved0;         // [63:24]
    logic [7:0]                   reason;            // [23:16]
    record_header_t               header;            // [15:0]
  } channel_stop_record_t;

  // Kind 4
  typedef struct packed {
    logic [191:0]                 reserved3;         // [511:320]
    logic [31:0]                  carrier_rate;      // [319:288]
    logic [31:0]                  code_rate;         // [287:256]
    logic [CARRIER_CYCLES_W-1:0]  carrier_cycles;    // [255:224]
    logic [31:0]                  carrier_phase;     // [223:192]
    logic [CHIP_FRAC_W-1:0]       fraction;          // [191:160]
    logic                         reserved2;         // [159]
    logic [SECONDARY_W-1:0]       secondary;         // [158:152]
    logic [CODE_LENGTH_W-1:0]     chip;              // [151:138]
    logic                         reserved1;         // [137]
    logic [PERIOD_W-1:0]          period;            // [136:128]
    logic [EPOCH_W-1:0]           epoch;             // [127:96]
    logic [COUNT_W-1:0]           tic_count;         // [95:32]
    logic [6:0]                   reserved0;         // [31:25]
    logic                         not_latched;       // [24]
    logic [7:0]                   tic_number;        // [23:16]
    record_header_t               header;            // [15:0]
  } tic_latch_record_t;

  // Kind 5
  typedef struct packed {
    logic [399:0]                 reserved2;         // [511:112]
    logic [7:0]                   latch_records;     // [111:104]
    logic [5:0]                   reserved1;         // [103:98]
    logic                         aborted;           // [97]
    logic                         channel_stopped;   // [96]
    logic [COUNT_W-1:0]           tic_count;         // [95:32]
    logic [7:0]                   reserved0;         // [31:24]
    logic [7:0]                   tic_number;        // [23:16]
    record_header_t               header;            // [15:0]
  } tic_done_record_t;

  // Kind 6
  typedef struct packed {
    logic [415:0]                 reserved1;         // [511:96]
    logic [COUNT_W-1:0]           edge_count;        // [95:32]
    logic [7:0]                   reserved0;         // [31:24]
    logic [7:0]                   event_number;      // [23:16]
    record_header_t               header;            // [15:0]
  } event_record_t;

  // Kind 7
  typedef struct packed {
    logic [383:0]                 reserved1;         // [511:128]
    logic [31:0]                  quantization;      // [127:96]
    logic [COUNT_W-1:0]           edge_count;        // [95:32]
    logic [7:0]                   reserved0;         // [31:24]
    logic [7:0]                   pps_number;        // [23:16]
    record_header_t               header;            // [15:0]
  } pps_record_t;

  // Kind 11
  typedef struct packed {
    logic [415:0]                 reserved1;         // [511:96]
    logic [COUNT_W-1:0]           restart_count;     // [95:32], C0
    logic [7:0]                   reserved0;         // [31:24]
    logic [7:0]                   restarts;          // [23:16]
    record_header_t               header;            // [15:0]
  } timebase_record_t;

  // Kinds 8 and 9
  typedef struct packed {
    logic [279:0]                 reserved1;         // [511:232]
    logic [COUNT_W-1:0]           first_count;       // [231:168]
    logic [7:0]                   exponent;          // [167:160]
    logic [31:0]                  noise_floor;       // [159:128]
    logic [31:0]                  second_peak;       // [127:96]
    logic [31:0]                  peak;              // [95:64]
    logic [15:0]                  code_phase;        // [63:48]
    logic [7:0]                   reserved0;         // [47:40]
    logic [7:0]                   doppler_index;     // [39:32]
    logic [7:0]                   job_number;        // [31:24]
    logic [7:0]                   status;            // [23:16]
    record_header_t               header;            // [15:0]
  } acq_record_t;

  typedef acq_record_t acq_bin_record_t;
  typedef acq_record_t acq_summary_record_t;

  // Kind 12
  typedef struct packed {
    logic [279:0]                 reserved2;         // [511:232]
    logic [COUNT_W-1:0]           first_count;       // [231:168]
    logic [86:0]                  reserved1;         // [167:81]
    logic [ACQ_LENGTH_W-1:0]      samples;           // [80:64]
    logic [28:0]                  reserved0;         // [63:35]
    acq_job_e                     job;               // [34:32]
    logic [7:0]                   job_number;        // [31:24]
    logic [7:0]                   status;            // [23:16]
    record_header_t               header;            // [15:0]
  } acq_job_record_t;

  // Every layout must be exactly one record wide, or the union does not
  // elaborate.
  typedef union packed {
    logic [RECORD_BITS-1:0]       bits;
    dump_record_t                 dump;
    command_record_t              command;
    channel_stop_record_t         channel_stop;
    tic_latch_record_t            tic_latch;
    tic_done_record_t             tic_done;
    event_record_t                event_tag;
    pps_record_t                  pps;
    timebase_record_t             timebase;
    acq_record_t                  acq;
    acq_job_record_t              acq_job;
  } ring_record_t;

endpackage
