// ============================================================================
// tb_watchdog.sv : cycle limit of a top-level test
// ============================================================================

module tb_watchdog (
    input logic clk
);

  longint unsigned limit = 4_000_000;
  longint unsigned cycles = 0;

  initial begin
    void'($value$plusargs("watchdog=%d", limit));
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles == limit) begin
      $fatal(1, "watchdog: test still running after %0d core cycles", limit);
    end
  end

endmodule
