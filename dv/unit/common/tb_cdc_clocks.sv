// ============================================================================
// tb_cdc_clocks.sv : two unrelated clocks at seeded periods
// ============================================================================

module tb_cdc_clocks #(
    parameter string   NAME                 = "tb",
    parameter string   FIRST                = "first",
    parameter string   SECOND               = "second",
    parameter real     SHORTEST_HALF_PERIOD = 1.0
) (
    output logic first_clk,
    output logic second_clk
);

  timeunit 1ns; timeprecision 1ps;

  realtime first_half_period;
  realtime second_half_period;

  // The second clock starts at a seeded phase against the first
  initial begin
    first_clk          = 1'b0;
    second_clk         = 1'b0;
    first_half_period  = SHORTEST_HALF_PERIOD + ($urandom_range(0, 6000) / 1000.0);
    second_half_period = SHORTEST_HALF_PERIOD + ($urandom_range(0, 6000) / 1000.0);
    $display("%s: %s period %0.3f ns, %s period %0.3f ns", NAME, FIRST, 2 * first_half_period,
             SECOND, 2 * second_half_period);
    fork
      forever #(first_half_period) first_clk = !first_clk;
      begin
        #($urandom_range(0, 3000) / 1000.0);
        forever #(second_half_period) second_clk = !second_clk;
      end
    join_none
  end

endmodule
