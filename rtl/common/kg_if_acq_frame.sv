// ============================================================================
// kg_if_acq_frame.sv : acquisition transform frame stream
// ============================================================================

// A frame of N points takes N / 2 consecutive cycles with valid set. There is
// no backpressure. Every field but saturated holds for the whole frame, and
// saturated is read with last.
interface kg_if_acq_frame;
  import kg_pkg::*;

  logic                            valid;
  logic                            first;  // cycle 0 of a frame
  logic                            last;  // cycle N / 2 - 1
  logic                            train;  // training frame
  logic      [     ACQ_SIZE_W-1:0] size_log2;
  logic      [ACQ_FRAME_TAG_W-1:0] tag;
  logic      [      ACQ_EXP_W-1:0] exponent;  // value times 2^exponent
  logic                            saturated;  // with last: some value of the frame saturated
  acq_pair_t                       sample;  // stream positions 2t and 2t + 1

  modport source(
      output valid,
      output first,
      output last,
      output train,
      output size_log2,
      output tag,
      output exponent,
      output saturated,
      output sample
  );

  modport sink(
      input valid,
      input first,
      input last,
      input train,
      input size_log2,
      input tag,
      input exponent,
      input saturated,
      input sample
  );
endinterface
