// ============================================================================
// kg_regs_pkg.sv : register map of the register file
// ============================================================================

package kg_regs_pkg;

  // ==========================================================================
  // Plain read-write registers
  // ==========================================================================

  typedef struct packed {
    logic [11:0] address;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } rw_entry_t;

  // Entry 0 is SCRATCH
  localparam int RW_SAMPLE_CTRL = 1;
  localparam int RW_SAMPLE_TIMEOUT = 2;
  localparam int RW_HIST_CTRL = 3;
  localparam int RW_AGC_CTRL = 4;
  localparam int RW_AGC_THRESHOLD = 5;
  localparam int RW_FE_NCO = 6;  // one per sub-band
  localparam int RW_MIT = 9;  // MIT_FIELDS per sub-band
  localparam int RW_CH_SELECT = 21;
  localparam int RW_ACQ_CTRL = 22;
  localparam int RW_ACQ_SIZE = 23;
  localparam int RW_ACQ_MIXER = 24;
  localparam int RW_ACQ_DECIM = 25;
  localparam int RW_ACQ_LENGTH = 26;
  localparam int RW_ACQ_CACHE = 27;
  localparam int RW_ACQ_WINDOW = 28;
  localparam int RW_ACQ_ADDR_LO = 29;
  localparam int RW_ACQ_ADDR_HI = 30;
  localparam int RW_ACQ_CODE = 31;  // eight words
  localparam int RW_TIC_CTRL = 39;
  localparam int RW_TIC_PERIOD = 40;
  localparam int RW_TIC_NEXT_LO = 41;
  localparam int RW_TIC_NEXT_HI = 42;
  localparam int RW_EVENT_CTRL = 43;
  localparam int RW_PPS_CTRL = 44;
  localparam int RW_PPS_PERIOD = 45;
  localparam int RW_PPS_FRACTION = 46;
  localparam int RW_PPS_WIDTH = 47;
  localparam int RW_PPS_START_LO = 48;
  localparam int RW_PPS_START_HI = 49;
  localparam int RW_RING = 50;  // RING_FIELDS per ring
  localparam int RW_LOAD_ADDR_LO = 78;
  localparam int RW_LOAD_ADDR_HI = 79;
  localparam int RW_LOAD_WORDS = 80;
  localparam int RW_LOAD_TARGET = 81;
  localparam int RW_INT_MASK = 82;
  localparam int RW_COUNT = 83;

  localparam int MIT_BLANK = 0;
  localparam int MIT_NOTCH = 1;
  localparam int MIT_SCALE = 2;
  localparam int MIT_LIMITS = 3;
  localparam int MIT_FIELDS = 4;

  localparam int RING_BASE_LO = 0;
  localparam int RING_BASE_HI = 1;
  localparam int RING_SIZE = 2;
  localparam int RING_CTRL = 3;
  localparam int RING_READ = 4;
  localparam int RING_IRQ_COUNT = 5;
  localparam int RING_IRQ_TIMEOUT = 6;
  localparam int RING_FIELDS = 7;

  // Address, reset value and writable bits. Bits outside the mask read 0.
  localparam rw_entry_t RW_MAP[RW_COUNT] = '{
      '{12'h008, 32'h0000_0000, 32'hFFFF_FFFF},  // SCRATCH
      '{12'h100, 32'h0000_0000, 32'h0000_0001},  // SAMPLE_CTRL
      '{12'h104, 32'h0000_03E8, 32'h00FF_FFFF},  // SAMPLE_TIMEOUT
      '{12'h120, 32'h0000_0010, 32'h0000_001F},  // HIST_CTRL
      '{12'h128, 32'h8080_0100, 32'hFFFF_0F03},  // AGC_CTRL
      '{12'h12C, 32'h4000_2000, 32'hFFFF_FFFF},  // AGC_THRESHOLD
      '{12'h200, 32'h0000_0000, 32'hFFFF_FFFF},  // FE_NCO_L1
      '{12'h204, 32'h0000_0000, 32'hFFFF_FFFF},  // FE_NCO_G1
      '{12'h208, 32'h0000_0000, 32'hFFFF_FFFF},  // FE_NCO_L5
      '{12'h240, 32'h0010_7FFF, 32'h03FF_FFFF},  // MIT_BLANK L1/E1
      '{12'h244, 32'h0000_0040, 32'h0000_00F3},  // MIT_NOTCH
      '{12'h248, 32'h0000_0200, 32'h0000_1FFF},  // MIT_SCALE
      '{12'h24C, 32'h0100_0040, 32'h07FF_07FF},  // MIT_SCALE_LIMITS
      '{12'h280, 32'h0010_7FFF, 32'h03FF_FFFF},  // MIT_BLANK G1
      '{12'h284, 32'h0000_0040, 32'h0000_00F3},
      '{12'h288, 32'h0000_0200, 32'h0000_1FFF},
      '{12'h28C, 32'h0100_0040, 32'h07FF_07FF},
      '{12'h2C0, 32'h0010_7FFF, 32'h03FF_FFFF},  // MIT_BLANK L5/E5a
      '{12'h2C4, 32'h0000_0040, 32'h0000_00F3},
      '{12'h2C8, 32'h0000_0200, 32'h0000_1FFF},
      '{12'h2CC, 32'h0100_0040, 32'h07FF_07FF},
      '{12'h500, 32'h0000_0000, 32'h0000_007F},  // CH_SELECT
      '{12'h700, 32'h0000_0000, 32'h0000_0774},  // ACQ_CTRL, without START and ABORT
      '{12'h708, 32'h0000_0000, 32'h003F_0F0F},  // ACQ_SIZE
      '{12'h70C, 32'h0000_0000, 32'hFFFF_FFFF},  // ACQ_MIXER
      '{12'h710, 32'h0000_0000, 32'hFFFF_FFFF},  // ACQ_DECIM
      '{12'h714, 32'h0000_0000, 32'h0001_FFFF},  // ACQ_LENGTH
      '{12'h718, 32'h0000_0000, 32'h0000_000F},  // ACQ_CACHE
      '{12'h71C, 32'h0000_0000, 32'h0000_3FFF},  // ACQ_WINDOW
      '{12'h720, 32'h0000_0000, 32'hFFFF_FFFF},  // ACQ_ADDR_LO
      '{12'h724, 32'h0000_0000, 32'h0000_00FF},  // ACQ_ADDR_HI
      '{12'h760, 32'h0000_0000, 32'hFFFF_FFFF},  // ACQ_CODE0
      '{12'h764, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h768, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h76C, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h770, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h774, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h778, 32'h0000_0000, 32'hFFFF_FFFF},
      '{12'h77C, 32'h0000_0000, 32'hFFFF_FFFF},  // ACQ_CODE7
      '{12'h800, 32'h0000_0000, 32'h0000_0001},  // TIC_CTRL, without TIC_NOW
      '{12'h804, 32'h0000_0000, 32'hFFFF_FFFF},  // TIC_PERIOD
      '{12'h808, 32'h0000_0000, 32'hFFFF_FFFF},  // TIC_NEXT_LO
      '{12'h80C, 32'h0000_0000, 32'hFFFF_FFFF},  // TIC_NEXT_HI
      '{12'h820, 32'h0000_0000, 32'h0000_0001},  // EVENT_CTRL
      '{12'h830, 32'h0000_0000, 32'h0000_0001},  // PPS_CTRL
      '{12'h834, 32'h0000_0000, 32'hFFFF_FFFF},  // PPS_PERIOD
      '{12'h838, 32'h0000_0000, 32'hFFFF_FFFF},  // PPS_FRACTION
      '{12'h840, 32'h0000_0000, 32'hFFFF_FFFF},  // PPS_WIDTH
      '{12'h844, 32'h0000_0000, 32'hFFFF_FFFF},  // PPS_START_LO
      '{12'h848, 32'h0000_0000, 32'hFFFF_FFFF},  // PPS_START_HI
      '{12'h900, 32'h0000_0000, 32'hFFFF_FFFF},  // RING_BASE_LO ring 0
      '{12'h904, 32'h0000_0000, 32'h0000_00FF},  // RING_BASE_HI
      '{12'h908, 32'h0000_000C, 32'h0000_001F},  // RING_SIZE
      '{12'h90C, 32'h0000_0000, 32'h0000_0001},  // RING_CTRL
      '{12'h914, 32'h0000_0000, 32'h00FF_FFFF},  // RING_READ
      '{12'h920, 32'h0000_0001, 32'h0000_FFFF},  // RING_IRQ_COUNT
      '{12'h924, 32'h0000_0000, 32'h00FF_FFFF},  // RING_IRQ_TIMEOUT
      '{12'h940, 32'h0000_0000, 32'hFFFF_FFFF},  // ring 1
      '{12'h944, 32'h0000_0000, 32'h0000_00FF},
      '{12'h948, 32'h0000_000C, 32'h0000_001F},
      '{12'h94C, 32'h0000_0000, 32'h0000_0001},
      '{12'h954, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h960, 32'h0000_0001, 32'h0000_FFFF},
      '{12'h964, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h980, 32'h0000_0000, 32'hFFFF_FFFF},  // ring 2
      '{12'h984, 32'h0000_0000, 32'h0000_00FF},
      '{12'h988, 32'h0000_000C, 32'h0000_001F},
      '{12'h98C, 32'h0000_0000, 32'h0000_0001},
      '{12'h994, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h9A0, 32'h0000_0001, 32'h0000_FFFF},
      '{12'h9A4, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h9C0, 32'h0000_0000, 32'hFFFF_FFFF},  // ring 3
      '{12'h9C4, 32'h0000_0000, 32'h0000_00FF},
      '{12'h9C8, 32'h0000_000C, 32'h0000_001F},
      '{12'h9CC, 32'h0000_0000, 32'h0000_0001},
      '{12'h9D4, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'h9E0, 32'h0000_0001, 32'h0000_FFFF},
      '{12'h9E4, 32'h0000_0000, 32'h00FF_FFFF},
      '{12'hA00, 32'h0000_0000, 32'hFFFF_FFFF},  // LOAD_ADDR_LO
      '{12'hA04, 32'h0000_0000, 32'h0000_00FF},  // LOAD_ADDR_HI
      '{12'hA08, 32'h0000_0000, 32'h0000_3FFF},  // LOAD_WORDS
      '{12'hA0C, 32'h0000_0000, 32'h0000_1FFF},  // LOAD_TARGET
      '{12'hB04, 32'h0000_0000, 32'h0000_7FFF}  // INT_MASK
  };

  // ==========================================================================
  // Other registers
  // ==========================================================================

  typedef enum logic [5:0] {
    SPECIAL_NONE,
    SPECIAL_ID,
    SPECIAL_BUILD,
    SPECIAL_SAMPLE_STATUS,
    SPECIAL_RESTART_LO,
    SPECIAL_RESTART_HI,
    SPECIAL_LATEST_LO,
    SPECIAL_LATEST_HI,
    SPECIAL_HIST_SEQUENCE,
    SPECIAL_AGC_GAIN,
    SPECIAL_HISTOGRAM,
    SPECIAL_MIT_POWER_IN,
    SPECIAL_MIT_POWER_OUT,
    SPECIAL_MIT_WINDOW,
    SPECIAL_MIT_SEQUENCE,
    SPECIAL_MIT_NOTCH_FREQ,
    SPECIAL_RING_NEWEST,
    SPECIAL_OVERRUN_COUNT,
    SPECIAL_ACTIVE_CHANNELS,
    SPECIAL_ENG_BUSY_LO,
    SPECIAL_ENG_BUSY_HI,
    SPECIAL_ENG_TOTAL_LO,
    SPECIAL_ENG_TOTAL_HI,
    SPECIAL_ENG_CLEAR,
    SPECIAL_CMD_WORD,
    SPECIAL_CMD_LEVEL,
    SPECIAL_CMD_REFUSED,
    SPECIAL_CH_WORD,
    SPECIAL_CH_DATA,
    SPECIAL_BW_SELECT,
    SPECIAL_BW_DATA,
    SPECIAL_ACQ_STATUS,
    SPECIAL_ACQ_CYCLES,
    SPECIAL_ACQ_FIRST_LO,
    SPECIAL_ACQ_FIRST_HI,
    SPECIAL_DOPPLER_INDEX,
    SPECIAL_DOPPLER_DATA,
    SPECIAL_TIC_STATUS,
    SPECIAL_EVENT_STATUS,
    SPECIAL_PPS_STEP,
    SPECIAL_RING_WRITE,
    SPECIAL_RING_STATUS,
    SPECIAL_RING_DISCARDED,
    SPECIAL_LOAD_CTRL,
    SPECIAL_LOAD_STATUS,
    SPECIAL_INT_STATUS
  } special_e;

  // Address regions of 64 words, address bits [11:8]
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_SAMPLE = 4'h1;
  localparam logic [3:0] REGION_FRONT_END = 4'h2;
  localparam logic [3:0] REGION_SCHEDULER = 4'h3;
  localparam logic [3:0] REGION_COMMAND = 4'h4;
  localparam logic [3:0] REGION_CHANNEL = 4'h5;
  localparam logic [3:0] REGION_BANDWIDTH = 4'h6;
  localparam logic [3:0] REGION_ACQ = 4'h7;
  localparam logic [3:0] REGION_TIME = 4'h8;
  localparam logic [3:0] REGION_RING = 4'h9;
  localparam logic [3:0] REGION_LOAD = 4'hA;
  localparam logic [3:0] REGION_INTERRUPT = 4'hB;

  // ==========================================================================
  // Byte strobes
  // ==========================================================================

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) begin
      merge_bytes[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

endpackage
