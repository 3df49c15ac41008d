// ============================================================================
// kg_sched_records.sv : records and configuration toward the loop engine
// ============================================================================

module kg_sched_records
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    // Engines first, then the command queue and the sequencer's stop records
    input  logic       [ NUM_ENGINES+1:0]               source_valid,
    output logic       [ NUM_ENGINES+1:0]               source_ready,
    input  logic       [ NUM_ENGINES+1:0][RECORD_W-1:0] source_data,
    input  loop_mode_e [NUM_CHANNELS-1:0]               channel_mode,

    // Dump that owes the channel a loop update
    output logic                            loop_owed,
    output logic [$clog2(NUM_CHANNELS)-1:0] loop_owed_index,

    output logic                      ring_valid,
    input  logic                      ring_ready,
    output logic       [RECORD_W-1:0] ring_data,
    output dump_side_t                ring_side,

    // Window writes, copied to the loop engine
    input  logic                       cfg_write_valid,
    input  logic       [CHANNEL_W-1:0] cfg_write_channel,
    input  cfg_words_t                 cfg_write_data,
    output logic                       loop_cfg_valid,
    output logic       [CHANNEL_W-1:0] loop_cfg_channel,
    output loop_cfg_t                  loop_cfg
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int SOURCES = NUM_ENGINES + 2;
  localparam int SIDE_W = $bits(dump_side_t);
  localparam int RING_OFF_BIT = 16 + FLAG_RING_OFF;

  // ==========================================================================
  // Sideband
  // ==========================================================================

  // A dump carries the mode in force at its epoch, which is the channel's
  // mode when the dump enters the queue, because the write-back of its block
  // follows it. An engine marks the dumps of a channel with DUMP_ENABLE clear.
  // They go on to the loop engine without the ring bit, and the mark is
  // cleared here because it is a reserved flag bit of the record.
  dump_side_t [        SOURCES-1:0]                      source_side;
  logic       [        SOURCES-1:0][       RECORD_W-1:0] source_record;
  logic       [        SOURCES-1:0][RECORD_W+SIDE_W-1:0] queue_in;
  logic       [RECORD_W+SIDE_W-1:0]                      queue_out;

  // Whether a dump at an engine's head owes a loop update is worked out a
  // cycle ahead. A dump can only be taken after it was offered for a cycle,
  // and its channel's mode cannot change while the dump waits, because the
  // channel is held until its dumps are in.
  logic       [    NUM_ENGINES-1:0]                      owes_q;
  logic       [    NUM_ENGINES-1:0][           CH_W-1:0] owed_index_q;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_side[source].mode = LOOP_OPEN;
      source_side[source].ring = 1'b1;
      source_record[source]    = source_data[source];
      if (source < NUM_ENGINES && source_data[source][3:0] == 4'(REC_DUMP)) begin
        source_side[source].mode            = channel_mode[CH_W'(source_data[source][12:6])];
        source_side[source].ring            = !source_data[source][RING_OFF_BIT];
        source_record[source][RING_OFF_BIT] = 1'b0;
      end
      queue_in[source] = {source_side[source], source_record[source]};
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      owes_q[engine] <= source_data[engine][3:0] == 4'(REC_DUMP) &&
          (source_side[engine].mode == LOOP_TRACKING || source_side[engine].mode == LOOP_TONG);
      owed_index_q[engine] <= CH_W'(source_data[engine][12:6]);
    end
  end

  always_comb begin
    loop_owed       = 1'b0;
    loop_owed_index = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (source_valid[engine] && source_ready[engine] && owes_q[engine]) begin
        loop_owed       = 1'b1;
        loop_owed_index = owed_index_q[engine];
      end
    end
  end

  // ==========================================================================
  // Ordered queue
  // ==========================================================================

  kg_sched_dump_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (2),
      .WIDTH  (RECORD_W + SIDE_W)
  ) dump_queue_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_data (queue_in),
      .ring_valid  (ring_valid),
      .ring_ready  (ring_ready),
      .ring_data   (queue_out)
  );

  assign ring_data = queue_out[RECORD_W-1:0];
  assign ring_side = queue_out[RECORD_W+SIDE_W-1:RECORD_W];

  // ==========================================================================
  // Loop engine configuration
  // ==========================================================================

  // The loop engine keeps its own copy of the words it needs. The copy is
  // written a cycle after the context, which is long before the channel can
  // start, and keeps the window's active check off the loop engine's pins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_cfg_valid <= 1'b0;
    end else begin
      loop_cfg_valid <= cfg_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_write_valid) begin
      loop_cfg_channel            <= cfg_write_channel;
      loop_cfg.data_enable        <= cfg_write_data[WORD_CTRL][4];
      loop_cfg.bandwidth          <= cfg_write_data[WORD_CTRL][19:16];
      loop_cfg.very_early         <= cfg_write_data[WORD_TAPS_EARLY][15:0];
      loop_cfg.very_late          <= cfg_write_data[WORD_TAPS_LATE][31:16];
      loop_cfg.start_code_rate    <= cfg_write_data[WORD_START_CODE_RATE];
      loop_cfg.start_carrier_rate <= cfg_write_data[WORD_START_CARRIER_RATE];
      loop_cfg.aiding             <= cfg_write_data[WORD_AIDING];
      loop_cfg.tong               <= cfg_write_data[WORD_TONG];
      loop_cfg.tong_threshold     <= cfg_write_data[WORD_TONG_THRESHOLD];
      loop_cfg.bump_limit         <= cfg_write_data[WORD_BUMP][7:0];
    end
  end

endmodule
