// ============================================================================
// kg_loop_order_checker.sv : loop engine record order and stage answers
// ============================================================================

module kg_loop_order_checker
  import kg_pkg::*;
#(
    parameter int                     NUM_CHANNELS = 128,
    parameter int                     SLOTS        = 4,
    parameter int                     LIMIT        = 96,
    parameter logic [RECORD_BITS-1:0] COMPARE      = ~(RECORD_BITS'(1) << (16 + FLAG_PHASE_LOCK))
) (
    input logic clk,
    input logic rst_n,

    input logic                         dumps_valid,
    input logic                         dumps_ready,
    input logic       [RECORD_BITS-1:0] dumps_data,
    input dump_side_t                   dumps_side,

    input logic                   ring_valid,
    input logic                   ring_ready,
    input logic [RECORD_BITS-1:0] ring_data,

    input logic                 stage_valid,
    input logic                 stage_ready,
    input logic [CHANNEL_W-1:0] stage_channel
);

  localparam int INDEX_W = $clog2(2 * SLOTS);
  localparam int ORDINAL_W = INDEX_W + 1;
  localparam int AGE_W = $clog2(LIMIT + 2);

  typedef logic [ORDINAL_W-1:0] ordinal_t;

  // ==========================================================================
  // Records taken in
  // ==========================================================================

  // The fields the loop engine rewrites are left out of the compare: the
  // phase-lock flag of a dump. Each expected entry ages while it waits.
  logic                       take;
  logic                       keyed;
  logic                       to_ring;
  logic                       owed;
  logic                       ring_give;
  logic                       stage_give;
  ordinal_t                   ring_in_q;
  ordinal_t                   ring_out_q;
  ordinal_t                   stage_in_q;
  ordinal_t                   stage_out_q;
  ordinal_t                   ring_held;
  ordinal_t                   stage_held;
  logic     [RECORD_BITS-1:0] ring_expected_q [2**INDEX_W];
  logic     [  CHANNEL_W-1:0] stage_expected_q[2**INDEX_W];
  logic     [      AGE_W-1:0] ring_age_q      [2**INDEX_W];
  logic     [      AGE_W-1:0] stage_age_q     [2**INDEX_W];
  logic     [RECORD_BITS-1:0] ring_next;
  logic     [  CHANNEL_W-1:0] stage_next;
  logic     [      AGE_W-1:0] ring_age;
  logic     [      AGE_W-1:0] stage_age;

  assign take = dumps_valid && dumps_ready;
  assign keyed = dumps_data[3:0] inside {4'(REC_DUMP), 4'(REC_COMMAND), 4'(REC_CHANNEL_STOP)};
  assign to_ring = take && dumps_side.ring;
  assign owed = take && dumps_data[3:0] == 4'(REC_DUMP) &&
      (dumps_side.mode == LOOP_TRACKING || dumps_side.mode == LOOP_TONG);
  assign ring_give = ring_valid && ring_ready;
  assign stage_give = stage_valid && stage_ready;
  assign ring_held = ring_in_q - ring_out_q;
  assign stage_held = stage_in_q - stage_out_q;
  assign ring_next = ring_expected_q[ring_out_q[INDEX_W-1:0]];
  assign stage_next = stage_expected_q[stage_out_q[INDEX_W-1:0]];
  assign ring_age = ring_age_q[ring_out_q[INDEX_W-1:0]];
  assign stage_age = stage_age_q[stage_out_q[INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_in_q   <= '0;
      ring_out_q  <= '0;
      stage_in_q  <= '0;
      stage_out_q <= '0;
    end else begin
      ring_in_q   <= ring_in_q + ORDINAL_W'(to_ring);
      ring_out_q  <= ring_out_q + ORDINAL_W'(ring_give);
      stage_in_q  <= stage_in_q + ORDINAL_W'(owed);
      stage_out_q <= stage_out_q + ORDINAL_W'(stage_give);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2 ** INDEX_W; index++) begin
      if (ring_age_q[index] != '1) begin
        ring_age_q[index] <= ring_age_q[index] + 1'b1;
      end
      if (stage_age_q[index] != '1) begin
        stage_age_q[index] <= stage_age_q[index] + 1'b1;
      end
    end
    if (to_ring) begin
      ring_expected_q[ring_in_q[INDEX_W-1:0]] <= dumps_data & COMPARE;
      ring_age_q[ring_in_q[INDEX_W-1:0]]      <= '0;
    end
    if (owed) begin
      stage_expected_q[stage_in_q[INDEX_W-1:0]] <= dumps_data[12:6];
      stage_age_q[stage_in_q[INDEX_W-1:0]]      <= '0;
    end
  end

  // ==========================================================================
  // Output stalls
  // ==========================================================================

  // The bound on the wait holds while neither output has stalled since reset
  logic stalled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else if ((ring_valid && !ring_ready) || (stage_valid && !stage_ready)) begin
      stalled_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Only dump, command and stop records select channel state. Other kinds
  // pass through the engine untouched, whatever their channel field holds.
  a_channel_in_build :
  assert property (@(posedge clk) !(rst_n && dumps_valid && keyed) || int'(dumps_data[12:6]) < NUM_CHANNELS);

  a_ring_order :
  assert property (@(posedge clk)
    !(rst_n && ring_give) || (ring_data & COMPARE) == (ring_next & COMPARE));

  a_ring_held :
  assert property (@(posedge clk) !rst_n || (int'(ring_held) <= SLOTS && (!ring_valid || ring_held != '0)));

  a_stage_order :
  assert property (@(posedge clk) !(rst_n && stage_give) || stage_channel == stage_next);

  a_stage_held :
  assert property (@(posedge clk)
    !rst_n || (int'(stage_held) <= SLOTS && (!stage_valid || stage_held != '0)));

  a_ring_wait :
  assert property (@(posedge clk) !rst_n || stalled_q || ring_held == '0 || int'(ring_age) <= LIMIT);

  a_stage_wait :
  assert property (@(posedge clk) !rst_n || stalled_q || stage_held == '0 || int'(stage_age) <= LIMIT);

endmodule
