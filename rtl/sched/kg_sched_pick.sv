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
    output logic [$clog2(NUM_CHANNELS)-1:0] pick_channel,
    output logic [        NUM_CHANNELS-1:0] pick_set
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // Bit i of the result is the OR of bits 0 to i, in log depth
  function automatic logic [NUM_CHANNELS-1:0] prefix_or(input logic [NUM_CHANNELS-1:0] bits);
    logic [NUM_CHANNELS-1:0] result;
    result = bits;
    for (int span = 1; span < NUM_CHANNELS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic logic [CH_W-1:0] encode(input logic [NUM_CHANNELS-1:0] one_hot);
    logic [CH_W-1:0] index;
    index = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      index = index | (one_hot[channel] ? CH_W'(channel) : '0);
    end
    return index;
  endfunction

  // ==========================================================================
  // Stage one: class
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] vector_q;
  logic [NUM_CHANNELS-1:0] vector;
  logic [NUM_CHANNELS-1:0] above_q;
  logic [NUM_CHANNELS-1:0] upper;

  assign vector = (behind != '0) ? behind : ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      vector_q <= '0;
    end else begin
      vector_q <= vector;
    end
  end

  // The pick of the cycle before is not yet held in stage one's vector, so
  // it is masked out here. The rotation mask holds the channels above the
  // pick just made, not one stage earlier, so back-to-back picks keep going
  // round.
  logic [NUM_CHANNELS-1:0] last_set_q;
  logic [NUM_CHANNELS-1:0] open;

  assign open  = vector_q & ~last_set_q;
  assign upper = open & above_q;

  // ==========================================================================
  // Stage two: first set bit
  // ==========================================================================

  logic                    upper_any;
  logic [NUM_CHANNELS-1:0] reached;
  logic [NUM_CHANNELS-1:0] candidate;

  assign upper_any    = upper != '0;
  assign reached      = upper_any ? prefix_or(upper) : prefix_or(open);
  assign candidate    = reached & ~(reached << 1);

  // pick_set marks the channel held in the cycle of its pick, without
  // waiting for the binary channel number.
  assign pick_valid   = enable && !flush && (open != '0);
  assign pick_set     = (enable && !flush) ? candidate : '0;
  assign pick_channel = encode(candidate);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      above_q    <= {NUM_CHANNELS{1'b1}} << 1;
      last_set_q <= '0;
    end else begin
      last_set_q <= pick_set;
      if (pick_valid) begin
        above_q <= reached << 1;
      end
    end
  end

endmodule
