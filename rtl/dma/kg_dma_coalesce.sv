// ============================================================================
// kg_dma_coalesce.sv : ring interrupt coalescing
// ============================================================================

module kg_dma_coalesce (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        completed,
    input  logic        clear,
    input  logic [15:0] irq_count,
    input  logic [23:0] irq_timeout,
    output logic        progress
);

  localparam int COUNT_W = 16;
  localparam int TIMER_W = 24;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;

  logic               raised_q;
  logic               timing_q;
  logic [COUNT_W-1:0] count_q;
  logic [TIMER_W-1:0] elapsed_q;
  logic               progress_q;
  logic [COUNT_W-1:0] threshold_q;
  logic [TIMER_W-1:0] timeout_q;
  logic               timeout_enable_q;
  logic               count_reached;
  logic               timeout_reached;
  logic               fire;

  // Settings are registered to keep the compares off the register unit
  always_ff @(posedge clk) begin
    threshold_q      <= (irq_count == '0) ? COUNT_W'(1) : irq_count;
    timeout_q        <= irq_timeout;
    timeout_enable_q <= irq_timeout != '0;
  end

  // Trigger
  assign count_reached   = count_q >= threshold_q;
  assign timeout_reached = timing_q && timeout_enable_q && (elapsed_q >= timeout_q);
  assign fire            = !raised_q && (count_reached || timeout_reached);
  assign progress        = progress_q;

  // A clear in the cycle of a fire loses to the fire, so the bit is set once
  // more rather than an interrupt being lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raised_q   <= 1'b0;
      timing_q   <= 1'b0;
      count_q    <= '0;
      elapsed_q  <= '0;
      progress_q <= 1'b0;
    end else begin
      progress_q <= fire;
      if (fire) begin
        raised_q <= 1'b1;
      end else if (clear) begin
        raised_q  <= 1'b0;
        timing_q  <= completed;
        count_q   <= COUNT_W'(completed);
        elapsed_q <= '0;
      end else if (!raised_q) begin
        if (completed) begin
          timing_q <= 1'b1;
          if (count_q != COUNT_MAX) begin
            count_q <= count_q + COUNT_W'(1);
          end
        end
        if (timing_q && elapsed_q != TIMER_MAX) begin
          elapsed_q <= elapsed_q + TIMER_W'(1);
        end
      end
    end
  end

endmodule
