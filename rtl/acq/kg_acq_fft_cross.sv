// ============================================================================
// kg_acq_fft_cross.sv : butterfly across the two lanes
// ============================================================================

module kg_acq_fft_cross
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  fft_tag_t  in_tag,
    input  acq_pair_t in_data,
    output fft_tag_t  out_tag,
    output acq_pair_t out_data
);

  acq_pair_t       combined;
  logic      [3:0] component_limited;

  always_comb begin
    wide_t sum_i;
    wide_t sum_q;
    wide_t difference_i;
    wide_t difference_q;
    sum_i                = wide_t'(in_data[0].i) + wide_t'(in_data[1].i);
    sum_q                = wide_t'(in_data[0].q) + wide_t'(in_data[1].q);
    difference_i         = wide_t'(in_data[0].i) - wide_t'(in_data[1].i);
    difference_q         = wide_t'(in_data[0].q) - wide_t'(in_data[1].q);
    combined[0].i        = limit(sum_i);
    combined[0].q        = limit(sum_q);
    combined[1].i        = limit(difference_i);
    combined[1].q        = limit(difference_q);
    component_limited[0] = limited(sum_i);
    component_limited[1] = limited(sum_q);
    component_limited[2] = limited(difference_i);
    component_limited[3] = limited(difference_q);
  end

  fft_tag_t  out_q;
  acq_pair_t out_data_q;
  logic      frame_limited_q;
  logic      limited_now;

  assign limited_now = in_tag.valid && (component_limited != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_q           <= '0;
      frame_limited_q <= 1'b0;
    end else begin
      out_q <= in_tag;
      if (in_tag.valid) begin
        frame_limited_q <= in_tag.first ? limited_now : (frame_limited_q || limited_now);
        out_q.saturated <= in_tag.saturated || limited_now || (!in_tag.first && frame_limited_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= combined;
  end

  assign out_tag  = out_q;
  assign out_data = out_data_q;

endmodule
