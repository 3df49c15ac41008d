// ============================================================================
// kg_acq_records.sv : bin, summary and job records
// ============================================================================

module kg_acq_records
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic [ACQ_JOB_NUMBER_W-1:0] job_number,
    input logic [         COUNT_W-1:0] first_count,
    input logic                        bin_records,
    input logic                        discard_bins,

    // Search results
    input  logic            bin_valid,
    output logic            bin_ready,
    input  acq_bin_result_t bin_result,
    input  logic            summary_valid,
    output logic            summary_ready,
    input  acq_bin_result_t summary,

    // Final record, held until final_done
    input  logic                           final_valid,
    input  logic                           final_search,
    input  logic                           final_values,
    input  acq_status_e                    final_status,
    input  acq_job_e                       final_job,
    input  logic        [      BAND_W-1:0] final_band,
    input  logic        [ACQ_LENGTH_W-1:0] final_samples,
    output logic                           final_done,

    kg_if_record.source records
);

  // ==========================================================================
  // Layouts
  // ==========================================================================

  acq_record_t bin_record;
  acq_record_t summary_record;
  acq_status_e bin_status;

  assign bin_status = bin_result.saturated ? ACQ_STATUS_SATURATED : ACQ_STATUS_DONE;

  always_comb begin
    bin_record               = '0;
    bin_record.header.kind   = REC_ACQ_BIN;
    bin_record.status        = bin_status;
    bin_record.job_number    = job_number;
    bin_record.doppler_index = 8'(bin_result.bin);
    bin_record.code_phase    = 16'(bin_result.code_phase);
    bin_record.peak          = bin_result.peak;
    bin_record.second_peak   = bin_result.second_peak;
    bin_record.noise_floor   = bin_result.noise_floor;
    bin_record.exponent      = bin_result.exponent;
    bin_record.first_count   = first_count;
  end

  // Value fields stay zero for an aborted or refused search
  always_comb begin
    summary_record             = '0;
    summary_record.header.kind = REC_ACQ_SUMMARY;
    summary_record.status      = final_status;
    summary_record.job_number  = job_number;
    summary_record.first_count = first_count;
    if (final_values) begin
      summary_record.doppler_index = 8'(summary.bin);
      summary_record.code_phase    = 16'(summary.code_phase);
      summary_record.peak          = summary.peak;
      summary_record.second_peak   = summary.second_peak;
      summary_record.noise_floor   = summary.noise_floor;
      summary_record.exponent      = summary.exponent;
    end
  end

  acq_job_record_t job_record;

  always_comb begin
    job_record             = '0;
    job_record.header.kind = REC_ACQ_JOB;
    job_record.header.band = final_band;
    job_record.status      = final_status;
    job_record.job_number  = job_number;
    job_record.job         = final_job;
    job_record.samples     = final_samples;
    job_record.first_count = first_count;
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // Bin results go ahead of the final record. A bin result is taken even
  // when bin records are off, so the search path waits only on the ring.
  // While the path drains after an abort, results and the summary are taken
  // and dropped at once, also behind a record that waits for the ring, so
  // that the clear at the end of the drain finds no result on offer.
  logic                   out_valid_q;
  logic                   out_final_q;
  logic                   final_taken_q;
  logic [RECORD_BITS-1:0] out_data_q;
  logic                   load_bin;
  logic                   load_final;
  logic                   summary_load;

  assign bin_ready     = !out_valid_q || discard_bins;
  assign load_bin      = bin_valid && !out_valid_q && !discard_bins;
  assign load_final    = final_valid && !final_taken_q && !out_valid_q && !bin_valid;
  assign summary_load  = load_final && final_search && final_values && summary_valid;
  assign summary_ready = summary_load || (discard_bins && summary_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_final_q   <= 1'b0;
      final_taken_q <= 1'b0;
    end else begin
      if (load_bin) begin
        out_valid_q <= bin_records;
        out_final_q <= 1'b0;
      end else if (load_final) begin
        out_valid_q   <= 1'b1;
        out_final_q   <= 1'b1;
        final_taken_q <= 1'b1;
      end else if (records.ready) begin
        out_valid_q <= 1'b0;
      end
      if (!final_valid) begin
        final_taken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_bin) begin
      out_data_q <= bin_record;
    end else if (load_final) begin
      out_data_q <= final_search ? summary_record : job_record;
    end
  end

  // The summary's own flag arrives through final_status
  logic unused;
  assign unused = summary.saturated;

  assign records.valid = out_valid_q;
  assign records.data  = out_data_q;
  assign final_done    = out_valid_q && out_final_q && records.ready;

endmodule
