// ============================================================================
// kg_time.sv : measurement and time unit
// ============================================================================

module kg_time
  import kg_pkg::*;
  import kg_time_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // ADC clock
    input  logic [   COUNT_W-1:0] adc_count,
    input  logic                  adc_count_valid,
    input  logic                  event_in,
    output logic                  pps_out,
    output logic [FRACTION_W-1:0] pps_qerr,
    output logic                  pps_qerr_valid,

    // Registers
    input  time_cfg_t           cfg,
    input  time_command_t       command,
    output time_status_t        status,
    input  logic          [7:0] restarts,

    // Core units
    kg_if_timebase.sink    timebase,
    kg_if_ring_status.sink ring_status,
    kg_if_tic.time_unit    tic,
    kg_if_record.sink      latches,
    kg_if_record.source    records,

    // Interrupt sources
    output logic tic_done,
    output logic event_tag,
    output logic pps_edge
);

  localparam int EVENT_W = $bits(event_tag_t);
  localparam int PPS_W = $bits(pps_tag_t);
  localparam int COMMAND_W = $bits(pps_command_t);
  localparam int DROPS_W = $bits(drop_counts_t);

  // ==========================================================================
  // Crossings
  // ==========================================================================

  // Event tags
  logic         event_wr_valid;
  logic         event_wr_ready;
  event_tag_t   event_wr_data;
  logic         event_rd_valid;
  logic         event_rd_ready;
  event_tag_t   event_rd_data;

  // PPS records
  logic         pps_wr_valid;
  logic         pps_wr_ready;
  pps_tag_t     pps_wr_data;
  logic         pps_rd_valid;
  logic         pps_rd_ready;
  pps_tag_t     pps_rd_data;

  // PPS commands
  logic         command_src_valid;
  logic         command_src_ready;
  pps_command_t command_src_data;
  logic         command_dst_valid;
  pps_command_t command_dst_data;
  logic         adc_config_wanted;
  logic         core_config_wanted;

  // Dropped counts
  drop_counts_t drops_adc;
  drop_counts_t drops_sent_q;
  logic         drops_src_valid;
  logic         drops_src_ready;
  logic         drops_dst_valid;
  drop_counts_t drops_dst_data;
  logic         core_drops_wanted_q;
  logic         adc_drops_wanted;

  kg_async_fifo #(
      .WIDTH     (EVENT_W),
      .DEPTH_LOG2(EVENT_FIFO_LOG2)
  ) event_fifo_inst (
      .wr_clk  (adc_clk),
      .wr_rst_n(adc_rst_n),
      .wr_clear(1'b0),
      .wr_valid(event_wr_valid),
      .wr_ready(event_wr_ready),
      .wr_data (event_wr_data),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_clear(1'b0),
      .rd_valid(event_rd_valid),
      .rd_ready(event_rd_ready),
      .rd_data (event_rd_data)
  );

  kg_async_fifo #(
      .WIDTH     (PPS_W),
      .DEPTH_LOG2(PPS_FIFO_LOG2)
  ) pps_fifo_inst (
      .wr_clk  (adc_clk),
      .wr_rst_n(adc_rst_n),
      .wr_clear(1'b0),
      .wr_valid(pps_wr_valid),
      .wr_ready(pps_wr_ready),
      .wr_data (pps_wr_data),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_clear(1'b0),
      .rd_valid(pps_rd_valid),
      .rd_ready(pps_rd_ready),
      .rd_data (pps_rd_data)
  );

  kg_cdc_handshake #(
      .WIDTH(COMMAND_W)
  ) command_crossing_inst (
      .src_clk  (core_clk),
      .src_rst_n(core_rst_n),
      .src_valid(command_src_valid),
      .src_ready(command_src_ready),
      .src_data (command_src_data),
      .dst_clk  (adc_clk),
      .dst_rst_n(adc_rst_n),
      .dst_valid(command_dst_valid),
      .dst_data (command_dst_data)
  );

  kg_sync2 #(
      .WIDTH(1)
  ) config_wanted_sync_inst (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (adc_config_wanted),
      .q    (core_config_wanted)
  );

  // The counts are sent when they change, and again whenever the core side
  // has lost its copy in a reset
  kg_cdc_handshake #(
      .WIDTH(DROPS_W)
  ) drops_crossing_inst (
      .src_clk  (adc_clk),
      .src_rst_n(adc_rst_n),
      .src_valid(drops_src_valid),
      .src_ready(drops_src_ready),
      .src_data (drops_adc),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(drops_dst_valid),
      .dst_data (drops_dst_data)
  );

  kg_sync2 #(
      .WIDTH(1)
  ) drops_wanted_sync_inst (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (core_drops_wanted_q),
      .q    (adc_drops_wanted)
  );

  // ==========================================================================
  // ADC clock
  // ==========================================================================

  assign drops_src_valid = drops_src_ready && ((drops_adc != drops_sent_q) || adc_drops_wanted);

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      drops_sent_q <= '1;
    end else if (drops_src_valid) begin
      drops_sent_q <= drops_adc;
    end
  end

  kg_time_event event_inst (
      .clk        (adc_clk),
      .rst_n      (adc_rst_n),
      .event_in   (event_in),
      .enable     (cfg.event_enable),
      .count      (adc_count),
      .count_valid(adc_count_valid),
      .fifo_valid (event_wr_valid),
      .fifo_ready (event_wr_ready),
      .fifo_data  (event_wr_data),
      .dropped    (drops_adc.events)
  );

  kg_time_pps pps_inst (
      .clk           (adc_clk),
      .rst_n         (adc_rst_n),
      .count         (adc_count),
      .count_valid   (adc_count_valid),
      .command_valid (command_dst_valid),
      .command       (command_dst_data),
      .config_wanted (adc_config_wanted),
      .pps_out       (pps_out),
      .pps_qerr      (pps_qerr),
      .pps_qerr_valid(pps_qerr_valid),
      .record_valid  (pps_wr_valid),
      .record_ready  (pps_wr_ready),
      .record_data   (pps_wr_data),
      .dropped       (drops_adc.pps)
  );

  // ==========================================================================
  // Core clock
  // ==========================================================================

  pps_settings_t pps_settings;

  assign pps_settings.enable   = cfg.pps_enable;
  assign pps_settings.period   = cfg.pps_period;
  assign pps_settings.fraction = cfg.pps_fraction;
  assign pps_settings.width    = cfg.pps_width;

  kg_time_pps_link pps_link_inst (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .settings     (pps_settings),
      .start        (cfg.pps_start),
      .arm          (command.pps_arm),
      .step         (command.pps_step),
      .step_value   (command.pps_step_value),
      .config_wanted(core_config_wanted),
      .send_valid   (command_src_valid),
      .send_ready   (command_src_ready),
      .send_data    (command_src_data)
  );

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      status.events_dropped <= '0;
      status.pps_dropped    <= '0;
      core_drops_wanted_q   <= 1'b1;
    end else if (drops_dst_valid) begin
      status.events_dropped <= drops_dst_data.events;
      status.pps_dropped    <= drops_dst_data.pps;
      core_drops_wanted_q   <= 1'b0;
    end
  end

  // TIC generator and slots
  logic                                      set_valid;
  logic [  TIC_SLOT_W-1:0]                   set_slot;
  logic [     COUNT_W-1:0]                   set_count;
  logic [TIC_NUMBER_W-1:0]                   set_number;
  logic [   TIC_SLOTS-1:0]                   busy;
  logic [   TIC_SLOTS-1:0]                   live;
  logic [   TIC_SLOTS-1:0][     COUNT_W-1:0] slot_count;
  logic [   TIC_SLOTS-1:0][TIC_NUMBER_W-1:0] slot_number;
  logic [   TIC_SLOTS-1:0][NUM_CHANNELS-1:0] owed;
  logic                                      oldest;
  logic [   TIC_SLOTS-1:0]                   done_ready;
  logic [   TIC_SLOTS-1:0]                   done_missed;
  logic [   TIC_SLOTS-1:0]                   done_aborted;
  logic [   TIC_SLOTS-1:0][             7:0] written;
  logic                                      owed_taken;
  logic [  TIC_SLOT_W-1:0]                   owed_slot;
  logic [   CHANNEL_W-1:0]                   owed_channel;
  logic                                      latch_taken;
  logic [  TIC_SLOT_W-1:0]                   latch_slot;
  logic                                      done_taken;
  logic [  TIC_SLOT_W-1:0]                   done_slot;

  kg_time_tic tic_inst (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .periodic     (cfg.tic_periodic),
      .period       (cfg.tic_period),
      .next_count   (cfg.tic_next),
      .arm          (command.tic_arm),
      .now          (command.tic_now),
      .refused_clear(command.refused_clear),
      .restart      (timebase.restart),
      .open         (timebase.open),
      .latest       (timebase.count),
      .first_count  (timebase.first_count),
      .slot_busy    (busy),
      .set_valid    (set_valid),
      .set_slot     (set_slot),
      .set_count    (set_count),
      .set_number   (set_number),
      .armed        (status.tic_armed),
      .refused      (status.tic_refused),
      .number       (status.tic_number)
  );

  // A new TIC reaches the slots a cycle after the generator sets it, which
  // keeps the timebase and register inputs of the decision off the slot
  // registers. The generator makes no second decision within a few cycles.
  logic                    slot_set_valid_q;
  logic [  TIC_SLOT_W-1:0] slot_set_slot_q;
  logic [     COUNT_W-1:0] slot_set_count_q;
  logic [TIC_NUMBER_W-1:0] slot_set_number_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      slot_set_valid_q <= 1'b0;
    end else begin
      slot_set_valid_q <= set_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (set_valid) begin
      slot_set_slot_q   <= set_slot;
      slot_set_count_q  <= set_count;
      slot_set_number_q <= set_number;
    end
  end

  // The slots and the record merge take the timebase restart from
  // registered copies, a cycle after the TIC generator, which blocks any
  // new TIC in the restart cycle itself. The copies keep the restart input
  // off the wide pending and owed vectors.
  localparam int RESTART_PENDING = 0;
  localparam int RESTART_MERGE = 1;

  logic [1:0] restart_copy;

  kg_clear_tree #(
      .COPIES(2)
  ) restart_tree_inst (
      .clk    (core_clk),
      .clear  (timebase.restart),
      .clear_q(restart_copy)
  );

  kg_time_pending #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) pending_inst (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .restart     (restart_copy[RESTART_PENDING]),
      .latest      (timebase.count),
      .set_valid   (slot_set_valid_q),
      .set_slot    (slot_set_slot_q),
      .set_count   (slot_set_count_q),
      .set_number  (slot_set_number_q),
      .tic         (tic),
      .newest_valid(ring_status.valid),
      .newest      (ring_status.newest),
      .busy        (busy),
      .live        (live),
      .slot_count  (slot_count),
      .slot_number (slot_number),
      .owed        (owed),
      .oldest      (oldest),
      .done_ready  (done_ready),
      .done_missed (done_missed),
      .done_aborted(done_aborted),
      .written     (written),
      .owed_taken  (owed_taken),
      .owed_slot   (owed_slot),
      .owed_channel(owed_channel),
      .latch_taken (latch_taken),
      .latch_slot  (latch_slot),
      .done_taken  (done_taken),
      .done_slot   (done_slot)
  );

  assign status.tic_pending = 2'(busy[0]) + 2'(busy[1]);

  kg_time_merge #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) merge_inst (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .restart     (restart_copy[RESTART_MERGE]),
      .restarts    (restarts),
      .first_count (timebase.first_count),
      .busy        (busy),
      .live        (live),
      .slot_count  (slot_count),
      .slot_number (slot_number),
      .owed        (owed),
      .oldest      (oldest),
      .done_ready  (done_ready),
      .done_missed (done_missed),
      .done_aborted(done_aborted),
      .written     (written),
      .band        (tic.band),
      .owed_taken  (owed_taken),
      .owed_slot   (owed_slot),
      .owed_channel(owed_channel),
      .latch_taken (latch_taken),
      .latch_slot  (latch_slot),
      .done_taken  (done_taken),
      .done_slot   (done_slot),
      .event_valid (event_rd_valid),
      .event_ready (event_rd_ready),
      .event_data  (event_rd_data),
      .pps_valid   (pps_rd_valid),
      .pps_ready   (pps_rd_ready),
      .pps_data    (pps_rd_data),
      .latches     (latches),
      .records     (records),
      .tic_done    (tic_done),
      .event_tag   (event_tag),
      .pps_edge    (pps_edge)
  );

endmodule
