// ============================================================================
// kg_top.sv : GNSS baseband subsystem top level
// ============================================================================

module kg_top
  import kg_pkg::*;
#(
    parameter int NUM_CHANNELS   = DEFAULT_CHANNELS,
    parameter int NUM_ENGINES    = DEFAULT_ENGINES,
    parameter int NUM_LANES      = DEFAULT_LANES,
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    // Clocks and resets
    input  logic                   adc_clk,
    input  logic                   adc_rst_n,
    input  logic                   core_clk,
    input  logic                   core_rst_n,

    // ADC inputs and AGC
    input  logic [ADC_W-1:0]       adc_l1_i,
    input  logic [ADC_W-1:0]       adc_l1_q,
    input  logic [ADC_W-1:0]       adc_l5,
    output logic [GAIN_W-1:0]      agc_l1_gain,
    output logic [GAIN_W-1:0]      agc_l5_gain,

    // Time
    input  logic                   event_in,
    output logic                   pps_out,
    output logic [31:0]            pps_qerr,
    output logic                   pps_qerr_valid,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [31:0]            s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [31:0]            s_axil_rdata,
    output logic [1:0]             s_axil_rresp,

    // AXI4 manager
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [AXI_ID_W-1:0]    m_axi_awid,
    output logic [AXI_ADDR_W-1:0]  m_axi_awaddr,
    output logic [7:0]             m_axi_awlen,
    output logic [2:0]             m_axi_awsize,
    output logic [1:0]             m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [3:0]             m_axi_awcache,
    output logic [2:0]             m_axi_awprot,
    output logic [3:0]             m_axi_awqos,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [BEAT_W-1:0]      m_axi_wdata,
    output logic [BEAT_BYTES-1:0]  m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [AXI_ID_W-1:0]    m_axi_bid,
    input  logic [1:0]             m_axi_bresp,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [AXI_ID_W-1:0]    m_axi_arid,
    output logic [AXI_ADDR_W-1:0]  m_axi_araddr,
    output logic [7:0]             m_axi_arlen,
    output logic [2:0]             m_axi_arsize,
    output logic [1:0]             m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [3:0]             m_axi_arcache,
    output logic [2:0]             m_axi_arprot,
    output logic [3:0]             m_axi_arqos,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [AXI_ID_W-1:0]    m_axi_rid,
    input  logic [BEAT_W-1:0]      m_axi_rdata,
    input  logic [1:0]             m_axi_rresp,
    input  logic                   m_axi_rlast,

    // Interrupts
    output logic                   irq_ring,
    output logic                   irq_acq,
    output logic                   irq_time,
    output logic                   irq_error
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  kg_if_raw_sample raw_sample ();
  kg_if_timebase timebase ();
  kg_if_band_sample #(.WIDTH(DFE_W)) dfe_l1 ();
  kg_if_band_sample #(.WIDTH(DFE_W)) dfe_g1 ();
  kg_if_band_sample #(.WIDTH(DFE_W)) dfe_l5 ();
  kg_if_band_sample #(.WIDTH(CODE_W)) band_l1 ();
  kg_if_band_sample #(.WIDTH(CODE_W)) band_g1 ();
  kg_if_band_sample #(.WIDTH(CODE_W)) band_l5 ();
  kg_if_ring_status ring_status ();
  kg_if_ring_read engine_read[NUM_ENGINES] ();
  kg_if_ring_read acq_read ();
  kg_if_axil #(.ADDR_W(AXIL_ADDR_W)) axil ();
  kg_if_axi #(.ID_W(AXI_ID_W), .ADDR_W(AXI_ADDR_W), .DATA_W(BEAT_W)) axi ();
  kg_if_command command ();
  kg_if_window #(.SELECT_W(CHANNEL_W), .WORD_W(6)) channel_window ();
  kg_if_record #(.BEATS(RECORD_BEATS)) dump_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) measure_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) acq_records ();
  kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records ();
  kg_if_codemem codemem_load ();

  ingest_cfg_t                    ingest_cfg;
  ingest_status_t                 ingest_status;
  ingest_event_t                  ingest_event;
  dfe_cfg_t                       dfe_cfg;
  mitig_cfg_t                     mitig_cfg;
  mitig_status_t                  mitig_status;
  logic [BANDS-1:0]               mitig_window_done;
  sched_status_t                  sched_status;
  logic                           engine_clear;
  logic                           overrun_event;
  ring_cfg_t     [RINGS-1:0]      ring_cfg;
  ring_status_t  [RINGS-1:0]      ring_state;
  logic          [RINGS-1:0]      ring_progress;
  logic          [RINGS-1:0]      ring_error;
  logic          [RINGS-1:0]      ring_irq_clear;
  load_cfg_t                      load_cfg;
  logic                           load_start;
  logic                           load_busy;
  logic                           load_error;
  logic                           snapshot_load_valid;
  logic                           snapshot_load_ready;
  logic [12:0]                    snapshot_load_word;
  logic [BEAT_W-1:0]              snapshot_load_data;
  acq_cfg_t                       acq_cfg;
  logic                           acq_start;
  logic                           acq_abort;
  acq_status_t                    acq_status;
  logic                           acq_done;
  logic                           acq_load_start;
  load_cfg_t                      acq_load_cfg;
  logic                           dma_load_start;
  load_cfg_t                      dma_load_cfg;
  time_cfg_t                      time_cfg;
  time_command_t                  time_command;
  time_status_t                   time_status;
  logic                           tic_done;
  logic                           event_tag;
  logic                           pps_edge;
  logic [COUNT_W-1:0]             adc_count;
  logic                           adc_count_valid;
  logic [15:0][7:0][31:0]         bandwidth_table;
  logic [63:0][31:0]              doppler_list;

  // ==========================================================================
  // Sample path
  // ==========================================================================

  kg_ingest u_ingest (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .adc_l1_i       (adc_l1_i),
      .adc_l1_q       (adc_l1_q),
      .adc_l5         (adc_l5),
      .agc_l1_gain    (agc_l1_gain),
      .agc_l5_gain    (agc_l5_gain),
      .adc_count      (adc_count),
      .adc_count_valid(adc_count_valid),
      .cfg            (ingest_cfg),
      .status         (ingest_status),
      .event_pulse    (ingest_event),
      .raw            (raw_sample),
      .timebase       (timebase)
  );

  kg_dfe u_dfe (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .cfg     (dfe_cfg),
      .timebase(timebase),
      .raw     (raw_sample),
      .l1_out  (dfe_l1),
      .g1_out  (dfe_g1),
      .l5_out  (dfe_l5)
  );

  kg_mitig u_mitig (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .cfg        (mitig_cfg),
      .status     (mitig_status),
      .window_done(mitig_window_done),
      .timebase   (timebase),
      .l1_in      (dfe_l1),
      .g1_in      (dfe_g1),
      .l5_in      (dfe_l5),
      .l1_out     (band_l1),
      .g1_out     (band_g1),
      .l5_out     (band_l5)
  );

  kg_ring #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_ring (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .timebase   (timebase),
      .l1_in      (band_l1),
      .g1_in      (band_g1),
      .l5_in      (band_l5),
      .status     (ring_status),
      .engine_port(engine_read),
      .acq_port   (acq_read)
  );

  // ==========================================================================
  // Registers and DMA
  // ==========================================================================

  kg_regs #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_ENGINES   (NUM_ENGINES),
      .NUM_LANES     (NUM_LANES),
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_regs (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .axil            (axil),
      .ingest_cfg      (ingest_cfg),
      .ingest_status   (ingest_status),
      .ingest_event    (ingest_event),
      .dfe_cfg         (dfe_cfg),
      .mitig_cfg       (mitig_cfg),
      .mitig_status    (mitig_status),
      .ring_status     (ring_status),
      .sched_status    (sched_status),
      .engine_clear    (engine_clear),
      .overrun_event   (overrun_event),
      .command         (command),
      .channel_window  (channel_window),
      .bandwidth_table (bandwidth_table),
      .doppler_list    (doppler_list),
      .ring_cfg        (ring_cfg),
      .ring_status_in  (ring_state),
      .ring_progress   (ring_progress),
      .ring_error      (ring_error),
      .ring_irq_clear  (ring_irq_clear),
      .load_cfg        (load_cfg),
      .load_start      (load_start),
      .load_busy       (load_busy),
      .load_error      (load_error),
      .acq_cfg         (acq_cfg),
      .acq_start       (acq_start),
      .acq_abort       (acq_abort),
      .acq_status      (acq_status),
      .acq_done        (acq_done),
      .time_cfg        (time_cfg),
      .time_command    (time_command),
      .time_status     (time_status),
      .tic_done        (tic_done),
      .event_tag       (event_tag),
      .pps_edge        (pps_edge),
      .irq_ring        (irq_ring),
      .irq_acq         (irq_acq),
      .irq_time        (irq_time),
      .irq_error       (irq_error)
  );

  kg_dma u_dma (
      .clk                (core_clk),
      .rst_n              (core_rst_n),
      .axi                (axi),
      .dump_records       (dump_records),
      .measure_records    (measure_records),
      .acq_records        (acq_records),
      .snapshot_records   (snapshot_records),
      .ring_cfg           (ring_cfg),
      .ring_status        (ring_state),
      .ring_progress      (ring_progress),
      .ring_error         (ring_error),
      .ring_irq_clear     (ring_irq_clear),
      .load_cfg           (dma_load_cfg),
      .load_start         (dma_load_start),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .codemem_load       (codemem_load),
      .snapshot_load_valid(snapshot_load_valid),
      .snapshot_load_ready(snapshot_load_ready),
      .snapshot_load_word (snapshot_load_word),
      .snapshot_load_data (snapshot_load_data)
  );

  // ==========================================================================
  // Command queue and scheduler
  // ==========================================================================

  kg_if_stage stage ();
  kg_if_loop_stage loop_stage ();
  kg_if_dump dump_queue ();

  logic                 loop_cfg_valid;
  logic [CHANNEL_W-1:0] loop_cfg_channel;
  loop_cfg_t            loop_cfg;
  logic [CHANNEL_W-1:0] loop_status_channel;
  loop_status_t         loop_status;
  kg_if_record #(.BEATS(RECORD_BEATS)) queue_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) tic_latches ();
  kg_if_tic #(.NUM_CHANNELS(NUM_CHANNELS)) tic ();
  kg_if_record #(.BEATS(RECORD_BEATS)) engine_dumps[NUM_ENGINES] ();
  kg_if_dispatch dispatch[NUM_ENGINES] ();
  kg_if_writeback writeback[NUM_ENGINES] ();
  kg_if_codemem codemem_client[NUM_ENGINES+1] ();

  logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band;
  logic [NUM_ENGINES-1:0]              engine_busy;
  logic [8:0]                          command_level;
  logic [31:0]                         command_refused;
  sched_status_t                       sched_state;

  kg_cmdq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cmdq (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .timebase    (timebase),
      .command     (command),
      .stage       (stage),
      .records     (queue_records),
      .channel_band(channel_band),
      .level       (command_level),
      .refused     (command_refused)
  );

  kg_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_sched (
      .clk           (core_clk),
      .rst_n         (core_rst_n),
      .timebase      (timebase),
      .ring_status   (ring_status),
      .channel_window(channel_window),
      .stage         (stage),
      .loop_stage    (loop_stage),
      .dispatch      (dispatch),
      .writeback     (writeback),
      .engine_busy   (engine_busy),
      .engine_dumps  (engine_dumps),
      .queue_records (queue_records),
      .dump_ring     (dump_queue),
      .loop_cfg_valid(loop_cfg_valid),
      .loop_cfg_channel(loop_cfg_channel),
      .loop_cfg      (loop_cfg),
      .loop_status_channel(loop_status_channel),
      .loop_status   (loop_status),
      .channel_band  (channel_band),
      .status        (sched_state),
      .engine_clear  (engine_clear),
      .overrun_event (overrun_event),
      .tic           (tic),
      .tic_latches   (tic_latches)
  );

  // ==========================================================================
  // Loop engine
  // ==========================================================================

  kg_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loop (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .dumps          (dump_queue),
      .ring           (dump_records),
      .stage          (loop_stage),
      .cfg_valid      (loop_cfg_valid),
      .cfg_channel    (loop_cfg_channel),
      .cfg            (loop_cfg),
      .bandwidth_table(bandwidth_table),
      .status_channel (loop_status_channel),
      .status         (loop_status)
  );

  always_comb begin
    sched_status                 = sched_state;
    sched_status.command_level   = command_level;
    sched_status.command_refused = command_refused;
  end

  kg_codemem #(
      .NUM_CLIENTS(NUM_ENGINES + 1)
  ) u_codemem (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .client(codemem_client),
      .load  (codemem_load)
  );

  // ==========================================================================
  // Correlator engines
  // ==========================================================================

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine
    kg_corr #(
        .NUM_LANES   (NUM_LANES),
        .ENGINE_INDEX(engine)
    ) u_corr (
        .clk        (core_clk),
        .rst_n      (core_rst_n),
        .timebase   (timebase),
        .dispatch   (dispatch[engine]),
        .ring       (engine_read[engine]),
        .ring_status(ring_status),
        .codemem    (codemem_client[engine]),
        .dumps      (engine_dumps[engine]),
        .writeback  (writeback[engine]),
        .busy       (engine_busy[engine])
    );
  end

  // ==========================================================================
  // Acquisition engine
  // ==========================================================================

  kg_acq #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_acq (
      .clk                (core_clk),
      .rst_n              (core_rst_n),
      .cfg                (acq_cfg),
      .start              (acq_start),
      .abort_job          (acq_abort),
      .doppler_list       (doppler_list),
      .status             (acq_status),
      .job_done           (acq_done),
      .timebase           (timebase),
      .ring               (acq_read),
      .ring_status        (ring_status),
      .raw                (raw_sample),
      .snapshot_load_valid(snapshot_load_valid),
      .snapshot_load_ready(snapshot_load_ready),
      .snapshot_load_word (snapshot_load_word),
      .snapshot_load_data (snapshot_load_data),
      .load_start         (acq_load_start),
      .load_cfg           (acq_load_cfg),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .snapshot_records   (snapshot_records),
      .acq_records        (acq_records),
      .codemem            (codemem_client[NUM_ENGINES])
  );

  kg_load_select u_load_select (
      .firmware_start(load_start),
      .firmware_cfg  (load_cfg),
      .acq_start     (acq_load_start),
      .acq_cfg       (acq_load_cfg),
      .start         (dma_load_start),
      .cfg           (dma_load_cfg)
  );

  // ==========================================================================
  // Measurement and time
  // ==========================================================================

  kg_time #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_time (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .adc_count      (adc_count),
      .adc_count_valid(adc_count_valid),
      .event_in       (event_in),
      .pps_out        (pps_out),
      .pps_qerr       (pps_qerr),
      .pps_qerr_valid (pps_qerr_valid),
      .cfg            (time_cfg),
      .command        (time_command),
      .status         (time_status),
      .restarts       (ingest_status.restarts[7:0]),
      .timebase       (timebase),
      .ring_status    (ring_status),
      .tic            (tic),
      .latches        (tic_latches),
      .records        (measure_records),
      .tic_done       (tic_done),
      .event_tag      (event_tag),
      .pps_edge       (pps_edge)
  );

  // ==========================================================================
  // Flat ports
  // ==========================================================================

  assign axil.awvalid               = s_axil_awvalid;
  assign s_axil_awready             = axil.awready;
  assign axil.awaddr                = s_axil_awaddr;
  assign axil.awprot                = s_axil_awprot;
  assign axil.wvalid                = s_axil_wvalid;
  assign s_axil_wready              = axil.wready;
  assign axil.wdata                 = s_axil_wdata;
  assign axil.wstrb                 = s_axil_wstrb;
  assign s_axil_bvalid              = axil.bvalid;
  assign axil.bready                = s_axil_bready;
  assign s_axil_bresp               = axil.bresp;
  assign axil.arvalid               = s_axil_arvalid;
  assign s_axil_arready             = axil.arready;
  assign axil.araddr                = s_axil_araddr;
  assign axil.arprot                = s_axil_arprot;
  assign s_axil_rvalid              = axil.rvalid;
  assign axil.rready                = s_axil_rready;
  assign s_axil_rdata               = axil.rdata;
  assign s_axil_rresp               = axil.rresp;

  assign m_axi_awvalid              = axi.awvalid;
  assign axi.awready                = m_axi_awready;
  assign m_axi_awid                 = axi.awid;
  assign m_axi_awaddr               = axi.awaddr;
  assign m_axi_awlen                = axi.awlen;
  assign m_axi_awsize               = axi.awsize;
  assign m_axi_awburst              = axi.awburst;
  assign m_axi_awlock               = axi.awlock;
  assign m_axi_awcache              = axi.awcache;
  assign m_axi_awprot               = axi.awprot;
  assign m_axi_awqos                = axi.awqos;
  assign m_axi_wvalid               = axi.wvalid;
  assign axi.wready                 = m_axi_wready;
  assign m_axi_wdata                = axi.wdata;
  assign m_axi_wstrb                = axi.wstrb;
  assign m_axi_wlast                = axi.wlast;
  assign axi.bvalid                 = m_axi_bvalid;
  assign m_axi_bready               = axi.bready;
  assign axi.bid                    = m_axi_bid;
  assign axi.bresp                  = m_axi_bresp;
  assign m_axi_arvalid              = axi.arvalid;
  assign axi.arready                = m_axi_arready;
  assign m_axi_arid                 = axi.arid;
  assign m_axi_araddr               = axi.araddr;
  assign m_axi_arlen                = axi.arlen;
  assign m_axi_arsize               = axi.arsize;
  assign m_axi_arburst              = axi.arburst;
  assign m_axi_arlock               = axi.arlock;
  assign m_axi_arcache              = axi.arcache;
  assign m_axi_arprot               = axi.arprot;
  assign m_axi_arqos                = axi.arqos;
  assign axi.rvalid                 = m_axi_rvalid;
  assign m_axi_rready               = axi.rready;
  assign axi.rid                    = m_axi_rid;
  assign axi.rdata                  = m_axi_rdata;
  assign axi.rresp                  = m_axi_rresp;
  assign axi.rlast                  = m_axi_rlast;

endmodule
