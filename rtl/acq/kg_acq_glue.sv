// ============================================================================
// kg_acq_glue.sv : acquisition engine resets, port gating and path modes
// ============================================================================

module kg_acq_glue
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    parameter int FFT_GROUPS     = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS),
    parameter int PATH_GROUPS    = 7 + 2 * FFT_GROUPS,
    parameter int GROUPS         = PATH_GROUPS + 3
) (
    input logic clk,
    input logic rst_n,

    // Reset and clear trees
    output logic                   reset_clear,
    input  logic [     GROUPS-1:0] reset_q,
    input  logic [PATH_GROUPS-1:0] path_clear_q,

    // Group resets
    output logic                  control_rst_n,
    output logic                  cache_rst_n,
    output logic                  doppler_rst_n,
    output logic                  replica_rst_n,
    output logic                  spectrum_rst_n,
    output logic                  build_rst_n,
    output logic                  power_rst_n,
    output logic                  accum_rst_n,
    output logic                  peak_rst_n,
    output logic [FFT_GROUPS-1:0] forward_rst_n,
    output logic [FFT_GROUPS-1:0] inverse_rst_n,

    // Path clears
    output logic                  doppler_clear,
    output logic                  replica_clear,
    output logic                  spectrum_clear,
    output logic                  build_clear,
    output logic                  power_clear,
    output logic                  accum_clear,
    output logic                  peak_clear,
    output logic [FFT_GROUPS-1:0] forward_clear,
    output logic [FFT_GROUPS-1:0] inverse_clear,

    // Engine ports and their inner sides
    kg_if_ring_read.reader ring,
    kg_if_ring_read.ring   ring_inner,
    kg_if_codemem.client   codemem,
    kg_if_codemem.memory   codemem_inner,
    kg_if_record.source    snapshot_records,
    kg_if_record.sink      snapshot_records_inner,
    kg_if_record.source    acq_records,
    kg_if_record.sink      acq_records_inner,

    output acq_status_t status,
    input  acq_status_t status_inner,
    output logic        job_done,
    input  logic        job_done_inner,
    output logic        snapshot_load_ready,
    input  logic        snapshot_load_ready_inner,
    output logic        load_start,
    input  logic        load_start_inner,

    // Slot check
    input  acq_job_e job_kind,
    input  logic     slot_check,
    input  logic     slot_exists,
    input  logic     slot_ready,
    input  logic     code_fits,
    output logic     slot_check_done,
    output logic     slot_refused,

    // Path modes
    input  logic path_clear,
    input  logic path_draining,
    input  logic build_start,
    input  logic build_cancel,
    input  logic build_done,
    input  logic search_start,
    input  logic summary_valid,
    input  logic summary_ready,
    input  logic forward_idle,
    input  logic inverse_idle,
    input  logic replica_busy,
    output logic cache_build_begin,
    output logic cache_build_end,
    output logic search_active,
    output logic path_idle,

    kg_if_acq_frame.sink   mixed,
    kg_if_acq_frame.sink   replica,
    kg_if_acq_frame.source forward_in
);

  localparam int CHECK_DELAY = 4;
  localparam int CHECK_W = $clog2(CHECK_DELAY + 1);

  // ==========================================================================
  // Reset and clear fan-out
  // ==========================================================================

  // Every group of the engine but the job sequencer takes the core reset one
  // cycle late from a copy of its own, so no flop drives the reset of the
  // whole engine. The ports are held quiet from the first cycle of a reset
  // until that copy has cleared the logic behind them, one cycle after the
  // release.
  localparam int GROUP_DOPPLER = 0;
  localparam int GROUP_REPLICA = 1;
  localparam int GROUP_SPECTRUM = 2;
  localparam int GROUP_BUILD = 3;
  localparam int GROUP_POWER = 4;
  localparam int GROUP_ACCUM = 5;
  localparam int GROUP_PEAK = 6;
  localparam int GROUP_FORWARD = 7;
  localparam int GROUP_INVERSE = GROUP_FORWARD + FFT_GROUPS;
  localparam int GROUP_GATE = PATH_GROUPS;
  localparam int GROUP_CONTROL = PATH_GROUPS + 1;
  localparam int GROUP_CACHE = PATH_GROUPS + 2;

  if (PATH_GROUPS != GROUP_INVERSE + FFT_GROUPS || GROUPS != PATH_GROUPS + 3)
  begin : gen_group_check
    $error("kg_acq_glue: PATH_GROUPS or GROUPS does not match the groups");
  end

  logic [GROUPS-1:0] group_rst_n;
  logic              quiet;

  assign reset_clear    = !rst_n;
  assign group_rst_n    = ~reset_q;
  assign quiet          = !rst_n || reset_q[GROUP_GATE];

  assign control_rst_n  = group_rst_n[GROUP_CONTROL];
  assign cache_rst_n    = group_rst_n[GROUP_CACHE];
  assign doppler_rst_n  = group_rst_n[GROUP_DOPPLER];
  assign replica_rst_n  = group_rst_n[GROUP_REPLICA];
  assign spectrum_rst_n = group_rst_n[GROUP_SPECTRUM];
  assign build_rst_n    = group_rst_n[GROUP_BUILD];
  assign power_rst_n    = group_rst_n[GROUP_POWER];
  assign accum_rst_n    = group_rst_n[GROUP_ACCUM];
  assign peak_rst_n     = group_rst_n[GROUP_PEAK];
  assign forward_rst_n  = group_rst_n[GROUP_FORWARD+:FFT_GROUPS];
  assign inverse_rst_n  = group_rst_n[GROUP_INVERSE+:FFT_GROUPS];

  // The search path is cleared from copies of path_clear_next, which lands
  // them in the cycle of path_clear itself.
  assign doppler_clear  = path_clear_q[GROUP_DOPPLER];
  assign replica_clear  = path_clear_q[GROUP_REPLICA];
  assign spectrum_clear = path_clear_q[GROUP_SPECTRUM];
  assign build_clear    = path_clear_q[GROUP_BUILD];
  assign power_clear    = path_clear_q[GROUP_POWER];
  assign accum_clear    = path_clear_q[GROUP_ACCUM];
  assign peak_clear     = path_clear_q[GROUP_PEAK];
  assign forward_clear  = path_clear_q[GROUP_FORWARD+:FFT_GROUPS];
  assign inverse_clear  = path_clear_q[GROUP_INVERSE+:FFT_GROUPS];

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Transfers are held off while the logic behind a port clears. Responses
  // pass straight through, because the logic that asked for them is in
  // reset and drops them.
  assign ring.req_valid               = ring_inner.req_valid && !quiet;
  assign ring.req_band                = ring_inner.req_band;
  assign ring.req_word                = ring_inner.req_word;
  assign ring_inner.req_ready         = ring.req_ready && !quiet;
  assign ring_inner.rsp_valid         = ring.rsp_valid;
  assign ring_inner.rsp_data          = ring.rsp_data;

  assign codemem.req_valid            = codemem_inner.req_valid && !quiet;
  assign codemem.req_write            = codemem_inner.req_write;
  assign codemem.req_addr             = codemem_inner.req_addr;
  assign codemem.req_wdata            = codemem_inner.req_wdata;
  assign codemem_inner.req_ready      = codemem.req_ready && !quiet;
  assign codemem_inner.rsp_valid      = codemem.rsp_valid;
  assign codemem_inner.rsp_rdata      = codemem.rsp_rdata;

  assign snapshot_records.valid       = snapshot_records_inner.valid && !quiet;
  assign snapshot_records.data        = snapshot_records_inner.data;
  assign snapshot_records_inner.ready = snapshot_records.ready && !quiet;

  assign acq_records.valid            = acq_records_inner.valid && !quiet;
  assign acq_records.data             = acq_records_inner.data;
  assign acq_records_inner.ready      = acq_records.ready && !quiet;

  // Every status field resets to zero
  assign status                       = quiet ? '0 : status_inner;
  assign job_done                     = job_done_inner && !quiet;
  assign snapshot_load_ready          = snapshot_load_ready_inner && !quiet;
  assign load_start                   = load_start_inner && !quiet;

  // ==========================================================================
  // Slot check
  // ==========================================================================

  // The replica's fit flag follows the job settings three cycles late, so
  // the answer waits a few cycles after the check is asked for.
  logic [CHECK_W-1:0] check_count_q;

  always_ff @(posedge clk) begin
    if (reset_q[GROUP_CACHE]) begin
      check_count_q <= '0;
    end else if (slot_check) begin
      check_count_q <= CHECK_W'(CHECK_DELAY);
    end else if (check_count_q != '0) begin
      check_count_q <= check_count_q - 1'b1;
    end
  end

  assign slot_check_done = check_count_q == CHECK_W'(1);
  assign slot_refused    = !slot_exists ||
      ((job_kind == ACQ_JOB_SEARCH) ? !slot_ready : !code_fits);

  // ==========================================================================
  // Path modes
  // ==========================================================================

  logic build_active_q;
  logic search_active_q;

  always_ff @(posedge clk) begin
    if (reset_q[GROUP_CACHE] || path_clear) begin
      build_active_q  <= 1'b0;
      search_active_q <= 1'b0;
    end else begin
      if (build_start) begin
        build_active_q <= 1'b1;
      end else if (build_done) begin
        build_active_q <= 1'b0;
      end
      if (search_start) begin
        search_active_q <= 1'b1;
      end else if (summary_valid && summary_ready) begin
        search_active_q <= 1'b0;
      end
    end
  end

  assign search_active     = search_active_q;
  assign cache_build_begin = build_start || build_cancel;
  assign cache_build_end   = build_done && !path_draining;

  // Forward transform input, from the replica during a build
  assign forward_in.valid     = build_active_q ? replica.valid : mixed.valid;
  assign forward_in.first     = build_active_q ? replica.first : mixed.first;
  assign forward_in.last      = build_active_q ? replica.last : mixed.last;
  assign forward_in.train     = build_active_q ? replica.train : mixed.train;
  assign forward_in.size_log2 = build_active_q ? replica.size_log2 : mixed.size_log2;
  assign forward_in.tag       = build_active_q ? replica.tag : mixed.tag;
  assign forward_in.exponent  = build_active_q ? replica.exponent : mixed.exponent;
  assign forward_in.saturated = build_active_q ? replica.saturated : mixed.saturated;
  assign forward_in.sample    = build_active_q ? replica.sample : mixed.sample;

  // A stopped search or build is cleared once both transforms are empty and
  // no replica frame is left. The accumulator and peaks are cleared with
  // whatever they hold, and their results are dropped meanwhile.
  assign path_idle = forward_idle && inverse_idle && !replica_busy && !build_active_q;

endmodule
