// ============================================================================
// kg_acq_fft_checker.sv : transform framing, order and latency assertions
// ============================================================================

module kg_acq_fft_checker
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = 16384,
    parameter int LATENCY_SLACK  = 160
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       idle,
    input logic                       in_valid,
    input logic                       in_first,
    input logic                       in_last,
    input logic                       in_train,
    input logic [     ACQ_SIZE_W-1:0] in_size_log2,
    input logic [ACQ_FRAME_TAG_W-1:0] in_tag,
    input logic [      ACQ_EXP_W-1:0] in_exponent,
    input logic                       out_valid,
    input logic                       out_first,
    input logic                       out_last,
    input logic                       out_train,
    input logic [     ACQ_SIZE_W-1:0] out_size_log2,
    input logic [ACQ_FRAME_TAG_W-1:0] out_tag,
    input logic [      ACQ_EXP_W-1:0] out_exponent
);

  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int POSITION_W = LOG2_MAX - 1;
  localparam int SHIFT_SUM_MAX = ACQ_SHIFT_MAX * (LOG2_MAX / 2 + 1);
  localparam int DEPTH = 4;
  localparam int TIME_W = 16;

  // A clear empties the transform at the next edge, so an attempt that
  // spans that edge is dropped as well.
  logic clear_q;
  logic clearing;

  always_ff @(posedge clk) begin
    clear_q <= clear;
  end

  assign clearing = clear || clear_q;

  // ==========================================================================
  // Input framing
  // ==========================================================================

  logic                  in_frame_q;
  logic [POSITION_W-1:0] in_count_q;
  logic [ACQ_SIZE_W-1:0] in_size_q;
  logic [ACQ_SIZE_W-1:0] last_size_q;
  logic                  need_train_q;
  logic                  accept_first;

  assign accept_first = in_valid && in_first && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      in_count_q   <= '0;
      in_size_q    <= '0;
      last_size_q  <= '0;
      need_train_q <= 1'b1;
    end else begin
      if (in_valid) begin
        in_frame_q <= !in_last;
        in_count_q <= in_first ? POSITION_W'(1) : in_count_q + 1'b1;
        if (in_first) begin
          in_size_q <= in_size_log2;
        end
      end
      if (clear) begin
        need_train_q <= 1'b1;
      end else if (accept_first) begin
        need_train_q <= 1'b0;
        last_size_q  <= in_size_log2;
      end
    end
  end

  a_in_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_first == !in_frame_q))
  else $error("kg_acq_fft_checker: input frame starts inside a frame or without first");

  a_in_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |=> in_valid)
  else $error("kg_acq_fft_checker: gap inside an input frame");

  a_in_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_first |-> in_size_log2 >= ACQ_SIZE_W'(ACQ_LOG2_MIN)
                             && in_size_log2 <= ACQ_SIZE_W'(LOG2_MAX))
  else $error("kg_acq_fft_checker: frame size out of range");

  a_in_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last && !in_first |->
      in_count_q == POSITION_W'((1 << (in_size_q - 1)) - 1))
  else $error("kg_acq_fft_checker: input frame of the wrong length");

  a_in_size_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> in_size_log2 == in_size_q)
  else $error("kg_acq_fft_checker: frame size changes inside a frame");

  a_in_train_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first && (need_train_q || in_size_log2 != last_size_q) |-> in_train)
  else
    $error("kg_acq_fft_checker: first frame after a reset, clear or size change is not training");

  a_in_size_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first && !need_train_q && in_size_log2 != last_size_q |-> idle)
  else $error("kg_acq_fft_checker: frame of a new size enters a busy transform");

  // ==========================================================================
  // Frames in flight
  // ==========================================================================

  typedef struct packed {
    logic                       train;
    logic [ACQ_SIZE_W-1:0]      size_log2;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
    logic [TIME_W-1:0]          time_in;
  } entry_t;

  entry_t                   entry_q [DEPTH];
  logic   [$clog2(DEPTH):0] count_q;
  logic   [     TIME_W-1:0] time_q;
  entry_t                   head;
  logic                     push;
  logic                     pop;
  logic   [     TIME_W-1:0] waited;

  assign push   = accept_first;
  assign pop    = out_valid && out_first && (count_q != '0);
  assign head   = entry_q[0];
  assign waited = time_q - head.time_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      if (pop) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          entry_q[i] <= entry_q[i+1];
        end
      end
      if (push && count_q < DEPTH) begin
        entry_q[int'(count_q)-int'(pop)] <= '{
            train: in_train,
            size_log2: in_size_log2,
            tag: in_tag,
            exponent: in_exponent,
            time_in: time_q
        };
      end
      count_q <= count_q + (push ? 1'b1 : 1'b0) - (pop ? 1'b1 : 1'b0);
    end
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < DEPTH)
  else $error("kg_acq_fft_checker: more than %0d frames in the transform", DEPTH);

  a_out_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid && out_first |-> count_q != '0)
  else $error("kg_acq_fft_checker: frame leaves that did not enter");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid && out_first && count_q != '0 |->
      out_tag == head.tag && out_train == head.train && out_size_log2 == head.size_log2)
  else $error("kg_acq_fft_checker: frame leaves out of order");

  a_out_exponent :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid && out_first && count_q != '0 |->
      out_exponent >= head.exponent
      && (out_exponent - head.exponent) <= ACQ_EXP_W'(SHIFT_SUM_MAX))
  else $error("kg_acq_fft_checker: output exponent outside the shifts of the frame");

  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      count_q != '0 |->
      waited <= TIME_W'((1 << (head.size_log2 - 1)) + LATENCY_SLACK))
  else $error("kg_acq_fft_checker: frame stays longer than N / 2 + %0d cycles", LATENCY_SLACK);

  // ==========================================================================
  // Output framing
  // ==========================================================================

  logic                  out_frame_q;
  logic [POSITION_W-1:0] out_count_q;
  logic [ACQ_SIZE_W-1:0] out_size_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_frame_q <= 1'b0;
      out_count_q <= '0;
      out_size_q  <= '0;
    end else if (out_valid) begin
      out_frame_q <= !out_last;
      out_count_q <= out_first ? POSITION_W'(1) : out_count_q + 1'b1;
      if (out_first) begin
        out_size_q <= out_size_log2;
      end
    end
  end

  a_out_start :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid |-> (out_first == !out_frame_q))
  else $error("kg_acq_fft_checker: output frame starts inside a frame or without first");

  a_out_gapless :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid && !out_last |=> out_valid)
  else $error("kg_acq_fft_checker: gap inside an output frame");

  a_out_length :
  assert property (@(posedge clk) disable iff (!rst_n || clearing)
      out_valid && out_last && !out_first |->
      out_count_q == POSITION_W'((1 << (out_size_q - 1)) - 1))
  else $error("kg_acq_fft_checker: output frame of the wrong length");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !out_valid && count_q == '0)
  else $error("kg_acq_fft_checker: idle with a frame in the transform");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_last ##1 out_valid && out_first);

  c_size_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept_first && !need_train_q && in_size_log2 != last_size_q);

endmodule
