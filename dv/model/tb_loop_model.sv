// ============================================================================
// tb_loop_model.sv : loop model arctangent against double atan2
// ============================================================================

module tb_loop_model;
  `include "top_loop_dpi.svh"

  localparam real ATAN_LIMIT_CYCLES = 1.0 / 4096.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam real CORDIC_GAIN = 1.6467602581210654;
  localparam int RANDOM_PAIRS = 200_000;
  localparam int PER_OCTANT_MIN = 1000;

  real         worst = 0.0;
  real         octant_worst[8];
  int unsigned octant_count[8];
  int          worst_x;
  int          worst_y;
  real         gain_low = 1.0e9;
  real         gain_high = 0.0;
  int unsigned pairs = 0;

  // ==========================================================================
  // One pair
  // ==========================================================================

  function automatic int octant_of(input int x, input int y);
    real angle = $atan2(real'(y), real'(x));

    if (angle < 0.0) angle += TWO_PI;
    return int'($floor(angle / (TWO_PI / 8.0))) % 8;
  endfunction

  function automatic void check_pair(input int x, input int y);
    longint magnitude;
    int phase;
    real error;
    real exact;
    logic [2:0] octant;

    if (x == 0 && y == 0) begin
      phase = kgl_cordic_vector(x, y, magnitude);
      if (phase != 0 || magnitude != 0) $error("(0, 0) gives phase %0d magnitude %0d", phase, magnitude);
      return;
    end
    phase = kgl_cordic_vector(x, y, magnitude);
    exact = $atan2(real'(y), real'(x)) / TWO_PI;
    error = real'(phase) / 65536.0 - exact;
    error = error - $floor(error + 0.5);
    if (error < 0.0) error = -error;

    octant = 3'(octant_of(x, y));
    octant_count[octant]++;
    if (error > octant_worst[octant]) octant_worst[octant] = error;
    if (error > worst) begin
      worst   = error;
      worst_x = x;
      worst_y = y;
    end
    // Gain over pairs whose magnitude rounds to many bits
    exact = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
    if (exact >= 65536.0) begin
      exact = real'(magnitude) / (exact * CORDIC_GAIN);
      if (exact < gain_low) gain_low = exact;
      if (exact > gain_high) gain_high = exact;
    end
    pairs++;
  endfunction

  // Full-scale pair at an angle in cycles
  function automatic void check_angle(input real cycles, input real radius);
    real x = radius * $cos(TWO_PI * cycles);
    real y = radius * $sin(TWO_PI * cycles);

    check_pair(int'($rtoi(x)), int'($rtoi(y)));
  endfunction

  // ==========================================================================
  // Sweep
  // ==========================================================================

  initial begin
    static int extremes[] = '{1, 2, 3, 7, 255, 32767, 32768, 65535, 1 << 20, 32'h7FFF_FFFF};
    static real linear_worst = 0.0;
    static int errors = 0;

    // Axes and diagonals, small to full scale, both signs
    foreach (extremes[k]) begin
      automatic int a = extremes[k];

      check_pair(a, 0);
      check_pair(-a, 0);
      check_pair(0, a);
      check_pair(0, -a);
      check_pair(a, a);
      check_pair(-a, a);
      check_pair(a, -a);
      check_pair(-a, -a);
    end
    check_pair(32'h8000_0000, 0);
    check_pair(0, 32'h8000_0000);
    check_pair(32'h8000_0000, 32'h8000_0000);
    check_pair(32'h8000_0000, 32'h7FFF_FFFF);
    check_pair(32'h7FFF_FFFF, 32'h8000_0000);

    // Every small pair
    for (int x = -40; x <= 40; x++) begin
      for (int y = -40; y <= 40; y++) check_pair(x, y);
    end

    // Each octant at full scale, at mid scale and near its edges
    for (int octant = 0; octant < 8; octant++) begin
      for (int step = 0; step <= 256; step++) begin
        automatic real cycles = (real'(octant) + real'(step) / 256.0) / 8.0;

        check_angle(cycles, 2147483647.0);
        check_angle(cycles, 1.0e5);
        check_angle(cycles + 1.0e-9, 2147483647.0);
        check_angle(cycles - 1.0e-9, 2147483647.0);
      end
    end

    // Random pairs at random scales
    for (int n = 0; n < RANDOM_PAIRS; n++) begin
      automatic int x = $signed($urandom) >>> $urandom_range(31);
      automatic int y = $signed($urandom) >>> $urandom_range(31);

      check_pair(x, y);
    end

    // Linear mode against the quotient, reported only
    for (int n = 0; n < 20_000; n++) begin
      automatic longint x = longint'({$urandom, $urandom} >> $urandom_range(63, 29));
      automatic longint y = (x == 0) ? 0 : longint'({$urandom, $urandom} % x) * (($urandom_range(1) == 1) ? 1 : -1);
      automatic int q = kgl_cordic_linear(y, x);
      automatic real exact = (x == 0) ? 0.0 : 32768.0 * real'(y) / real'(x);
      real error;

      if (exact > 32767.0) exact = 32767.0;
      if (exact < -32767.0) exact = -32767.0;
      error = real'(q) - exact;
      if (error < 0.0) error = -error;
      if (error > linear_worst) linear_worst = error;
    end

    // ========================================================================
    // Result
    // ========================================================================

    for (int octant = 0; octant < 8; octant++) begin
      $display("tb_loop_model: octant %0d: %0d pairs, worst %.3e cycle", octant, octant_count[octant],
               octant_worst[octant]);
      if (octant_count[octant] < PER_OCTANT_MIN) begin
        $error("octant %0d had only %0d pairs", octant, octant_count[octant]);
        errors++;
      end
    end
    $display("tb_loop_model: CORDIC gain from %.6f to %.6f of %.5f", gain_low * CORDIC_GAIN,
             gain_high * CORDIC_GAIN, CORDIC_GAIN);
    $display("tb_loop_model: linear quotient worst %.2f units of 2^-15", linear_worst);
    $display(
        "tb_loop_model: arctangent (make test, loop_atan_accuracy): worst %.3e cycle = 2^%.2f over %0d pairs at (%0d, %0d), limit 2^-12",
        worst, $ln(worst) / $ln(2.0), pairs, worst_x, worst_y);
    if (worst > ATAN_LIMIT_CYCLES) begin
      $error("arctangent error %.3e cycle above 2^-12", worst);
      errors++;
    end
    if (errors == 0) $display("tb_loop_model: loop_atan_accuracy PASSED");
    else $error("tb_loop_model: loop_atan_accuracy FAILED");
    $finish;
  end

endmodule
