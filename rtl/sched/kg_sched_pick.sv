// ============================================================================
// kg_sched_pick.sv : two-class round-robin channel pick
// ============================================================================

module kg_sched_pick #(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic                            flush,
    input  logic [        NUM_CHANNELS-1:0] ready,
    input  logic [        NUM_CHANNELS-1:0] behind,
    input  logic                            enable,
    output logic                            pick_valid,
    output logic [$clog2(NUM_CHANNELS)-1:0] pick_channel
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Stage one: class
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] vector_q;
  logic [NUM_CHANNELS-1:0] vector;
  logic [NUM_CHANNELS-1:0] above;
  logic [NUM_CHANNELS-1:0] upper;
  logic [        CH_W-1:0] pointer_q;

  assign vector = (behind != '0) ? behind : ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      vector_q <= '0;
    end else begin
      vector_q <= vector;
    end
  end

  // The rotation mask is taken from the pointer of the pick just made, not
  // one stage earlier, so back-to-back picks keep going round.
  assign above = {NUM_CHANNELS{1'b1}} << pointer_q << 1;
  assign upper = vector_q & above;

  // ==========================================================================
  // Stage two: first set bit
  // ==========================================================================

  // The pick of the cycle before is not yet held in stage one's vector, so
  // a repeat of it is dropped here.
  function automatic logic [CH_W-1:0] first_set(input logic [NUM_CHANNELS-1:0] bits);
    logic [CH_W-1:0] index;
    index = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (bits[channel]) begin
        index = CH_W'(channel);
      end
    end
    return index;
  endfunction

  logic [CH_W-1:0] candidate;
  logic            repeat_pick;
  logic            last_valid_q;
  logic [CH_W-1:0] last_pick_q;

  assign candidate    = (upper != '0) ? first_set(upper) : first_set(vector_q);
  assign repeat_pick  = last_valid_q && (last_pick_q == candidate);
  assign pick_valid   = enable && !flush && (vector_q != '0) && !repeat_pick;
  assign pick_channel = candidate;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pointer_q    <= '0;
      last_valid_q <= 1'b0;
      last_pick_q  <= '0;
    end else begin
      last_valid_q <= pick_valid;
      last_pick_q  <= candidate;
      if (pick_valid) begin
        pointer_q <= candidate;
      end
    end
  end

endmodule
