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
  logic [POSITION_W-1:0] position_next;
  logic                  active_q;
  logic                  active;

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
  assign position_next = stage_tag.valid ? position + 1'b1 : position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
      active_q   <= 1'b0;
      enable_q   <= '0;
    end else begin
      active_q   <= active_next;
      enable_q   <= {ENABLE_COPIES{run_next && active_next}};
      position_q <= position_next;
    end
  end

  // Combine select
  // The select is found a cycle ahead from the entering tag, so the wide
  // muxes of the feedback and output take it straight from a register. A
  // first point never combines, and the mode changes only at a first.
  localparam int COMBINE_FEEDBACK = 0;
  localparam int COMBINE_OUTPUT = 1;

  logic       combine_next;
  (* dont_touch = "true" *)
  logic [1:0] combine_q;

  assign combine_next = !clear && in_tag.valid && !in_tag.first && active_q &&
      position_next[DELAY_LOG2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine_q <= '0;
    end else begin
      combine_q <= {2{combine_next}};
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

  // Carry-select add
  // Synthesis builds ripple adders, so the upper half is added for both
  // carries while the lower half runs, which halves the chain in front of
  // the limit. A difference comes in as the complement with a carry of one.
  localparam int SPLIT_W = 8;
  localparam int UPPER_W = ACQ_DATA_W - SPLIT_W + 1;

  typedef logic signed [ACQ_DATA_W-1:0] component_t;
  typedef logic signed [UPPER_W-1:0] upper_t;

  function automatic wide_t split_add(input component_t first, input component_t second,
                                      input logic carry_in);
    logic   [SPLIT_W:0] lower;
    upper_t             upper_plain;
    upper_t             upper_carry;
    upper_t             first_upper;
    upper_t             second_upper;
    first_upper = upper_t'($signed(first[ACQ_DATA_W-1:SPLIT_W]));
    second_upper = upper_t'($signed(second[ACQ_DATA_W-1:SPLIT_W]));
    lower = {1'b0, first[SPLIT_W-1:0]} + {1'b0, second[SPLIT_W-1:0]} + (SPLIT_W + 1)'(carry_in);
    upper_plain = first_upper + second_upper;
    upper_carry = first_upper + second_upper + upper_t'(1);
    return wide_t'($signed({lower[SPLIT_W] ? upper_carry : upper_plain, lower[SPLIT_W-1:0]}));
  endfunction

  // The point leaving the delay line is the earlier one of the pair
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      wide_t sum_i;
      wide_t sum_q;
      wide_t difference_i;
      wide_t difference_q;
      sum_i                       = split_add(feedback_out[lane].i, stage_data[lane].i, 1'b0);
      sum_q                       = split_add(feedback_out[lane].q, stage_data[lane].q, 1'b0);
      difference_i                = split_add(feedback_out[lane].i, ~stage_data[lane].i, 1'b1);
      difference_q                = split_add(feedback_out[lane].q, ~stage_data[lane].q, 1'b1);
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

  assign feedback_in = combine_q[COMBINE_FEEDBACK] ? difference : stage_data;

  always_ff @(posedge clk) begin
    if (!active) begin
      out_data_q <= stage_data;
    end else if (combine_q[COMBINE_OUTPUT]) begin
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

  // The limit flags of a point are registered before they are gathered, so
  // the flag of the last point reaches the tag delay a cycle after the tag.
  // The tag delay adds it to the frame it took in the cycle before.
  logic     [7:0] point_limited_q;
  logic           earlier_limited_q;
  logic           previous_limited;
  fft_tag_t       marked_tag;

  assign previous_limited = point_limited_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      point_limited_q   <= '0;
      earlier_limited_q <= 1'b0;
    end else begin
      point_limited_q <= combine_q[COMBINE_OUTPUT] ? component_limited : '0;
      if (stage_tag.valid && stage_tag.first) begin
        earlier_limited_q <= 1'b0;
      end else begin
        earlier_limited_q <= earlier_limited_q || previous_limited;
      end
    end
  end

  always_comb begin
    marked_tag = stage_tag;
    marked_tag.saturated = stage_tag.saturated ||
        (!stage_tag.first && (earlier_limited_q || previous_limited));
  end

  kg_acq_fft_frame_delay #(
      .DELAY(DELAY + 1)
  ) u_frame_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .long_path     (active),
      .in_tag        (marked_tag),
      .late_saturated(previous_limited),
      .out_tag       (out_tag)
  );

  assign out_data = out_data_q;

endmodule
