// ============================================================================
// kg_corr_cover.sv : cover points of the correlator engine
// ============================================================================

module kg_corr_cover
  import kg_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                           dumps_valid,
    input logic                           dumps_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] dumps_data,

    input logic                     dispatch_valid,
    input logic                     dispatch_ready,
    input logic [BLOCK_INDEX_W-1:0] dispatch_block,
    input logic [      INDEX_W-1:0] dispatch_tic_sample,
    input logic                     dispatch_tic_valid,

    input logic slot_check_valid,
    input logic slot_check_intact
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int CHANNELS = 1 << CHANNEL_W;
  localparam int WORD_SHIFT = $clog2(LANES_PER_WORD);
  localparam int WORD_INDEX_W = $clog2(BLOCK_WORDS);

  // ==========================================================================
  // Dump records
  // ==========================================================================

  logic                 dump_fire;
  logic [CHANNEL_W-1:0] dump_channel;
  logic [  EPOCH_W-1:0] dump_epoch;
  logic                 dump_rate;
  logic [   LANE_W-1:0] end_lane;

  assign dump_fire    = dumps_valid && dumps_ready && dumps_data[3:0] == REC_DUMP;
  assign dump_channel = dumps_data[12:6];
  assign dump_epoch   = dumps_data[63:32];
  assign dump_rate    = dumps_data[18];
  assign end_lane     = dumps_data[88+:LANE_W];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    c_epoch_end_lane :
    cover property (@(posedge clk) disable iff (!rst_n) dump_fire && end_lane == LANE_W'(lane));
  end

  c_slot_overwritten :
  cover property (@(posedge clk) disable iff (!rst_n) slot_check_valid && !slot_check_intact);

  // Lane of each epoch end against the rate flag of the epoch after it
  logic [CHANNELS-1:0]              seen_q;
  logic [CHANNELS-1:0][ LANE_W-1:0] last_lane_q;
  logic [CHANNELS-1:0][EPOCH_W-1:0] last_epoch_q;

  covergroup cg_epoch_end with function sample (logic [LANE_W-1:0] lane, logic rate);
    cp_lane: coverpoint lane;
    cp_rate: coverpoint rate;
    cx_lane_rate: cross cp_lane, cp_rate;
  endgroup

  cg_epoch_end epoch_ends = new();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (dump_fire) begin
      if (seen_q[dump_channel] && dump_epoch == last_epoch_q[dump_channel] + 1'b1) begin
        epoch_ends.sample(last_lane_q[dump_channel], dump_rate);
      end
      seen_q[dump_channel]       <= 1'b1;
      last_lane_q[dump_channel]  <= end_lane;
      last_epoch_q[dump_channel] <= dump_epoch;
    end
  end

  // ==========================================================================
  // TIC samples
  // ==========================================================================

  // Only a dispatched block that holds the TIC sample latches it
  typedef enum logic [1:0] {
    WORD_FIRST = 2'd0,
    WORD_INNER = 2'd1,
    WORD_LAST  = 2'd2
  } word_place_e;

  logic        [  WORD_SHIFT-1:0] tic_lane;
  logic        [WORD_INDEX_W-1:0] tic_word;
  word_place_e                    tic_place;
  logic                           tic_in_block;

  assign tic_lane = dispatch_tic_sample[WORD_SHIFT-1:0];
  assign tic_word = dispatch_tic_sample[BLOCK_SHIFT-1:WORD_SHIFT];
  assign tic_place = (tic_word == '0) ? WORD_FIRST : (&tic_word) ? WORD_LAST : WORD_INNER;
  assign tic_in_block = dispatch_valid && dispatch_ready && dispatch_tic_valid &&
      dispatch_tic_sample[INDEX_W-1:BLOCK_SHIFT] == dispatch_block;

  covergroup cg_tic with function sample (logic [WORD_SHIFT-1:0] lane, word_place_e place);
    cp_lane: coverpoint lane;
    cp_place: coverpoint place {
      bins first = {WORD_FIRST}; bins inner = {WORD_INNER}; bins last = {WORD_LAST};
    }
    cx_lane_place: cross cp_lane, cp_place;
  endgroup

  cg_tic tics = new();

  always_ff @(posedge clk) begin
    if (rst_n && tic_in_block) begin
      tics.sample(tic_lane, tic_place);
    end
  end

endmodule
