// ============================================================================
// kg_acq_job_cover.sv : cover points of the acquisition jobs
// ============================================================================

module kg_acq_job_cover
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = 16384
) (
    input logic        clk,
    input logic        rst_n,
    input logic        job_done,
    input acq_cfg_t    job,
    input acq_status_e status
);

  localparam int LOG2_MIN = 10;
  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);

  // Ends of each setting, and 0 where the job has no such setting
  typedef enum logic [1:0] {
    END_NONE  = 2'd0,
    END_LOW   = 2'd1,
    END_HIGH  = 2'd2,
    END_INNER = 2'd3
  } setting_end_e;

  function automatic setting_end_e end_of(input int value, input int low, input int high);
    if (value == low) return END_LOW;
    if (value == high) return END_HIGH;
    return END_INNER;
  endfunction

  covergroup cg_acq_job with function sample (
      acq_job_e kind,
      setting_end_e size,
      setting_end_e blocks,
      setting_end_e bin_count,
      logic aborted
  );
    cp_kind: coverpoint kind {
      bins capture = {ACQ_JOB_CAPTURE};
      bins search = {ACQ_JOB_SEARCH};
      bins spectrum = {ACQ_JOB_SPECTRUM};
      bins snapshot_out = {ACQ_JOB_SNAPSHOT_OUT};
      bins snapshot_in = {ACQ_JOB_SNAPSHOT_IN};
    }
    cp_size: coverpoint size {bins smallest = {END_LOW}; bins largest = {END_HIGH};}
    cp_blocks: coverpoint blocks {bins one = {END_LOW}; bins fifteen = {END_HIGH};}
    cp_bins: coverpoint bin_count {bins one = {END_LOW}; bins most = {END_HIGH};}
    cp_aborted: coverpoint {
      kind, aborted
    } {
      bins capture = {{ACQ_JOB_CAPTURE, 1'b1}};
      bins search = {{ACQ_JOB_SEARCH, 1'b1}};
      bins spectrum = {{ACQ_JOB_SPECTRUM, 1'b1}};
    }
  endgroup

  cg_acq_job    jobs = new();

  logic         transform;
  setting_end_e size_end;
  setting_end_e blocks_end;
  setting_end_e bins_end;

  assign transform = job.job == ACQ_JOB_SEARCH || job.job == ACQ_JOB_SPECTRUM;
  assign size_end = transform ? end_of(int'(job.size_log2), LOG2_MIN, LOG2_MAX) : END_NONE;
  assign blocks_end = (job.job == ACQ_JOB_SEARCH) ? end_of(int'(job.blocks), 1, 15) : END_NONE;
  assign bins_end = (job.job == ACQ_JOB_SEARCH) ? end_of(int'(job.doppler_bins), 1, 63) : END_NONE;

  always_ff @(posedge clk) begin
    if (rst_n && job_done) begin
      jobs.sample(job.job, size_end, blocks_end, bins_end, status == ACQ_STATUS_ABORTED);
    end
  end

endmodule
