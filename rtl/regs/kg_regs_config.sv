// ============================================================================
// kg_regs_config.sv : configuration fields of the plain registers
// ============================================================================

module kg_regs_config
  import kg_pkg::*;
  import kg_regs_pkg::*;
(
    // Registers are read back whole, so some bits are never fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] rw_q       [RW_COUNT],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        load_target,

    output ingest_cfg_t             ingest_cfg,
    output dfe_cfg_t                dfe_cfg,
    output mitig_cfg_t              mitig_cfg,
    output ring_cfg_t   [RINGS-1:0] ring_cfg,
    output load_cfg_t               load_cfg,
    output acq_cfg_t                acq_cfg,
    output time_cfg_t               time_cfg
);

  // ==========================================================================
  // Sample path
  // ==========================================================================

  assign ingest_cfg.sample_enable  = rw_q[RW_SAMPLE_CTRL][0];
  assign ingest_cfg.stop_timeout   = rw_q[RW_SAMPLE_TIMEOUT][23:0];
  assign ingest_cfg.histogram_log2 = rw_q[RW_HIST_CTRL][4:0];
  assign ingest_cfg.agc_loop       = rw_q[RW_AGC_CTRL][1:0];
  assign ingest_cfg.agc_step       = rw_q[RW_AGC_CTRL][11:8];
  assign ingest_cfg.agc_manual     = rw_q[RW_AGC_CTRL][31:16];
  assign ingest_cfg.agc_low        = rw_q[RW_AGC_THRESHOLD][15:0];
  assign ingest_cfg.agc_high       = rw_q[RW_AGC_THRESHOLD][31:16];

  for (genvar b = 0; b < BANDS; b++) begin : gen_band_cfg
    localparam int BASE = RW_MIT + MIT_FIELDS * b;

    assign dfe_cfg.nco_frequency[b]     = rw_q[RW_FE_NCO+b];

    assign mitig_cfg[b].blank_threshold = rw_q[BASE+MIT_BLANK][14:0];
    assign mitig_cfg[b].blank_enable    = rw_q[BASE+MIT_BLANK][15];
    assign mitig_cfg[b].blank_hold      = rw_q[BASE+MIT_BLANK][25:16];
    assign mitig_cfg[b].notch_enable    = rw_q[BASE+MIT_NOTCH][1:0];
    assign mitig_cfg[b].notch_mu_shift  = rw_q[BASE+MIT_NOTCH][7:4];
    assign mitig_cfg[b].scale           = rw_q[BASE+MIT_SCALE][11:0];
    assign mitig_cfg[b].scale_adaptive  = rw_q[BASE+MIT_SCALE][12];
    assign mitig_cfg[b].scale_low       = rw_q[BASE+MIT_LIMITS][10:0];
    assign mitig_cfg[b].scale_high      = rw_q[BASE+MIT_LIMITS][26:16];
  end

  // ==========================================================================
  // Rings and loads
  // ==========================================================================

  for (genvar r = 0; r < RINGS; r++) begin : gen_ring_cfg
    localparam int BASE = RW_RING + RING_FIELDS * r;

    assign ring_cfg[r].base         = {rw_q[BASE+RING_BASE_HI][7:0], rw_q[BASE+RING_BASE_LO]};
    assign ring_cfg[r].size_log2    = rw_q[BASE+RING_SIZE][4:0];
    assign ring_cfg[r].enable       = rw_q[BASE+RING_CTRL][0];
    assign ring_cfg[r].read_pointer = rw_q[BASE+RING_READ][RING_PTR_W-1:0];
    assign ring_cfg[r].irq_count    = rw_q[BASE+RING_IRQ_COUNT][15:0];
    assign ring_cfg[r].irq_timeout  = rw_q[BASE+RING_IRQ_TIMEOUT][23:0];
  end

  assign load_cfg.address     = {rw_q[RW_LOAD_ADDR_HI][7:0], rw_q[RW_LOAD_ADDR_LO]};
  assign load_cfg.words       = rw_q[RW_LOAD_WORDS][13:0];
  assign load_cfg.target_word = rw_q[RW_LOAD_TARGET][12:0];
  assign load_cfg.to_snapshot = load_target;

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  assign acq_cfg.bin_records  = rw_q[RW_ACQ_CTRL][2];
  assign acq_cfg.job          = acq_job_e'(rw_q[RW_ACQ_CTRL][6:4]);
  assign acq_cfg.source       = rw_q[RW_ACQ_CTRL][9:8];
  assign acq_cfg.raw_l5       = rw_q[RW_ACQ_CTRL][10];
  assign acq_cfg.size_log2    = rw_q[RW_ACQ_SIZE][3:0];
  assign acq_cfg.blocks       = rw_q[RW_ACQ_SIZE][11:8];
  assign acq_cfg.doppler_bins = rw_q[RW_ACQ_SIZE][21:16];
  assign acq_cfg.mixer        = rw_q[RW_ACQ_MIXER];
  assign acq_cfg.decimation   = rw_q[RW_ACQ_DECIM];
  assign acq_cfg.length       = rw_q[RW_ACQ_LENGTH][16:0];
  assign acq_cfg.cache_slot   = rw_q[RW_ACQ_CACHE][3:0];
  assign acq_cfg.window       = rw_q[RW_ACQ_WINDOW][13:0];
  assign acq_cfg.address      = {rw_q[RW_ACQ_ADDR_HI][7:0], rw_q[RW_ACQ_ADDR_LO]};

  for (genvar w = 0; w < 8; w++) begin : gen_acq_code
    assign acq_cfg.code[w] = rw_q[RW_ACQ_CODE+w];
  end

  // ==========================================================================
  // Time
  // ==========================================================================

  assign time_cfg.tic_periodic = rw_q[RW_TIC_CTRL][0];
  assign time_cfg.tic_period   = rw_q[RW_TIC_PERIOD];
  assign time_cfg.tic_next     = {rw_q[RW_TIC_NEXT_HI], rw_q[RW_TIC_NEXT_LO]};
  assign time_cfg.event_enable = rw_q[RW_EVENT_CTRL][0];
  assign time_cfg.pps_enable   = rw_q[RW_PPS_CTRL][0];
  assign time_cfg.pps_period   = rw_q[RW_PPS_PERIOD];
  assign time_cfg.pps_fraction = rw_q[RW_PPS_FRACTION];
  assign time_cfg.pps_width    = rw_q[RW_PPS_WIDTH];
  assign time_cfg.pps_start    = {rw_q[RW_PPS_START_HI], rw_q[RW_PPS_START_LO]};

endmodule
