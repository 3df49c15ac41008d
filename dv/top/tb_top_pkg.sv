// ============================================================================
// tb_top_pkg.sv : register map and constants of the top testbench
// ============================================================================

package tb_top_pkg;

  // ==========================================================================
  // Clocks and bus
  // ==========================================================================

  localparam int CORE_PERIOD_PS = 1739;
  localparam int ADC_PERIOD_PS = 12219;

  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXI_BEAT_BYTES = 16;
  localparam int AXI_READS_MAX = 8;
  localparam int AXI_WRITES_MAX = 8;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // Global and sample path registers
  // ==========================================================================

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_SCRATCH = 16'h0008;
  localparam logic [15:0] REG_SAMPLE_CTRL = 16'h0100;
  localparam logic [15:0] REG_SAMPLE_TIMEOUT = 16'h0104;
  localparam logic [15:0] REG_SAMPLE_STATUS = 16'h0108;
  localparam logic [15:0] REG_RESTART_COUNT_LO = 16'h010C;
  localparam logic [15:0] REG_RESTART_COUNT_HI = 16'h0110;
  localparam logic [15:0] REG_LATEST_COUNT_LO = 16'h0114;
  localparam logic [15:0] REG_LATEST_COUNT_HI = 16'h0118;
  localparam logic [15:0] REG_HIST_CTRL = 16'h0120;
  localparam logic [15:0] REG_HIST_SEQUENCE = 16'h0124;
  localparam logic [15:0] REG_AGC_CTRL = 16'h0128;
  localparam logic [15:0] REG_AGC_THRESHOLD = 16'h012C;
  localparam logic [15:0] REG_AGC_GAIN = 16'h0130;
  localparam logic [15:0] REG_HIST_L1_I = 16'h0140;
  localparam logic [15:0] REG_HIST_L1_Q = 16'h0180;
  localparam logic [15:0] REG_HIST_L5 = 16'h01C0;

  localparam logic [31:0] ID_VALUE = 32'h4B47_0100;

  localparam int SAMPLE_STATUS_OPEN = 0;
  localparam int SAMPLE_STATUS_CLOCK_LOST = 1;

  // ==========================================================================
  // Front end and mitigation registers
  // ==========================================================================

  localparam logic [15:0] REG_FE_NCO_L1 = 16'h0200;
  localparam logic [15:0] REG_FE_NCO_G1 = 16'h0204;
  localparam logic [15:0] REG_FE_NCO_L5 = 16'h0208;

  localparam logic [15:0] REG_MIT_BASE = 16'h0240;
  localparam logic [15:0] MIT_STRIDE = 16'h0040;
  localparam logic [15:0] MIT_BLANK = 16'h00;
  localparam logic [15:0] MIT_NOTCH = 16'h04;
  localparam logic [15:0] MIT_SCALE = 16'h08;
  localparam logic [15:0] MIT_SCALE_LIMITS = 16'h0C;
  localparam logic [15:0] MIT_POWER_IN = 16'h10;
  localparam logic [15:0] MIT_POWER_OUT = 16'h14;
  localparam logic [15:0] MIT_WINDOW = 16'h18;
  localparam logic [15:0] MIT_SEQUENCE = 16'h1C;
  localparam logic [15:0] MIT_NOTCH_FREQ = 16'h20;

  function automatic logic [15:0] mit_reg(input int band, input logic [15:0] offset);
    return REG_MIT_BASE + MIT_STRIDE * 16'(band) + offset;
  endfunction

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  localparam logic [15:0] REG_INT_STATUS = 16'h0B00;
  localparam logic [15:0] REG_INT_MASK = 16'h0B04;

  localparam int INT_RING0 = 0;
  localparam int INT_ACQ_DONE = 4;
  localparam int INT_TIC_DONE = 5;
  localparam int INT_EVENT = 6;
  localparam int INT_PPS = 7;
  localparam int INT_HISTOGRAM = 8;
  localparam int INT_RING_ERROR = 9;
  localparam int INT_OVERRUN = 10;
  localparam int INT_CLOCK_LOST = 11;
  localparam int INT_TIMEBASE = 12;
  localparam int INT_CMD_REFUSED = 13;
  localparam int INT_LOAD_ERROR = 14;
  localparam int INT_SOURCES = 15;

  localparam logic [INT_SOURCES-1:0] INT_GROUP_RING = 15'h000F;
  localparam logic [INT_SOURCES-1:0] INT_GROUP_ACQ = 15'h0010;
  localparam logic [INT_SOURCES-1:0] INT_GROUP_TIME = 15'h01E0;
  localparam logic [INT_SOURCES-1:0] INT_GROUP_ERROR = 15'h7E00;

  // ==========================================================================
  // Scheduler, commands, window, bandwidth table
  // ==========================================================================

  localparam logic [15:0] REG_RING_NEWEST = 16'h0300;
  localparam logic [15:0] REG_OVERRUN_COUNT = 16'h0310;
  localparam logic [15:0] REG_ACTIVE_CHANNELS = 16'h0314;
  localparam logic [15:0] REG_ENG_BASE = 16'h0320;
  localparam logic [15:0] ENG_STRIDE = 16'h0010;
  localparam logic [15:0] REG_ENG_CLEAR = 16'h0360;
  localparam logic [15:0] ENG_BUSY_LO = 16'h0;
  localparam logic [15:0] ENG_BUSY_HI = 16'h4;
  localparam logic [15:0] ENG_TOTAL_LO = 16'h8;
  localparam logic [15:0] ENG_TOTAL_HI = 16'hC;

  localparam logic [15:0] REG_CMD_WORD0 = 16'h0400;
  localparam logic [15:0] REG_CMD_WORD3 = 16'h040C;
  localparam logic [15:0] REG_CMD_LEVEL = 16'h0410;
  localparam logic [15:0] REG_CMD_REFUSED = 16'h0414;

  localparam logic [15:0] REG_CH_SELECT = 16'h0500;
  localparam logic [15:0] REG_CH_WORD = 16'h0504;
  localparam logic [15:0] REG_CH_DATA = 16'h0508;

  localparam logic [15:0] REG_BW_SELECT = 16'h0600;
  localparam logic [15:0] REG_BW_DATA = 16'h0604;

  localparam int BW_ENTRIES = 16;
  localparam int BW_WORDS = 8;

  localparam logic [3:0] OPCODE_START = 4'd1;
  localparam logic [3:0] OPCODE_STOP = 4'd2;
  localparam logic [3:0] OPCODE_CODE_RATE = 4'd3;
  localparam logic [3:0] OPCODE_CARRIER_RATE = 4'd4;
  localparam logic [3:0] OPCODE_SLEW = 4'd5;
  localparam logic [3:0] OPCODE_TAP_OFFSETS = 4'd6;
  localparam logic [3:0] OPCODE_LOOP_MODE = 4'd7;
  localparam logic [3:0] OPCODE_BANDWIDTH = 4'd8;

  // ==========================================================================
  // Channels
  // ==========================================================================

  localparam int CH_CONFIG_WORDS = 26;
  localparam int CH_CTRL = 0;
  localparam int CH_CODE = 1;
  localparam int CH_SECONDARY = 2;
  localparam int CH_SECONDARY_DATA = 3;
  localparam int CH_PILOT_LFSR1 = 4;
  localparam int CH_PILOT_INIT1 = 5;
  localparam int CH_PILOT_LFSR2 = 6;
  localparam int CH_PILOT_INIT2 = 7;
  localparam int CH_DATA_LFSR1 = 8;
  localparam int CH_DATA_INIT1 = 9;
  localparam int CH_DATA_LFSR2 = 10;
  localparam int CH_DATA_INIT2 = 11;
  localparam int CH_PILOT_BASE = 12;
  localparam int CH_DATA_BASE = 13;
  localparam int CH_TAPS_EARLY = 14;
  localparam int CH_TAPS_LATE = 15;
  localparam int CH_START_FRACTION = 16;
  localparam int CH_START_CHIP = 17;
  localparam int CH_START_CARRIER = 18;
  localparam int CH_START_CYCLES = 19;
  localparam int CH_START_CODE_RATE = 20;
  localparam int CH_START_CARRIER_RATE = 21;
  localparam int CH_STATE = 32;

  localparam int MOD_BPSK = 0;
  localparam int MOD_BOC11 = 1;
  localparam int MOD_CBOC = 2;

  localparam int BAND_DECIMATION[3] = '{4, 8, 2};
  localparam int BAND_GROUP_DELAY[3] = '{15, 35, 5};
  localparam int BAND_MIN_CHIPS[3] = '{512, 256, 512};
  localparam logic [31:0] BAND_MAX_CODE_RATE[3] = '{32'h8000_0000, 32'h4000_0000, 32'h8000_0000};
  localparam int BLOCK_SAMPLES = 1024;
  localparam int SECONDARY_MAX = 128;

  // ==========================================================================
  // Records
  // ==========================================================================

  localparam int RING_DUMP = 0;
  localparam int RECORD_BYTES = 64;
  localparam int RECORD_WORDS = 16;

  localparam int KIND_DUMP = 1;
  localparam int KIND_STATUS = 2;
  localparam int KIND_STOP = 3;

  localparam int STATUS_APPLIED = 0;
  localparam int STATUS_BAD_CHANNEL = 1;
  localparam int STATUS_BAD_FIELD = 2;
  localparam int STATUS_OUT_OF_ORDER = 3;
  localparam int STATUS_LATE = 4;
  localparam int STATUS_STOPPED = 5;
  localparam int STATUS_NOT_IDLE = 6;

  localparam int STOP_COMMAND = 1;
  localparam int STOP_OVERRUN = 2;
  localparam int STOP_TIMEBASE = 3;
  localparam int STOP_CONFIG = 5;

  localparam int FLAG_FIRST = 0;
  localparam int FLAG_SLEW = 1;
  localparam int FLAG_RATE = 2;
  localparam int FLAG_FINAL = 6;

  localparam int COMMAND_QUEUE_DEPTH = 256;

  // ==========================================================================
  // Acquisition and time
  // ==========================================================================

  localparam logic [15:0] REG_ACQ_CTRL = 16'h0700;
  localparam logic [15:0] REG_ACQ_STATUS = 16'h0704;
  localparam logic [15:0] REG_DOPPLER_INDEX = 16'h0740;
  localparam logic [15:0] REG_DOPPLER_DATA = 16'h0744;

  localparam int DOPPLER_ENTRIES = 64;

  localparam logic [15:0] REG_TIC_CTRL = 16'h0800;
  localparam logic [15:0] REG_TIC_STATUS = 16'h0810;

  // ==========================================================================
  // DMA
  // ==========================================================================

  localparam int RINGS = 4;
  localparam logic [15:0] REG_RING_BASE = 16'h0900;
  localparam logic [15:0] RING_STRIDE = 16'h0040;
  localparam logic [15:0] RING_BASE_LO = 16'h00;
  localparam logic [15:0] RING_BASE_HI = 16'h04;
  localparam logic [15:0] RING_SIZE = 16'h08;
  localparam logic [15:0] RING_CTRL = 16'h0C;
  localparam logic [15:0] RING_WRITE = 16'h10;
  localparam logic [15:0] RING_READ = 16'h14;
  localparam logic [15:0] RING_STATUS = 16'h18;
  localparam logic [15:0] RING_DISCARDED = 16'h1C;
  localparam logic [15:0] RING_IRQ_COUNT = 16'h20;
  localparam logic [15:0] RING_IRQ_TIMEOUT = 16'h24;

  function automatic logic [15:0] ring_reg(input int ring, input logic [15:0] offset);
    return REG_RING_BASE + RING_STRIDE * 16'(ring) + offset;
  endfunction

  localparam logic [15:0] REG_LOAD_ADDR_LO = 16'h0A00;
  localparam logic [15:0] REG_LOAD_ADDR_HI = 16'h0A04;
  localparam logic [15:0] REG_LOAD_WORDS = 16'h0A08;
  localparam logic [15:0] REG_LOAD_TARGET = 16'h0A0C;
  localparam logic [15:0] REG_LOAD_CTRL = 16'h0A10;
  localparam logic [15:0] REG_LOAD_STATUS = 16'h0A14;

  localparam int LOAD_STATUS_BUSY = 0;
  localparam int LOAD_STATUS_ERROR = 1;
  localparam int CODE_MEMORY_WORDS = 4096;
  localparam logic [AXI_ID_W-1:0] READ_ID_CODE_LOAD = 4'd0;
  localparam logic [AXI_ID_W-1:0] READ_ID_SNAPSHOT_LOAD = 4'd1;

  // ==========================================================================
  // Sample path
  // ==========================================================================

  localparam int BANDS = 3;
  localparam int CONVERTERS = 3;
  localparam int HIST_BINS = 16;
  localparam int HIST_LOG2_MIN = 10;
  localparam int WINDOW_SAMPLES = 1024;
  localparam int AGC_SETTLE_PERIODS = 16;

  localparam string BAND_NAME[BANDS] = '{"L1", "G1", "L5"};

  typedef struct packed {
    logic [31:0] power_in;
    logic [31:0] power_out;
    logic [10:0] blank_count;
    logic [11:0] scale;
  } mit_window_t;

  typedef struct packed {
    logic [CONVERTERS-1:0][HIST_BINS-1:0][24:0] counts;
    logic [1:0][7:0]                            gain;
    logic [63:0]                                last_count;
  } hist_window_t;

endpackage
