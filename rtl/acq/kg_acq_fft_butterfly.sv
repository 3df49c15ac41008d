// ============================================================================
// kg_acq_fft_butterfly.sv : radix-2 delay-feedback stage of two lanes
// ============================================================================

module kg_acq_fft_butterfly
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
#(
    parameter int POSITION_W      = 13,
    parameter int DELAY_LOG2      = 0,
    parameter int ACTIVE_MIN_LOG2 = 0,
    // Rotation at the input: 0 none, 1 by -j, 2 by +j, applied where both
    // position bits ROTATE_BIT and ROTATE_BIT - 1 are set
    parameter int ROTATE          = 0,
    parameter int ROTATE_BIT      = 1
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  logic      run_next,
    input  fft_tag_t  in_tag,
    input  acq_pair_t in_data,
    output fft_tag_t  out_tag,
    output acq_pair_t out_data
);

  localparam int DELAY = 1 << DELAY_LOG2;
  localparam int PAIR_W = $bits(acq_pair_t);

  // ==========================================================================
  // Input register and rotation
  // ==========================================================================

  fft_tag_t  stage_tag;
  acq_pair_t stage_data;
  logic      turn;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_tag <= '0;
    end else begin
      stage_tag <= in_tag;
    end
  end

  if (ROTATE != 0) begin : gen_rotate
    logic [POSITION_W-1:0] rotate_position_q;
    logic [POSITION_W-1:0] rotate_position;

    assign rotate_position = in_tag.first ? '0 : rotate_position_q;
    assign turn            = rotate_position[ROTATE_BIT] && rotate_position[ROTATE_BIT-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rotate_position_q <= '0;
      end else if (in_tag.valid) begin
        rotate_position_q <= rotate_position + 1'b1;
      end
    end
  end else begin : gen_no_rotate
    assign turn = 1'b0;
  end

  // Components never hold -32,768, so the negation is exact
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!turn) begin
        stage_data[lane] <= in_data[lane];
      end else if (ROTATE == 1) begin
        stage_data[lane].i <= in_data[lane].q;
        stage_data[lane].q <= -in_data[lane].i;
      end else begin
        stage_data[lane].i <= -in_data[lane].q;
        stage_data[lane].q <= in_data[lane].i;
      end
    end
  end

  // ==========================================================================
  // Position and mode
  // ==========================================================================

  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position;
  logic                  active_q;
  logic                  active;
  logic                  combine;

  // The mode of a frame is set from the tag at the input register, so that
  // it and the delay enable are registers. The enable fans out to every
  // pointer, input register and row of the delay line, so it is registered
  // once per group of the line. The copies carry dont_touch so that
  // synthesis keeps them apart.
  localparam int ENABLE_COPIES = kg_acq_fft_pkg::delay_groups(DELAY);

  logic                     active_next;
  (* dont_touch = "true" *)
  logic [ENABLE_COPIES-1:0] enable_q;

  assign active_next = (!clear && in_tag.valid && in_tag.first) ?
      (in_tag.size_log2 >= ACQ_SIZE_W'(ACTIVE_MIN_LOG2)) : active_q;
  assign active = active_q;
  assign position = stage_tag.first ? '0 : position_q;
  assign combine = stage_tag.valid && active && position[DELAY_LOG2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
      active_q   <= 1'b0;
      enable_q   <= '0;
    end else begin
      active_q <= active_next;
      enable_q <= {ENABLE_COPIES{run_next && active_next}};
      if (stage_tag.valid) begin
        position_q <= position + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Butterfly and feedback
  // ==========================================================================

  acq_pair_t       feedback_out;
  acq_pair_t       feedback_in;
  acq_pair_t       sum;
  acq_pair_t       difference;
  acq_pair_t       out_data_q;
  logic      [7:0] component_limited;

  // The point leaving the delay line is the earlier one of the pair
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      wide_t sum_i;
      wide_t sum_q;
      wide_t difference_i;
      wide_t difference_q;
      sum_i                       = wide_t'(feedback_out[lane].i) + wide_t'(stage_data[lane].i);
      sum_q                       = wide_t'(feedback_out[lane].q) + wide_t'(stage_data[lane].q);
      difference_i                = wide_t'(feedback_out[lane].i) - wide_t'(stage_data[lane].i);
      difference_q                = wide_t'(feedback_out[lane].q) - wide_t'(stage_data[lane].q);
      sum[lane].i                 = limit(sum_i);
      sum[lane].q                 = limit(sum_q);
      difference[lane].i          = limit(difference_i);
      difference[lane].q          = limit(difference_q);
      component_limited[4*lane]   = limited(sum_i);
      component_limited[4*lane+1] = limited(sum_q);
      component_limited[4*lane+2] = limited(difference_i);
      component_limited[4*lane+3] = limited(difference_q);
    end
  end

  assign feedback_in = combine ? difference : stage_data;

  always_ff @(posedge clk) begin
    if (!active) begin
      out_data_q <= stage_data;
    end else if (combine) begin
      out_data_q <= sum;
    end else begin
      out_data_q <= feedback_out;
    end
  end

  kg_acq_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(PAIR_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (enable_q),
      .in_data (feedback_in),
      .out_data(feedback_out)
  );

  // ==========================================================================
  // Frame tag
  // ==========================================================================

  logic     frame_limited_q;
  logic     limited_now;
  fft_tag_t marked_tag;

  assign limited_now = combine && (component_limited != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frame_limited_q <= 1'b0;
    end else if (stage_tag.valid) begin
      frame_limited_q <= stage_tag.first ? limited_now : (frame_limited_q || limited_now);
    end
  end

  always_comb begin
    marked_tag = stage_tag;
    marked_tag.saturated = stage_tag.saturated || limited_now
                         || (!stage_tag.first && frame_limited_q);
  end

  kg_acq_fft_frame_delay #(
      .DELAY(DELAY + 1)
  ) u_frame_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .long_path(active),
      .in_tag   (marked_tag),
      .out_tag  (out_tag)
  );

  assign out_data = out_data_q;

endmodule
