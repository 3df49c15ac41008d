// ============================================================================
// kg_sched_record_path.sv : engine records, TIC latches and the dump ring
// ============================================================================

module kg_sched_record_path
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    // Record sources
    kg_if_record.sink engine_dumps [NUM_ENGINES],
    kg_if_record.sink queue_records,

    input  logic                   stop_valid,
    input  logic [   RECORD_W-1:0] stop_data,
    output logic [NUM_ENGINES+1:0] source_ready,

    // Dump ring
    output logic                      ring_valid,
    input  logic                      ring_ready,
    output logic       [RECORD_W-1:0] ring_data,
    output dump_side_t                ring_side,

    // TIC
    kg_if_tic.scheduler tic,
    kg_if_record.source tic_latches,

    input logic [NUM_CHANNELS-1:0]             active,
    input logic [NUM_CHANNELS-1:0]             ahead,
    input logic [NUM_CHANNELS-1:0][BAND_W-1:0] band,

    input logic                 wb_commit,
    input logic [CHANNEL_W-1:0] wb_channel,
    input logic                 wb_latched,
    input logic                 wb_overrun,
    input logic [  INDEX_W-1:0] wb_next,
    input logic                 stopped,

    // Resume points of blocks cut by a restart
    input  logic [$clog2(NUM_CHANNELS)-1:0]                stopped_index,
    output logic [        NUM_CHANNELS-1:0]                resume_cut,
    output logic [        NUM_CHANNELS-1:0][BLOCK_SHIFT:0] resume_offset,

    input  logic [$clog2(NUM_CHANNELS)-1:0] c_index,
    output logic [           TIC_SLOTS-1:0] c_pending,

    // Loop engine
    input  loop_mode_e [        NUM_CHANNELS-1:0] channel_mode,
    output logic                                  loop_owed,
    output logic       [$clog2(NUM_CHANNELS)-1:0] loop_owed_index,
    input  logic                                  cfg_write_valid,
    input  logic       [           CHANNEL_W-1:0] cfg_write_channel,
    input  cfg_words_t                            cfg_write_data,
    output logic                                  loop_cfg_valid,
    output logic       [           CHANNEL_W-1:0] loop_cfg_channel,
    output loop_cfg_t                             loop_cfg
);

  localparam int SOURCES = NUM_ENGINES + 2;
  localparam int SOURCE_QUEUE = NUM_ENGINES;
  localparam int SOURCE_STOP = NUM_ENGINES + 1;

  // ==========================================================================
  // Record sources
  // ==========================================================================

  logic [    SOURCES-1:0]                  source_valid;
  logic [    SOURCES-1:0][   RECORD_W-1:0] source_data;

  // TIC latches, split off the engine records
  logic [NUM_ENGINES-1:0]                  engine_latch;
  logic [NUM_ENGINES-1:0]                  latch_ready;
  logic [NUM_ENGINES-1:0]                  record_ready;
  logic [NUM_ENGINES-1:0]                  engine_record_valid;
  logic [NUM_ENGINES-1:0][RECORD_BITS-1:0] engine_record_data;

  // Latch records are taken by the TIC path, all others by the dump queue
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      record_ready[engine] = engine_latch[engine] ? latch_ready[engine] : source_ready[engine];
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_ports
    assign engine_record_valid[engine] = engine_dumps[engine].valid;
    assign engine_record_data[engine]  = engine_dumps[engine].data;
    assign source_valid[engine]        = engine_dumps[engine].valid && !engine_latch[engine];
    assign source_data[engine]         = engine_dumps[engine].data;
    assign engine_dumps[engine].ready  = record_ready[engine];
  end

  assign source_valid[SOURCE_QUEUE] = queue_records.valid;
  assign source_data[SOURCE_QUEUE]  = queue_records.data;
  assign queue_records.ready        = source_ready[SOURCE_QUEUE];
  assign source_valid[SOURCE_STOP]  = stop_valid;
  assign source_data[SOURCE_STOP]   = stop_data;

  // ==========================================================================
  // TIC latches and channel progress
  // ==========================================================================

  kg_sched_tic #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) tic_inst (
      .clk               (clk),
      .rst_n             (rst_n),
      .tic               (tic),
      .engine_valid      (engine_record_valid),
      .engine_data       (engine_record_data),
      .engine_latch      (engine_latch),
      .engine_latch_ready(latch_ready),
      .latches           (tic_latches),
      .active            (active),
      .ahead             (ahead),
      .band              (band),
      .wb_commit         (wb_commit),
      .wb_channel        (wb_channel),
      .wb_latched        (wb_latched),
      .wb_overrun        (wb_overrun),
      .wb_next           (wb_next),
      .stopped           (stopped),
      .stop_record       (stop_data),
      .c_index           (c_index),
      .c_pending         (c_pending)
  );

  // ==========================================================================
  // Resume points
  // ==========================================================================

  kg_sched_resume #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) resume_inst (
      .clk          (clk),
      .rst_n        (rst_n),
      .dump_taken   (source_valid[NUM_ENGINES-1:0] & source_ready[NUM_ENGINES-1:0]),
      .dump_data    (engine_record_data),
      .wb_commit    (wb_commit),
      .wb_index     ($clog2(NUM_CHANNELS)'(wb_channel)),
      .stopped      (stopped),
      .stopped_index(stopped_index),
      .cut_q        (resume_cut),
      .offset_q     (resume_offset)
  );

  // ==========================================================================
  // Records and configuration toward the loop engine
  // ==========================================================================

  kg_sched_records #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) records_inst (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_valid     (source_valid),
      .source_ready     (source_ready),
      .source_data      (source_data),
      .channel_mode     (channel_mode),
      .loop_owed        (loop_owed),
      .loop_owed_index  (loop_owed_index),
      .ring_valid       (ring_valid),
      .ring_ready       (ring_ready),
      .ring_data        (ring_data),
      .ring_side        (ring_side),
      .cfg_write_valid  (cfg_write_valid),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_data   (cfg_write_data),
      .loop_cfg_valid   (loop_cfg_valid),
      .loop_cfg_channel (loop_cfg_channel),
      .loop_cfg         (loop_cfg)
  );

endmodule
