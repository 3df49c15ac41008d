// ============================================================================
// kg_ingest.sv : sample ingest, ADC clock to core clock
// ============================================================================

module kg_ingest
  import kg_pkg::*;
(
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // ADC clock
    input  logic [  ADC_W-1:0] adc_l1_i,
    input  logic [  ADC_W-1:0] adc_l1_q,
    input  logic [  ADC_W-1:0] adc_l5,
    output logic [ GAIN_W-1:0] agc_l1_gain,
    output logic [ GAIN_W-1:0] agc_l5_gain,
    output logic [COUNT_W-1:0] adc_count,
    output logic               adc_count_valid,

    // Core clock
    input  ingest_cfg_t            cfg,
    output ingest_status_t         status,
    output ingest_event_t          event_pulse,
           kg_if_raw_sample.source raw,
           kg_if_timebase.source   timebase
);

  localparam int CODES_W = CONVERTERS * ADC_W;
  localparam int ENTRY_W = CODES_W + 1;
  localparam int FIFO_DEPTH_LOG2 = 3;
  localparam int HIST_OFFSET_W = 24;

  // ==========================================================================
  // Crossing signals
  // ==========================================================================

  // Restart handshake
  logic                             core_request;
  logic                             adc_request;
  logic                             adc_ack;
  logic                             core_ack;
  logic                             adc_heartbeat;
  logic                             core_heartbeat;

  // Sample FIFO, emptied by reading rather than by its clear inputs
  logic                             fifo_wr_valid;
  logic                             fifo_wr_ready;
  logic                             fifo_wr_first;
  logic [  CODES_W-1:0]             fifo_wr_codes;
  logic                             fifo_rd_valid;
  logic                             fifo_rd_ready;
  logic [  ENTRY_W-1:0]             fifo_rd_data;

  // Count word
  logic                             word_src_valid;
  logic                             word_src_ready;
  logic [  COUNT_W-1:0]             word_src_data;
  logic                             word_dst_valid;
  logic [  COUNT_W-1:0]             word_dst_data;

  // Gain words
  logic                             gain_src_valid;
  logic                             gain_src_ready;
  logic [ADC_PATHS-1:0][GAIN_W-1:0] gain_src_data;
  logic                             gain_dst_valid;
  logic [ADC_PATHS-1:0][GAIN_W-1:0] gain_dst_data;

  kg_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) request_sync_inst (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (core_request),
      .q    (adc_request)
  );

  kg_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) ack_sync_inst (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (adc_ack),
      .q    (core_ack)
  );

  kg_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) heartbeat_sync_inst (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (adc_heartbeat),
      .q    (core_heartbeat)
  );

  kg_async_fifo #(
      .WIDTH     (ENTRY_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) sample_fifo_inst (
      .wr_clk  (adc_clk),
      .wr_rst_n(adc_rst_n),
      .wr_clear(1'b0),
      .wr_valid(fifo_wr_valid),
      .wr_ready(fifo_wr_ready),
      .wr_data ({fifo_wr_first, fifo_wr_codes}),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_clear(1'b0),
      .rd_valid(fifo_rd_valid),
      .rd_ready(fifo_rd_ready),
      .rd_data (fifo_rd_data)
  );

  kg_cdc_handshake #(
      .WIDTH(COUNT_W)
  ) word_crossing_inst (
      .src_clk  (adc_clk),
      .src_rst_n(adc_rst_n),
      .src_valid(word_src_valid),
      .src_ready(word_src_ready),
      .src_data (word_src_data),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(word_dst_valid),
      .dst_data (word_dst_data)
  );

  kg_cdc_handshake #(
      .WIDTH(ADC_PATHS * GAIN_W)
  ) gain_crossing_inst (
      .src_clk  (core_clk),
      .src_rst_n(core_rst_n),
      .src_valid(gain_src_valid),
      .src_ready(gain_src_ready),
      .src_data (gain_src_data),
      .dst_clk  (adc_clk),
      .dst_rst_n(adc_rst_n),
      .dst_valid(gain_dst_valid),
      .dst_data (gain_dst_data)
  );

  // ==========================================================================
  // ADC side
  // ==========================================================================

  kg_ingest_adc adc_inst (
      .clk        (adc_clk),
      .rst_n      (adc_rst_n),
      .l1_i       (adc_l1_i),
      .l1_q       (adc_l1_q),
      .l5         (adc_l5),
      .count      (adc_count),
      .count_valid(adc_count_valid),
      .request    (adc_request),
      .ack        (adc_ack),
      .heartbeat  (adc_heartbeat),
      .fifo_valid (fifo_wr_valid),
      .fifo_ready (fifo_wr_ready),
      .fifo_first (fifo_wr_first),
      .fifo_codes (fifo_wr_codes),
      .word_valid (word_src_valid),
      .word_ready (word_src_ready),
      .word_data  (word_src_data),
      .gain_valid (gain_dst_valid),
      .gain_data  (gain_dst_data),
      .agc_l1_gain(agc_l1_gain),
      .agc_l5_gain(agc_l5_gain)
  );

  // ==========================================================================
  // Core side
  // ==========================================================================

  logic               sample_valid;
  logic               sample_first;
  logic [COUNT_W-1:0] sample_count;
  logic [CODES_W-1:0] sample_codes;
  logic               clock_lost_pulse;
  logic [       15:0] restarts;
  logic               clock_lost;

  kg_ingest_timebase timebase_inst (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .sample_enable   (cfg.sample_enable),
      .stop_timeout    (cfg.stop_timeout),
      .request         (core_request),
      .ack             (core_ack),
      .heartbeat       (core_heartbeat),
      .fifo_valid      (fifo_rd_valid),
      .fifo_ready      (fifo_rd_ready),
      .fifo_first      (fifo_rd_data[ENTRY_W-1]),
      .fifo_codes      (fifo_rd_data[CODES_W-1:0]),
      .word_valid      (word_dst_valid),
      .word_data       (word_dst_data),
      .sample_valid    (sample_valid),
      .sample_first    (sample_first),
      .sample_count    (sample_count),
      .sample_codes    (sample_codes),
      .restart         (timebase.restart),
      .open            (timebase.open),
      .first_count     (timebase.first_count),
      .latest_count    (timebase.count),
      .clock_lost      (clock_lost),
      .clock_lost_pulse(clock_lost_pulse),
      .restarts        (restarts)
  );

  assign raw.valid = sample_valid;
  assign raw.first = sample_first;
  assign raw.count = sample_count;
  assign raw.l1_i  = sample_codes[CONV_L1_I*ADC_W+:ADC_W];
  assign raw.l1_q  = sample_codes[CONV_L1_Q*ADC_W+:ADC_W];
  assign raw.l5    = sample_codes[CONV_L5*ADC_W+:ADC_W];

  // ==========================================================================
  // Histograms and gain loop
  // ==========================================================================

  logic [  CONVERTERS-1:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] histogram;
  logic [            15:0]                                  histogram_sequence;
  logic                                                     histogram_done;
  logic [  HIST_COUNT_W:0]                                  outer_l1;
  logic [HIST_COUNT_W-1:0]                                  outer_l5;
  logic [             4:0]                                  window_log2;
  logic [   ADC_PATHS-1:0][   GAIN_W-1:0]                   gain;

  kg_ingest_histogram #(
      .LOG2_MAX(HIST_OFFSET_W)
  ) histogram_inst (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .histogram_log2 (cfg.histogram_log2),
      .sample_valid   (sample_valid),
      .sample_first   (sample_first),
      .sample_offset  (sample_count[HIST_OFFSET_W-1:0]),
      .sample_codes   (sample_codes),
      .histogram      (histogram),
      .sequence_number(histogram_sequence),
      .done           (histogram_done),
      .outer_l1       (outer_l1),
      .outer_l5       (outer_l5),
      .window_log2    (window_log2)
  );

  kg_ingest_agc agc_inst (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .loop_enable(cfg.agc_loop),
      .manual     (cfg.agc_manual),
      .low        (cfg.agc_low),
      .high       (cfg.agc_high),
      .step       (cfg.agc_step),
      .window_done(histogram_done),
      .outer_l1   (outer_l1),
      .outer_l5   (outer_l5),
      .window_log2(window_log2),
      .gain       (gain),
      .refresh    (!timebase.open),
      .send_valid (gain_src_valid),
      .send_ready (gain_src_ready),
      .send_data  (gain_src_data)
  );

  // ==========================================================================
  // Status and events
  // ==========================================================================

  assign status.open                = timebase.open;
  assign status.clock_lost          = clock_lost;
  assign status.restarts            = restarts;
  assign status.first_count         = timebase.first_count;
  assign status.latest_count        = timebase.count;
  assign status.agc_gain            = gain;
  assign status.histogram_sequence  = histogram_sequence;
  assign status.histogram           = histogram;

  assign event_pulse.restart        = timebase.restart;
  assign event_pulse.clock_lost     = clock_lost_pulse;
  assign event_pulse.histogram_done = histogram_done;

endmodule
