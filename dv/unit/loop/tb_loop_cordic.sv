// ============================================================================
// tb_loop_cordic.sv : CORDIC arctangent, magnitude and division sweep
// ============================================================================

module tb_loop_cordic;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;
  import kg_loop_pkg::*;

  localparam int CYCLE_BUDGET = 400000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real LIMIT = 1.0 / 4096.0;

  import "DPI-C" function void lref_vector(
    input longint x,
    input longint y,
    output int phase,
    output longint magnitude
  );
  import "DPI-C" function int lref_divide(
    input longint y,
    input longint x
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.87 clk = !clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                          in_valid;
  logic                          in_linear;
  cordic_tag_e                   in_tag;
  logic signed [   CORDIC_W-1:0] in_x;
  logic signed [   CORDIC_W-1:0] in_y;
  logic                          out_valid;
  cordic_tag_e                   out_tag;
  logic signed [    PHASE_W-1:0] out_phase;
  logic        [MAGNITUDE_W-1:0] out_magnitude;
  logic signed [           15:0] out_quotient;

  kg_loop_cordic dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_linear    (in_linear),
      .in_tag       (in_tag),
      .in_x         (in_x),
      .in_y         (in_y),
      .out_valid    (out_valid),
      .out_tag      (out_tag),
      .out_phase    (out_phase),
      .out_magnitude(out_magnitude),
      .out_quotient (out_quotient)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  typedef struct {
    logic   linear;
    longint x;
    longint y;
  } request_t;

  request_t sent          [$];
  int       vectors = 0;
  int       divisions = 0;
  int       errors = 0;
  real      worst = 0.0;
  longint   worst_x = 0;
  longint   worst_y = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      request_t request;
      int       phase;
      longint   magnitude;
      int       quotient;
      real      error;

      if (sent.size() == 0) begin
        $error("tb_loop_cordic: result without a request");
        errors++;
      end else begin
        request = sent.pop_front();
        if (request.linear) begin
          quotient = lref_divide(request.y, request.x);
          divisions++;
          if (out_quotient !== 16'(quotient)) begin
            $error("tb_loop_cordic: %0d / %0d gave %0d, expected %0d", request.y, request.x,
                   out_quotient, quotient);
            errors++;
          end
        end else begin
          lref_vector(request.x, request.y, phase, magnitude);
          vectors++;
          if (out_phase !== 16'(phase) || out_magnitude !== MAGNITUDE_W'(magnitude)) begin
            $error("tb_loop_cordic: (%0d, %0d) gave phase %0d magnitude %0d, expected %0d %0d",
                   request.x, request.y, out_phase, out_magnitude, phase, magnitude);
            errors++;
          end
          if (request.x != 0 || request.y != 0) begin
            error = real'(out_phase) / 65536.0 -
                $atan2(real'(request.y), real'(request.x)) / TWO_PI;
            error = error - $floor(error + 0.5);
            if (error < 0) error = -error;
            if (error > worst) begin
              worst   = error;
              worst_x = request.x;
              worst_y = request.y;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Requests are queued by the stimulus and driven one a cycle by a clocked
  // process.
  request_t waiting[$];

  task automatic send(input logic linear, input longint x, input longint y);
    request_t request;
    request.linear = linear;
    request.x      = x;
    request.y      = y;
    waiting.push_back(request);
  endtask

  always @(posedge clk) begin
    in_valid <= 1'b0;
    if (rst_n && waiting.size() != 0) begin
      request_t request;
      request = waiting.pop_front();
      sent.push_back(request);
      in_valid  <= 1'b1;
      in_linear <= request.linear;
      in_tag    <= request.linear ? DIVIDE : VECTOR_P;
      in_x      <= CORDIC_W'(request.x);
      in_y      <= CORDIC_W'(request.y);
    end
  end

  function automatic longint clip(input real value);
    if (value > 2147483647.0) return 64'sd2147483647;
    if (value < -2147483648.0) return -64'sd2147483648;
    return longint'(value);
  endfunction

  task automatic send_polar(input real magnitude, input real angle);
    send(1'b0, clip(magnitude * $cos(angle)), clip(magnitude * $sin(angle)));
  endtask

  longint axis[$] = '{1, 2, 3, 7, 1000, 65535, 65536, 1 << 30, 64'sd2147483647};

  initial begin
    real magnitude;
    real angle;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Axes and the most negative inputs
    foreach (axis[index]) begin
      send(1'b0, axis[index], 0);
      send(1'b0, -axis[index], 0);
      send(1'b0, 0, axis[index]);
      send(1'b0, 0, -axis[index]);
    end
    send(1'b0, -64'sd2147483648, 0);
    send(1'b0, 0, -64'sd2147483648);
    send(1'b0, -64'sd2147483648, -64'sd2147483648);
    send(1'b0, -64'sd2147483648, 64'sd2147483647);
    send(1'b0, 64'sd2147483647, -64'sd2147483648);
    send(1'b0, 0, 0);

    // Every small vector
    for (int x = -24; x <= 24; x++) begin
      for (int y = -24; y <= 24; y++) begin
        send(1'b0, x, y);
      end
    end

    // Every octant at its edges and inside, small to full scale
    for (int octant = 0; octant < 8; octant++) begin
      for (int part = 0; part <= 16; part++) begin
        angle = TWO_PI * (real'(octant) + real'(part) / 16.0) / 8.0;
        for (int scale = 0; scale <= 31; scale++) begin
          magnitude = 2.0 ** scale * 1.37;
          send_polar(magnitude, angle);
        end
        send_polar(2147483647.0, angle);
      end
    end

    // Random angles and magnitudes
    repeat (20000) begin
      angle     = TWO_PI * real'($urandom) / 4294967296.0;
      magnitude = 2.0 ** (31.5 * real'($urandom) / 4294967296.0);
      send_polar(magnitude, angle);
    end

    // Divisions of the early-minus-late discriminator
    send(1'b1, 0, 0);
    send(1'b1, 5, 5);
    send(1'b1, 5, -5);
    send(1'b1, 64'sd34359738367, 64'sd34359738367);
    send(1'b1, 64'sd34359738367, -64'sd34359738367);
    repeat (5000) begin
      longint x;
      longint y;
      x = longint'({$urandom, $urandom}) & ((64'sd1 << ($urandom_range(35, 1))) - 1);
      y = longint'($floor(real'(x) * real'($urandom) / 4294967296.0));
      if ($urandom_range(1, 0) == 1) y = -y;
      send(1'b1, x, y);
    end

    wait (waiting.size() == 0);
    repeat (CORDIC_LATENCY + 4) @(posedge clk);

    if (sent.size() != 0) begin
      $error("tb_loop_cordic: %0d requests without a result", sent.size());
      errors++;
    end
    $display(
        "tb_loop_cordic: worst arctangent error %.3e cycle (%.4f of 2^-12) at (%0d, %0d) over %0d vectors",
        worst, worst / LIMIT, worst_x, worst_y, vectors);
    $display("tb_loop_cordic: %0d divisions", divisions);
    if (worst > LIMIT) begin
      $error("tb_loop_cordic: arctangent error above 2^-12 cycle");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_loop_cordic: FAILED with %0d errors", errors);
    end
    $display("tb_loop_cordic: PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_BUDGET) @(posedge clk);
    $fatal(1, "tb_loop_cordic: watchdog after %0d cycles", CYCLE_BUDGET);
  end

endmodule
