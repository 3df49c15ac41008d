// ============================================================================
// kg_acq_fft_entry.sv : frame entry and occupancy of a transform
// ============================================================================

module kg_acq_fft_entry
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
           kg_if_acq_frame.sink in,
    input  logic                leaving,   // last cycle of a frame at the output
    output fft_tag_t            out_tag,
    output acq_pair_t           out_data,
    output logic                idle,
    output logic                run_next   // a frame is in the transform next cycle
);

  localparam int FRAMES_W = 3;

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  // A frame is taken from its first cycle on, so the tail of a frame cut by
  // clear is ignored.
  logic in_frame_q;
  logic accept;

  assign accept = in.valid && !clear && (in.first || in_frame_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_frame_q <= 1'b0;
    end else if (accept) begin
      in_frame_q <= !in.last;
    end
  end

  fft_tag_t  tag_q;
  acq_pair_t data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_q <= '0;
    end else begin
      tag_q.valid     <= accept;
      tag_q.first     <= accept && in.first;
      tag_q.last      <= accept && in.last;
      tag_q.train     <= in.train;
      tag_q.size_log2 <= in.size_log2;
      tag_q.tag       <= in.tag;
      tag_q.exponent  <= in.exponent;
      tag_q.saturated <= accept && in.last && in.saturated;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= in.sample;
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic [FRAMES_W-1:0] frames_q;
  logic [FRAMES_W-1:0] frames_next;

  assign frames_next = frames_q + FRAMES_W'(accept && in.first) - FRAMES_W'(leaving);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frames_q <= '0;
    end else begin
      frames_q <= frames_next;
    end
  end

  assign out_tag  = tag_q;
  assign out_data = data_q;
  assign idle     = (frames_q == '0);
  assign run_next = !clear && (frames_next != '0);

endmodule
