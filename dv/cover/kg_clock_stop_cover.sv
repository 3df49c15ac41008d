// ============================================================================
// kg_clock_stop_cover.sv : cover points of the clock-stop watchdog
// ============================================================================

module kg_clock_stop_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        watch,
    input logic        sample_valid,
    input logic        sample_enable,
    input logic [23:0] stop_timeout,
    input logic [23:0] remaining,
    input logic        expired,
    input logic        clock_lost
);

  typedef enum logic [1:0] {
    STOP_SHORT          = 2'd0,
    STOP_LONG           = 2'd1,
    STOP_ENABLE_CLEARED = 2'd2
  } stop_kind_e;

  // A stop is a gap in the samples of more than half the timeout. A sample
  // ends a short one, and the watchdog ends a long one.
  logic stopped;

  assign stopped = watch && (clock_lost || remaining < (stop_timeout >> 1));

  covergroup cg_clock_stop with function sample (stop_kind_e kind);
    cp_kind: coverpoint kind {
      bins short_stop = {STOP_SHORT};
      bins long_stop = {STOP_LONG};
      bins enable_cleared = {STOP_ENABLE_CLEARED};
    }
  endgroup

  cg_clock_stop stops = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (stopped && !clock_lost && sample_valid) begin
        stops.sample(STOP_SHORT);
      end
      if (expired) begin
        stops.sample(STOP_LONG);
      end
      if (stopped && !sample_enable) begin
        stops.sample(STOP_ENABLE_CLEARED);
      end
    end
  end

endmodule
