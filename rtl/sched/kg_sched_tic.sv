// ============================================================================
// kg_sched_tic.sv : TIC latch records and channel progress for the time unit
// ============================================================================

module kg_sched_tic
  import kg_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    kg_if_tic.scheduler tic,

    // Records at the heads of the engine queues
    input  logic               [NUM_ENGINES-1:0]                  engine_valid,
    input  logic               [NUM_ENGINES-1:0][RECORD_BITS-1:0] engine_data,
    output logic               [NUM_ENGINES-1:0]                  engine_latch,
    output logic               [NUM_ENGINES-1:0]                  engine_latch_ready,
           kg_if_record.source                                    latches,

    // Channel flags
    input logic [NUM_CHANNELS-1:0]             active,
    input logic [NUM_CHANNELS-1:0]             ahead,
    input logic [NUM_CHANNELS-1:0][BAND_W-1:0] band,

    // Committed write-back
    input logic                 wb_commit,
    input logic [CHANNEL_W-1:0] wb_channel,
    input logic                 wb_latched,
    input logic                 wb_overrun,
    input logic [  INDEX_W-1:0] wb_next,

    // Stop record handed over
    input logic                 stopped,
    input channel_stop_record_t stop_record,

    // Pending bits of the channel in dispatch stage C
    input  logic [$clog2(NUM_CHANNELS)-1:0] c_index,
    output logic [           TIC_SLOTS-1:0] c_pending
);

  // ==========================================================================
  // Latch records
  // ==========================================================================

  // Latch records leave the engine queues here and never reach the dump
  // ring. One engine is served at a time, the lowest first. The grant is
  // worked out a cycle ahead, so that no engine's ready waits on another
  // engine's record, and an engine served in this cycle is left out of it.
  logic [NUM_ENGINES-1:0] grant_q;
  logic [NUM_ENGINES-1:0] grant_next;
  logic [NUM_ENGINES-1:0] served;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_latch[engine] = engine_valid[engine] &&
          (engine_data[engine][3:0] == 4'(REC_TIC_LATCH));
    end
  end

  always_comb begin
    grant_next = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (engine_latch[engine] && !served[engine]) begin
        grant_next = NUM_ENGINES'(1) << engine;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_next;
    end
  end

  always_comb begin
    latches.data = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (grant_q[engine]) begin
        latches.data = engine_data[engine];
      end
    end
  end

  assign latches.valid      = rst_n && ((grant_q & engine_latch) != '0);
  assign engine_latch_ready = grant_q & engine_latch & {NUM_ENGINES{latches.ready && rst_n}};
  assign served             = engine_latch_ready;

  // ==========================================================================
  // Channel progress
  // ==========================================================================

  // A write-back is reported in the cycle after its commit, the same cycle
  // in which its channel can first show ahead, and a stop after its channel
  // has left active. An overrun write-back without a latch is left to the
  // stop that follows it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tic.resolve_valid <= 1'b0;
      tic.stop_valid    <= 1'b0;
    end else begin
      tic.resolve_valid <= wb_commit && (!wb_overrun || wb_latched);
      tic.stop_valid    <= stopped;
    end
  end

  always_ff @(posedge clk) begin
    tic.resolve_channel <= wb_channel;
    tic.resolve_latched <= wb_latched;
    tic.resolve_next    <= wb_next;
    tic.stop_channel    <= stop_record.header.channel;
    tic.stop_next       <= stop_record.next_sample;
  end

  assign tic.active = active;
  assign tic.ahead  = ahead;
  assign tic.band   = band;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      c_pending[slot] = tic.slot_valid[slot] && tic.pending[slot][c_index];
    end
  end

  logic unused_fields;
  assign unused_fields = ^{stop_record.reserved1, stop_record.epoch, stop_record.reserved0,
                           stop_record.reason, stop_record.header.reserved0,
                           stop_record.header.band, stop_record.header.kind};

endmodule
