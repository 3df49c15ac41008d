// ============================================================================
// kg_corr_pkg.sv : pass tokens and widths of the correlator engine
// ============================================================================

package kg_corr_pkg;
  import kg_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int MULT_W = 36;  // k times a rate, k = 0..8, signed room
  localparam int MULTS = 9;  // multiples 0 to 8 lanes
  localparam int LANE_FIELD_W = 4;  // lane position 0..8
  localparam int ADVANCE_W = 3;  // chips moved by one pass, 0..4
  localparam int SHIFTS = 5;  // one-hot window shift of 0 to 4 chips
  localparam int WINDOW_CHIPS = 2 * REPLICA_BACK_CHIPS;
  localparam int WINDOW_INDEX_W = $clog2(WINDOW_CHIPS);
  localparam int SUBCARRIER_W = 9;  // bits [32:24] of 12 times a phase
  localparam int REPLICA_W = 4;  // {zero, negative, shift[1:0]}
  localparam int BLOCK_OFFSET_W = BLOCK_SHIFT + 1;  // sample offset 0..1024
  localparam int SLOTS = 2;
  localparam int WINDOWS = 2;  // per slot: running and slewed
  localparam int MEMORY_CHIPS_NEEDED = 32;  // eight passes ahead of the window
  localparam int CHIP_QUEUE = 96;  // chips a memory source queues behind its window
  localparam int CHIPS_W = $clog2(CHIP_QUEUE + 1);
  localparam int MEMORY_CHIPS_START = 88;  // queued before a job with a memory code starts
  localparam int FLAG_LOOP = 4;  // dump flag: the loop set a rate of the epoch
  localparam int LANE_BITS = 3;  // sample within a ring word

  typedef logic [MULT_W-1:0] mult_t;

  // ==========================================================================
  // Job slots
  // ==========================================================================

  typedef enum logic [2:0] {
    SLOT_EMPTY = 3'd0,
    SLOT_PREP  = 3'd1,  // lane multiples and distance to the epoch end
    SLOT_FILL  = 3'd2,  // replica window filling
    SLOT_READY = 3'd3,
    SLOT_RUN   = 3'd4,
    SLOT_DRAIN = 3'd5,  // last pass in the pipeline
    SLOT_WRITE = 3'd6   // write-back waiting for the records ahead of it
  } slot_state_e;

  // ==========================================================================
  // Pass tokens
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_LANES    = 3'd0,  // correlate lanes [first_lane, end_lane) of a group
    OP_LOAD     = 3'd1,  // load the phases of a new job
    OP_BOUNDARY = 3'd2,  // epoch boundary: dump, clear, apply the update
    OP_CAPTURE  = 3'd4,  // TIC latch of the state at this point
    OP_END      = 3'd5   // job end: capture the state for write-back
  } op_e;

  typedef struct packed {
    op_e                     op;
    logic                    slot;
    logic                    rate_new;     // use the staged rates and taps
    logic                    group;        // half word of a four-lane build
    logic [LANE_FIELD_W-1:0] first_lane;
    logic [LANE_FIELD_W-1:0] end_lane;
    logic                    dump;         // write the dump record of the epoch ended
    logic                    slew;         // the pass starts at the slewed position
    logic                    epoch_start;  // new epoch, ahead of the lanes of OP_LANES
    logic [WORD_W-1:0]       word;
  } pass_t;

  // Phases loaded by OP_LOAD and moved by OP_BOUNDARY
  typedef struct packed {
    logic [CHIP_FRAC_W-1:0]      fraction;
    logic [31:0]                 carrier_phase;
    logic [CARRIER_CYCLES_W-1:0] carrier_cycles;
    logic [CODE_LENGTH_W-1:0]    chip;
    logic [PERIOD_W-1:0]         period;
    logic [SECONDARY_W-1:0]      pilot_secondary;
    logic [SECONDARY_W-1:0]      data_secondary;
  } phase_t;

  // Code position after a slew, secondary indices from the slewed window
  typedef struct packed {
    logic [CODE_LENGTH_W-1:0] chip;
    logic [PERIOD_W-1:0]      period;
    logic [SECONDARY_W-1:0]   pilot_secondary;
    logic [SECONDARY_W-1:0]   data_secondary;
    logic [7:0]               fraction;         // s_f
  } slew_t;

  // Write-back fields settled by the sequencer
  typedef struct packed {
    logic [INDEX_W-1:0]                       next_sample;
    logic [EPOCH_W-1:0]                       epoch;
    logic                                     lengthened;
    logic [31:0]                              code_rate;
    logic [31:0]                              carrier_rate;
    logic [TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] tap_offsets;
    logic [SAMPLE_COUNT_W-1:0]                sample_count;
    logic [7:0]                               flags;
  } result_t;

  // Replica code of one tap and lane
  function automatic logic [REPLICA_W-1:0] replica_code(input logic zero, input logic negative,
                                                        input logic [1:0] shift);
    return {zero, negative, shift};
  endfunction

endpackage
