// ============================================================================
// kg_acq_fft_frame_delay.sv : frame tag delay of a transform stage
// ============================================================================

// The delay is shorter than half a frame, so at most one first and one last
// are in flight at a time, and two countdowns replace a shift register.
module kg_acq_fft_frame_delay
  import kg_pkg::*;
  import kg_acq_fft_pkg::*;
#(
    parameter int DELAY = 2
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     clear,
    input  logic     long_path,       // DELAY cycles, else one cycle
    input  fft_tag_t in_tag,
    input  logic     late_saturated,  // for the last taken a cycle before
    output fft_tag_t out_tag
);

  localparam int TIMER_W = $clog2(DELAY + 1);

  if (DELAY < 2) begin : gen_delay_check
    $error("kg_acq_fft_frame_delay: DELAY must be 2 or more");
  end

  // ==========================================================================
  // Pending first and last
  // ==========================================================================

  logic                          first_pending_q;
  logic            [TIMER_W-1:0] first_count_q;
  fft_frame_info_t               first_info_q;
  logic                          last_pending_q;
  logic            [TIMER_W-1:0] last_count_q;
  logic                          last_saturated_q;
  logic                          last_fresh_q;
  logic                          last_saturated;
  logic                          emit_first;
  logic                          emit_last;
  logic                          take_first;
  logic                          take_last;

  assign take_first = long_path && in_tag.valid && in_tag.first;
  assign take_last = long_path && in_tag.valid && in_tag.last;
  assign emit_first = first_pending_q && (first_count_q == '0);
  assign emit_last = last_pending_q && (last_count_q == '0);

  assign last_saturated = last_saturated_q || (last_fresh_q && late_saturated);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      first_pending_q <= 1'b0;
      last_pending_q  <= 1'b0;
      last_fresh_q    <= 1'b0;
    end else begin
      last_fresh_q <= take_last;

      if (take_first) begin
        first_pending_q <= 1'b1;
      end else if (emit_first) begin
        first_pending_q <= 1'b0;
      end

      if (take_last) begin
        last_pending_q <= 1'b1;
      end else if (emit_last) begin
        last_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_count_q    <= '0;
      last_count_q     <= '0;
      first_info_q     <= '0;
      last_saturated_q <= 1'b0;
    end else begin
      if (take_first) begin
        first_count_q <= TIMER_W'(DELAY - 2);
        first_info_q <= '{
            train: in_tag.train,
            size_log2: in_tag.size_log2,
            tag: in_tag.tag,
            exponent: in_tag.exponent
        };
      end else if (first_count_q != '0) begin
        first_count_q <= first_count_q - 1'b1;
      end

      if (take_last) begin
        last_count_q     <= TIMER_W'(DELAY - 2);
        last_saturated_q <= in_tag.saturated;
      end else begin
        last_saturated_q <= last_saturated;
        if (last_count_q != '0) begin
          last_count_q <= last_count_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  fft_tag_t out_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_q <= '0;
    end else if (!long_path) begin
      out_q <= in_tag;
    end else begin
      out_q.first     <= emit_first;
      out_q.last      <= emit_last;
      out_q.valid     <= emit_first || (out_q.valid && !out_q.last);
      out_q.saturated <= emit_last && last_saturated;
      if (emit_first) begin
        out_q.train     <= first_info_q.train;
        out_q.size_log2 <= first_info_q.size_log2;
        out_q.tag       <= first_info_q.tag;
        out_q.exponent  <= first_info_q.exponent;
      end
    end
  end

  assign out_tag = out_q;

endmodule
