// ============================================================================
// kg_sched_front.sv : channel pick and ring views for stage C
// ============================================================================

module kg_sched_front
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    kg_if_ring_status.sink ring_status,

    // Channel flags
    input logic [NUM_CHANNELS-1:0]             ready,
    input logic [NUM_CHANNELS-1:0]             behind,
    input logic [NUM_CHANNELS-1:0][BAND_W-1:0] band,
    input logic                                any_engine_free,
    input logic                                side_request,

    // Stage B pick
    output logic                            pick_valid,
    output logic [$clog2(NUM_CHANNELS)-1:0] pick_channel,
    output logic [        NUM_CHANNELS-1:0] pick_set,

    // Stage C band and ring views by band code
    output logic [     BAND_W-1:0]                    c_band,
    output logic [(1<<BAND_W)-1:0]                    complete_any,
    output logic [(1<<BAND_W)-1:0]                    band_valid_any,
    output logic [(1<<BAND_W)-1:0]                    band_first_any,
    output logic [(1<<BAND_W)-1:0][BLOCK_INDEX_W-1:0] newest_any,
    output logic [(1<<BAND_W)-1:0][BLOCK_INDEX_W-1:0] first_any
);

  // ==========================================================================
  // Pick (stages A and B)
  // ==========================================================================

  // The pick is flushed from a registered copy of the restart, a cycle
  // late. A pick in the restart cycle itself is dropped by the dispatch
  // stages, and in the cycle after it no channel is ready.
  logic pick_enable;
  logic pick_flush;

  kg_clear_tree #(
      .COPIES(1)
  ) pick_flush_inst (
      .clk    (clk),
      .clear  (restart),
      .clear_q(pick_flush)
  );

  assign pick_enable = rst_n && any_engine_free && !side_request;

  kg_sched_pick #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) pick_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (pick_flush),
      .ready       (ready),
      .behind      (behind),
      .enable      (pick_enable),
      .pick_valid  (pick_valid),
      .pick_channel(pick_channel),
      .pick_set    (pick_set)
  );

  // ==========================================================================
  // Ring views and stage C band
  // ==========================================================================

  kg_sched_bands bands_inst (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .ring_status   (ring_status),
      .complete_any  (complete_any),
      .band_valid_any(band_valid_any),
      .band_first_any(band_first_any),
      .newest_any    (newest_any),
      .first_any     (first_any)
  );

  // The band of the channel picked in stage B is read through the pick's
  // one-hot vector, beside the channel number, so that stage C goes
  // straight to the ring views
  logic [BAND_W-1:0] pick_band;
  logic [BAND_W-1:0] c_band_q;

  always_comb begin
    pick_band = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pick_band = pick_band | (pick_set[channel] ? band[channel] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_band_q <= '0;
    end else if (pick_valid) begin
      c_band_q <= pick_band;
    end
  end

  assign c_band = c_band_q;

endmodule
