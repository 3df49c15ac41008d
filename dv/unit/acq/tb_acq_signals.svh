// ============================================================================
// tb_acq_signals.svh : acquisition job, record and load nets
// ============================================================================

kg_if_timebase timebase ();
kg_if_ring_read ring ();
kg_if_ring_status ring_status ();
kg_if_raw_sample raw ();
kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records ();
kg_if_record #(.BEATS(RECORD_BEATS)) acq_records ();

acq_cfg_t                                 cfg;
logic                                     start = 1'b0;
logic                                     abort_job = 1'b0;
logic        [DOPPLER_BINS_MAX-1:0][31:0] doppler_list;
acq_status_t                              status;
logic                                     job_done;
logic                                     snapshot_load_valid;
logic                                     snapshot_load_ready;
logic        [                12:0]       snapshot_load_word;
logic        [          BEAT_W-1:0]       snapshot_load_data;
logic                                     load_start;
load_cfg_t                                load_cfg;
logic                                     load_busy;
logic                                     load_error;
