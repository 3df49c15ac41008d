// ============================================================================
// kg_sched_pick_formal.sv : proof harness for kg_sched_pick
// ============================================================================

module kg_sched_pick_formal #(
    parameter  int NUM_CHANNELS = 16,
    parameter  int NUM_ENGINES  = 4,
    parameter  bit FAIRNESS     = 1'b0,
    localparam int CH_W         = $clog2(NUM_CHANNELS),
    localparam int ENGINE_W     = $clog2(NUM_ENGINES)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic [NUM_CHANNELS-1:0] active,
    input logic [NUM_CHANNELS-1:0] lagging,
    input logic                    enable,
    input logic                    release_valid,
    input logic [    ENGINE_W-1:0] release_engine,
    input logic [        CH_W-1:0] watched_channel
);

  // ==========================================================================
  // Start in reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Held flags and engines, kept as the scheduler keeps them
  // ==========================================================================

  // A picked channel is held until its engine releases it or a restart
  // flushes every engine. The dispatch pipeline between pick and engine is
  // not modelled, so an engine takes the channel in the cycle it is picked.
  logic [NUM_CHANNELS-1:0] held_q;
  logic [NUM_CHANNELS-1:0] ready;
  logic [NUM_CHANNELS-1:0] behind;
  logic [ NUM_ENGINES-1:0] engine_busy_q;
  logic [        CH_W-1:0] engine_channel_q[NUM_ENGINES];
  logic [    ENGINE_W-1:0] free_engine;
  logic                    pick_valid;
  logic [        CH_W-1:0] pick_channel;
  logic                    releasing;

  assign ready     = rst_n ? (active & ~held_q) : '0;
  assign behind    = ready & lagging;
  assign releasing = release_valid && engine_busy_q[release_engine];

  always_comb begin
    free_engine = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (!engine_busy_q[engine]) begin
        free_engine = ENGINE_W'(engine);
      end
    end
  end

  // Picks are enabled only out of reset and while an engine is free, because
  // the pick itself does not look at the reset
  always_comb begin
    if (enable) begin
      assume (rst_n && engine_busy_q != '1);
    end
  end

  kg_sched_pick #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .ready       (ready),
      .behind      (behind),
      .enable      (enable),
      .pick_valid  (pick_valid),
      .pick_channel(pick_channel)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_q        <= '0;
      engine_busy_q <= '0;
    end else begin
      if (releasing) begin
        held_q[engine_channel_q[release_engine]] <= 1'b0;
        engine_busy_q[release_engine]            <= 1'b0;
      end
      if (pick_valid) begin
        held_q[pick_channel]          <= 1'b1;
        engine_busy_q[free_engine]    <= 1'b1;
        engine_channel_q[free_engine] <= pick_channel;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [NUM_CHANNELS-1:0] ready_last_q;

  always_ff @(posedge clk) begin
    ready_last_q <= ready;
  end

  // A pick is a channel that was ready a cycle before and is not held
  always_comb begin
    if (started_q && pick_valid) begin
      assert (!held_q[pick_channel]);
      assert (ready_last_q[pick_channel]);
      assert (!flush && enable);
    end
  end

  // At most one engine holds a channel, and a busy engine's channel is held
  always_comb begin
    if (started_q && rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (engine_busy_q[engine]) begin
          assert (held_q[engine_channel_q[engine]]);
          for (int other = engine + 1; other < NUM_ENGINES; other++) begin
            if (engine_busy_q[other]) begin
              assert (engine_channel_q[engine] != engine_channel_q[other]);
            end
          end
        end
      end
    end
  end

  // A channel that stays ready while nothing lags is picked before every
  // other channel has been picked once
  logic [  CH_W:0] picks_waited_q;
  logic            watched_ready;
  logic [CH_W-1:0] watched_last_q;

  always_ff @(posedge clk) begin
    watched_last_q <= watched_channel;
  end

  always_comb begin
    if (started_q) begin
      assume (watched_channel == watched_last_q);
    end
  end

  assign watched_ready = ready[watched_channel] && lagging == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !watched_ready || (pick_valid && pick_channel == watched_channel)) begin
      picks_waited_q <= '0;
    end else if (pick_valid && picks_waited_q != '1) begin
      picks_waited_q <= picks_waited_q + 1'b1;
    end
  end

  always_comb begin
    if (FAIRNESS && started_q) begin
      assert (int'(picks_waited_q) < NUM_CHANNELS);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (engine_busy_q == '1);
      cover (int'(picks_waited_q) == NUM_CHANNELS - 2);
    end
  end

endmodule
