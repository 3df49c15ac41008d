// ============================================================================
// kg_loop_formal.sv : proof harness for kg_loop
// ============================================================================

module kg_loop_formal
  import kg_pkg::*;
  import kg_loop_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          dumps_valid,
    input logic       [      RECORD_BITS-1:0]                            dumps_data,
    input dump_side_t                                                    dumps_side,
    input logic                                                          ring_ready,
    input logic                                                          stage_ready,
    input logic                                                          cfg_valid,
    input logic       [        CHANNEL_W-1:0]                            cfg_channel,
    input loop_cfg_t                                                     cfg,
    input logic       [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table,
    input logic       [        CHANNEL_W-1:0]                            status_channel
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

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

  // Dump, command and stop records name a channel of the build, as the
  // scheduler's records do. Other kinds carry any channel field.
  always_comb begin
    if (dumps_valid && dumps_data[3:0] inside {4'(REC_DUMP), 4'(REC_COMMAND), 4'(REC_CHANNEL_STOP)}) begin
      assume (int'(dumps_data[12:6]) < NUM_CHANNELS);
    end
  end

  // ==========================================================================
  // Loop engine and its properties
  // ==========================================================================

  kg_if_dump dumps ();
  kg_if_record ring ();
  kg_if_loop_stage stage ();
  loop_status_t status;

  assign dumps.valid = dumps_valid;
  assign dumps.data  = dumps_data;
  assign dumps.side  = dumps_side;
  assign ring.ready  = ring_ready;
  assign stage.ready = stage_ready;

  kg_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dumps          (dumps),
      .ring           (ring),
      .stage          (stage),
      .cfg_valid      (cfg_valid),
      .cfg_channel    (cfg_channel),
      .cfg            (cfg),
      .bandwidth_table(bandwidth_table),
      .status_channel (status_channel),
      .status         (status)
  );

  // Only the record fields that steer the engine are compared, to keep the
  // proof small: kind, band, channel, status and opcode. The phase-lock flag
  // of a dump is rewritten by the engine and left out.
  kg_loop_order_checker #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SLOTS       (SLOTS),
      .LIMIT       (DISC_LATENCY + FILTER_LATENCY + 4),
      .COMPARE     (RECORD_BITS'(32'h0fdf_ffff))
  ) checker_inst (
      .clk          (clk),
      .rst_n        (rst_n),
      .dumps_valid  (dumps.valid),
      .dumps_ready  (dumps.ready),
      .dumps_data   (dumps.data),
      .dumps_side   (dumps.side),
      .ring_valid   (ring.valid),
      .ring_ready   (ring.ready),
      .ring_data    (ring.data),
      .stage_valid  (stage.valid),
      .stage_ready  (stage.ready),
      .stage_channel(stage.channel)
  );

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (ring.valid && ring.ready);
      cover (stage.valid && stage.ready);
    end
  end

endmodule
