// ============================================================================
// tb_acq_connections.svh : job, sample, load and record port connections
// ============================================================================

.cfg                (cfg),
.start              (start),
.abort_job          (abort_job),
.doppler_list       (doppler_list),
.status             (status),
.job_done           (job_done),
.timebase           (timebase),
.ring               (ring),
.ring_status        (ring_status),
.raw                (raw),
.snapshot_load_valid(snapshot_load_valid),
.snapshot_load_ready(snapshot_load_ready),
.snapshot_load_word (snapshot_load_word),
.snapshot_load_data (snapshot_load_data),
.load_start         (load_start),
.load_cfg           (load_cfg),
.load_busy          (load_busy),
.load_error         (load_error),
.snapshot_records   (snapshot_records),
.acq_records        (acq_records),
