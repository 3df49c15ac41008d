// ============================================================================
// tb_dfe_halfband.sv : half-band stage against a direct-form sum
// ============================================================================

module tb_dfe_halfband;
  timeunit 1ns; timeprecision 1ps;

  import kg_pkg::*;

  localparam real CLK_PERIOD = 1.739;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int INPUTS = 30_000;
  localparam int MIN_GAP = 6;
  localparam int MAX_GAP = 9;
  localparam int MAX_REPORTS = 20;
  localparam int OUT_MAX = 8191;
  localparam int OUT_MIN = -8192;

  // Fewer saturated outputs than this per sign means the extremes were missed
  localparam int MIN_SATURATED = 50;
  localparam int MIN_BOUNDARY = 20;

  typedef struct {
    int i;
    int q;
  } pair_t;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    clear;
  logic                    phase_load;
  logic                    phase_due;
  logic                    in_valid;
  logic signed [DFE_W-1:0] in_i;
  logic signed [DFE_W-1:0] in_q;
  logic                    out_valid;
  logic signed [DFE_W-1:0] out_i;
  logic signed [DFE_W-1:0] out_q;

  always #(CLK_PERIOD / 2.0) clk = !clk;

  kg_dfe_halfband #(
      .IN_W(DFE_W)
  ) u_halfband (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .phase_load(phase_load),
      .phase_due (phase_due),
      .in_valid  (in_valid),
      .in_i      (in_i),
      .in_q      (in_q),
      .out_valid (out_valid),
      .out_i     (out_i),
      .out_q     (out_q)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL tb_dfe_halfband: watchdog after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Direct-form reference
  // ==========================================================================

  // Written from the filter equation alone: every tap multiplied out, no
  // symmetry and no shift-and-add.
  localparam int COEF[HB_TAPS] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

  pair_t expected[$];
  int    history_i[HB_TAPS];
  int    history_q[HB_TAPS];
  bit    due;
  bit    open;
  bit    reset_last = 1'b1;
  int    errors = 0;
  int    reports = 0;
  int    compared = 0;
  int    saturated_high = 0;
  int    saturated_low = 0;
  int    beyond_by_one = 0;
  int    at_limit = 0;

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $error("tb_dfe_halfband: %s", message);
    end
  endfunction

  function automatic longint floor_div(input longint value, input longint divisor);
    return (value - ((value % divisor) + divisor) % divisor) / divisor;
  endfunction

  function automatic int filter(input int history[HB_TAPS]);
    longint sum;
    longint scaled;
    sum = 0;
    for (int k = 0; k < HB_TAPS; k++) begin
      sum += longint'(COEF[k]) * history[k];
    end
    scaled = floor_div(sum + 256, 512);
    if (scaled == OUT_MAX + 1 || scaled == OUT_MIN - 1) beyond_by_one++;
    if (scaled == OUT_MAX || scaled == OUT_MIN) at_limit++;
    if (scaled > OUT_MAX) scaled = OUT_MAX;
    if (scaled < OUT_MIN) scaled = OUT_MIN;
    return int'(scaled);
  endfunction

  function automatic void forget();
    expected.delete();
    for (int k = 0; k < HB_TAPS; k++) begin
      history_i[k] = 0;
      history_q[k] = 0;
    end
  endfunction

  always @(posedge clk) begin
    pair_t want;

    if (cycle != 0 && out_valid !== 1'b0) begin
      if (out_valid !== 1'b1) begin
        fail($sformatf("out_valid is %b", out_valid));
      end else if (reset_last) begin
        fail("out_valid in reset");
      end else if (expected.size() == 0) begin
        fail("unexpected output");
      end else begin
        want = expected.pop_front();
        compared++;
        if (out_i !== DFE_W'(want.i) || out_q !== DFE_W'(want.q)) begin
          fail($sformatf("got (%0d, %0d), direct form (%0d, %0d)", out_i, out_q, want.i, want.q));
        end
        if (want.i == OUT_MAX || want.q == OUT_MAX) saturated_high++;
        if (want.i == OUT_MIN || want.q == OUT_MIN) saturated_low++;
      end
    end

    if (rst_n !== 1'b1) begin
      forget();
      open = 1'b0;
    end else if (clear) begin
      forget();
      open = 1'b0;
    end else begin
      if (phase_load) begin
        due  = phase_due;
        open = 1'b1;
      end
      if (in_valid && open) begin
        for (int k = HB_TAPS - 1; k > 0; k--) begin
          history_i[k] = history_i[k-1];
          history_q[k] = history_q[k-1];
        end
        history_i[0] = in_i;
        history_q[0] = in_q;
        if (due) begin
          expected.push_back('{filter(history_i), filter(history_q)});
        end
        due = !due;
      end
    end

    reset_last = (rst_n !== 1'b1);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int clears = 0;
  int resets = 0;

  // Extremes with the sign of the coefficient they will meet give the
  // largest sums, so random signs reach saturation often.
  function automatic int component(input int mode);
    case (mode)
      0: return $urandom_range(1) ? OUT_MAX : OUT_MIN;
      1: return int'(DFE_W'($urandom()));
      default: return $urandom_range(200) - 100;
    endcase
  endfunction

  // Boundary mode plans seven inputs at once, the first of them due to be
  // sent now, so that six inputs later the sum lands exactly on a limit or
  // one step past it. The centre tap is solved last. Plans that would need a
  // centre input out of range are dropped.
  localparam int PLAN = 7;
  localparam int CENTRE = 5;

  pair_t planned[$];
  int    plans = 0;

  function automatic int magnitude();
    return $urandom_range(OUT_MAX, 6000);
  endfunction

  // plan[m] is the input at j - (PLAN - 1) + m, which meets tap PLAN - 1 - m
  function automatic bit steer(inout int plan[PLAN], input int past[HB_TAPS], input int target);
    longint others;
    longint centre;
    others = 0;
    for (int k = 0; k < PLAN; k++) begin
      if (k != CENTRE) others += longint'(COEF[k]) * plan[PLAN-1-k];
    end
    for (int k = PLAN; k < HB_TAPS; k++) begin
      others += longint'(COEF[k]) * past[k-PLAN];
    end
    centre = -floor_div(-(longint'(target) * 512 - 256 - others), 256);
    if (centre > OUT_MAX || centre < OUT_MIN) begin
      return 1'b0;
    end
    plan[PLAN-1-CENTRE] = int'(centre);
    return 1'b1;
  endfunction

  function automatic pair_t plan_boundary();
    int plan_i [PLAN];
    int plan_q [PLAN];
    int sign_i;
    int sign_q;
    sign_i = $urandom_range(1) ? 1 : -1;
    sign_q = $urandom_range(1) ? 1 : -1;
    for (int k = 0; k < PLAN; k++) begin
      plan_i[PLAN-1-k] = (COEF[k] < 0 ? -sign_i : sign_i) * magnitude();
      plan_q[PLAN-1-k] = (COEF[k] < 0 ? -sign_q : sign_q) * magnitude();
    end
    if (steer(
            plan_i,
            history_i,
            sign_i > 0 ? OUT_MAX + $urandom_range(
                1
            ) : OUT_MIN - $urandom_range(
                1)
        ) && steer(
            plan_q,
            history_q,
            sign_q > 0 ? OUT_MAX + $urandom_range(
                1
            ) : OUT_MIN - $urandom_range(
                1)
        )) begin
      plans++;
      for (int m = 1; m < PLAN; m++) begin
        planned.push_back('{plan_i[m], plan_q[m]});
      end
    end
    return '{plan_i[0], plan_q[0]};
  endfunction

  function automatic pair_t next_input(input int mode);
    if (planned.size() != 0) begin
      return planned.pop_front();
    end
    if (mode == 3 && due) begin
      return plan_boundary();
    end
    return '{component(mode), component(mode)};
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic load_phase();
    phase_load = 1'b1;
    phase_due  = $urandom_range(1);
    @(negedge clk);
    phase_load = 1'b0;
  endtask

  initial begin
    int    mode;
    pair_t sample;

    rst_n      = 1'b0;
    clear      = 1'b0;
    phase_load = 1'b0;
    phase_due  = 1'b0;
    in_valid   = 1'b0;
    in_i       = '0;
    in_q       = '0;
    forget();
    idle(4);
    rst_n = 1'b1;
    load_phase();

    mode = 0;
    for (int n = 0; n < INPUTS; n++) begin
      if (n % 500 == 0) begin
        mode = $urandom_range(3);
      end
      sample   = next_input(mode);
      in_valid = 1'b1;
      in_i     = DFE_W'(sample.i);
      in_q     = DFE_W'(sample.q);
      @(negedge clk);
      in_valid = 1'b0;

      // Clear or reset now and then, with the pipeline still busy
      case ($urandom_range(
          999
      ))
        0: begin
          clears++;
          planned.delete();
          idle($urandom_range(4));
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
          load_phase();
        end
        1: begin
          resets++;
          planned.delete();
          idle($urandom_range(4));
          rst_n = 1'b0;
          idle($urandom_range(1, 5));
          rst_n = 1'b1;
          load_phase();
        end
        default: idle($urandom_range(MAX_GAP, MIN_GAP) - 1);
      endcase
    end

    idle(40);
    if (expected.size() != 0) begin
      fail($sformatf("%0d outputs missing at the end", expected.size()));
    end
    if (beyond_by_one < MIN_BOUNDARY || at_limit < MIN_BOUNDARY) begin
      fail($sformatf(
           "limit reached exactly %0d times and passed by one %0d times", at_limit, beyond_by_one));
    end
    if (saturated_high < MIN_SATURATED || saturated_low < MIN_SATURATED) begin
      fail($sformatf("saturation reached only %0d high and %0d low", saturated_high, saturated_low
           ));
    end

    $display(
        "tb_dfe_halfband: %0d outputs, saturated %0d high and %0d low, limit %0d, one past %0d",
        compared, saturated_high, saturated_low, at_limit, beyond_by_one);
    $display("tb_dfe_halfband: %0d boundary plans, %0d clears, %0d resets", plans, clears, resets);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_dfe_halfband: %0d errors", errors);
    end
    $display("PASS tb_dfe_halfband: %0d outputs equal the direct form", compared);
    $finish;
  end

endmodule
