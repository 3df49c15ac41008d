// ============================================================================
// kg_acq_fft_pkg.sv : acquisition transform internal types
// ============================================================================

package kg_acq_fft_pkg;
  import kg_pkg::*;

  // ==========================================================================
  // Frame tag
  // ==========================================================================

  // Travels beside the points of each cycle. Only saturated changes inside a
  // frame, and it is read with last.
  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic                       train;
    logic [ACQ_SIZE_W-1:0]      size_log2;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
    logic                       saturated;
  } fft_tag_t;

  typedef struct packed {
    logic                       train;
    logic [ACQ_SIZE_W-1:0]      size_log2;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
  } fft_frame_info_t;

  // ==========================================================================
  // Reset and clear groups
  // ==========================================================================

  // A transform takes a reset and a clear copy for its entry, for each pair
  // of stages and for its cross stage
  function automatic int clear_groups(input int points);
    return $clog2(points) / 2 + 2;
  endfunction

  // Groups of a delay line of the given depth, each with its own pointers,
  // input register and enable copy
  localparam int DELAY_GROUP_DEPTH = 1024;

  function automatic int delay_groups(input int depth);
    return (depth > DELAY_GROUP_DEPTH) ? depth / DELAY_GROUP_DEPTH : 1;
  endfunction

  // ==========================================================================
  // Saturation
  // ==========================================================================

  localparam int LIMIT_W = 20;

  typedef logic signed [LIMIT_W-1:0] wide_t;

  function automatic logic signed [ACQ_DATA_W-1:0] limit(input wide_t value);
    if (value > wide_t'(ACQ_DATA_MAX)) begin
      return ACQ_DATA_W'(ACQ_DATA_MAX);
    end else if (value < -wide_t'(ACQ_DATA_MAX)) begin
      return ACQ_DATA_W'(-ACQ_DATA_MAX);
    end
    return value[ACQ_DATA_W-1:0];
  endfunction

  function automatic logic limited(input wide_t value);
    return (value > wide_t'(ACQ_DATA_MAX)) || (value < -wide_t'(ACQ_DATA_MAX));
  endfunction

endpackage
