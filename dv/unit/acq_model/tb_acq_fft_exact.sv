// ============================================================================
// tb_acq_fft_exact.sv : transforms against the model, bit for bit
// ============================================================================

module tb_acq_fft_exact;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;
  import kg_acq_dpi::*;

  parameter int FFT_MAX_POINTS = 16384;

  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int SLOTS = 8;
  localparam int CYCLE_BUDGET = 4_000_000;
  localparam int ERRORS_SHOWN = 40;
  localparam string TB_NAME = "tb_acq_fft_exact";
  localparam int MISMATCHES_SHOWN = 8;

  `include "tb_acq_fft_common.svh"

  // ==========================================================================
  // Frames in flight
  // ==========================================================================

  // Input points of each frame in natural order (x(n) forward, Y(k) inverse),
  // kept in a ring of slots per side until the frame leaves
  int slot_i[2][SLOTS][FFT_MAX_POINTS];
  int slot_q[2][SLOTS][FFT_MAX_POINTS];

  typedef struct {
    int slot;
    int log2;
    bit train;
    int exponent;
    bit saturated;
    int tag;
  } frame_t;

  frame_t expected       [2]           [$];
  int     next_slot      [2] = '{0, 0};
  int     next_tag = 0;


  function automatic int clip(input real value);
    if (value > real'(ACQ_DATA_MAX)) return ACQ_DATA_MAX;
    if (value < -real'(ACQ_DATA_MAX)) return -ACQ_DATA_MAX;
    return int'(value);
  endfunction

  function automatic int uniform(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // Points of one frame into a slot: noise or a tone (three in eight each),
  // a few impulses or full-scale noise, at a random level of 2^5 to 2^14
  function automatic void make_frame(input int side, input int slot, input int log2);
    int  points = 1 << log2;
    int  draw = $urandom_range(7);
    int  kind = (draw < 3) ? 0 : (draw < 6) ? 1 : draw - 4;
    int  level = (1 << $urandom_range(14, 5)) - 1;
    real cycles = real'($urandom_range(points - 1)) + real'($urandom_range(999)) / 1000.0;
    real phase = real'($urandom_range(6283)) / 1000.0;
    real pi = 3.14159265358979323846;

    for (int n = 0; n < points; n++) begin
      case (kind)
        0: begin
          slot_i[side][slot][n] = uniform(level);
          slot_q[side][slot][n] = uniform(level);
        end
        1: begin
          real angle = 2.0 * pi * cycles * real'(n) / real'(points) + phase;
          slot_i[side][slot][n] = clip(real'(level) * $cos(angle));
          slot_q[side][slot][n] = clip(real'(level) * $sin(angle));
        end
        2: begin
          slot_i[side][slot][n] = 0;
          slot_q[side][slot][n] = 0;
        end
        default: begin
          slot_i[side][slot][n] = uniform(ACQ_DATA_MAX);
          slot_q[side][slot][n] = uniform(ACQ_DATA_MAX);
        end
      endcase
    end
    if (kind == 2) begin
      for (int k = 0; k < 1 + $urandom_range(3); k++) begin
        int n = $urandom_range(points - 1);
        slot_i[side][slot][n] = uniform(level);
        slot_q[side][slot][n] = uniform(level);
      end
    end
  endfunction

  // Inputs change on the falling edge
  task automatic send(input int side, input bit train, input int exponent);
    int half = 1 << (size_log2 - 1);
    int slot = next_slot[side];
    frame_t item;

    next_slot[side] = (slot + 1) % SLOTS;
    make_frame(side, slot, size_log2);
    item.slot      = slot;
    item.log2      = size_log2;
    item.train     = train;
    item.exponent  = exponent;
    item.saturated = 1'b0;
    item.tag       = next_tag % 256;
    next_tag++;
    expected[side].push_back(item);

    for (int t = 0; t < half; t++) begin
      drive_t word;
      int first_point = (side != 0) ? reverse_bits(t, size_log2 - 1) : 2 * t;
      int second_point = (side != 0) ? first_point + half : 2 * t + 1;

      word.valid       = 1'b1;
      word.first       = (t == 0);
      word.last        = (t == half - 1);
      word.train       = train;
      word.size_log2   = ACQ_SIZE_W'(size_log2);
      word.tag         = ACQ_FRAME_TAG_W'(item.tag);
      word.exponent    = ACQ_EXP_W'(exponent);
      word.sample[0].i = ACQ_DATA_W'(slot_i[side][slot][first_point]);
      word.sample[0].q = ACQ_DATA_W'(slot_q[side][slot][first_point]);
      word.sample[1].i = ACQ_DATA_W'(slot_i[side][slot][second_point]);
      word.sample[1].q = ACQ_DATA_W'(slot_q[side][slot][second_point]);
      if (side == 1) inverse_drive <= word;
      else forward_drive <= word;
      @(negedge clk);
    end
  endtask

  task automatic stop(input int side);
    if (side == 1) inverse_drive <= '0;
    else forward_drive <= '0;
  endtask

  // ==========================================================================
  // Monitors and model
  // ==========================================================================

  int out_i[2][FFT_MAX_POINTS];
  int out_q[2][FFT_MAX_POINTS];
  int cycle_in_frame[2] = '{0, 0};
  int frames_compared[2] = '{0, 0};
  int frames_saturated[2] = '{0, 0};
  int frames_wrong[2] = '{0, 0};
  int shift_count[3] = '{0, 0, 0};

  int model_in_i[KGA_POINTS_MAX];
  int model_in_q[KGA_POINTS_MAX];
  int model_out_i[KGA_POINTS_MAX];
  int model_out_q[KGA_POINTS_MAX];

  task automatic capture(input int side, input acq_pair_t sample);
    int half = 1 << (size_log2 - 1);
    int t = cycle_in_frame[side];
    int first_point = (side != 0) ? 2 * t : reverse_bits(t, size_log2 - 1);
    int second_point = (side != 0) ? 2 * t + 1 : first_point + half;

    out_i[side][first_point]  = int'(sample[0].i);
    out_q[side][first_point]  = int'(sample[0].q);
    out_i[side][second_point] = int'(sample[1].i);
    out_q[side][second_point] = int'(sample[1].q);
    cycle_in_frame[side]      = t + 1;
  endtask

  // Runs the frame through the model and compares every point, the exponent
  // and the flags. A chained forward frame is queued for the inverse side.
  task automatic compare(input int side, input int exponent, input bit saturated, input bit train,
                         input int tag);
    string name = (side != 0) ? "inverse" : "forward";
    frame_t item;
    int points;
    int model_exponent;
    int model_saturated;
    int shifts[8];
    int wrong = 0;

    if (expected[side].size() == 0) begin
      fail($sformatf("%s: frame out that was not sent", name));
      return;
    end
    item   = expected[side].pop_front();
    points = 1 << item.log2;
    for (int n = 0; n < points; n++) begin
      model_in_i[n] = slot_i[side][item.slot][n];
      model_in_q[n] = slot_q[side][item.slot][n];
    end
    model_exponent = kgm_acq_fft(
        side,
        item.log2,
        int'(item.train),
        item.exponent,
        model_in_i,
        model_in_q,
        model_out_i,
        model_out_q,
        model_saturated,
        shifts
    );
    model_saturated = model_saturated | int'(item.saturated);

    if (tag != item.tag || train != item.train) begin
      fail($sformatf(
           "%s: frame tag %0d train %0d out, tag %0d train %0d sent",
           name,
           tag,
           train,
           item.tag,
           item.train
           ));
    end
    if (exponent != model_exponent) begin
      fail($sformatf(
           "%s N=%0d tag %0d: exponent %0d, model %0d", name, points, tag, exponent, model_exponent
           ));
      wrong++;
    end
    if (int'(saturated) != model_saturated) begin
      fail($sformatf(
           "%s N=%0d tag %0d: saturated %0d, model %0d",
           name,
           points,
           tag,
           saturated,
           model_saturated
           ));
      wrong++;
    end
    for (int k = 0; k < points; k++) begin
      if (out_i[side][k] != model_out_i[k] || out_q[side][k] != model_out_q[k]) begin
        if (wrong < MISMATCHES_SHOWN) begin
          fail($sformatf(
               "%s N=%0d tag %0d point %0d: (%0d, %0d), model (%0d, %0d)",
               name,
               points,
               tag,
               k,
               out_i[side][k],
               out_q[side][k],
               model_out_i[k],
               model_out_q[k]
               ));
        end
        wrong++;
      end
    end

    frames_compared[side]++;
    if (saturated) frames_saturated[side]++;
    if (wrong != 0) frames_wrong[side]++;
    for (int s = 0; s < item.log2 / 2 + 1; s++) shift_count[shifts[s]]++;
    $display("tb_acq_fft_exact: %s N=%0d tag %0d%s exponent %0d -> %0d%s, %0d differences", name,
             points, tag, train ? " train" : "", item.exponent, exponent,
             saturated ? " saturated" : "", wrong);

    if (side == 0 && chain) begin
      frame_t next = item;
      next.slot      = next_slot[1];
      next.exponent  = exponent;
      next.saturated = saturated;
      next_slot[1]   = (next_slot[1] + 1) % SLOTS;
      for (int k = 0; k < points; k++) begin
        slot_i[1][next.slot][k] = out_i[0][k];
        slot_q[1][next.slot][k] = out_q[0][k];
      end
      expected[1].push_back(next);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && forward_out.valid) begin
      if (forward_out.first) cycle_in_frame[0] = 0;
      capture(0, forward_out.sample);
      if (forward_out.last) begin
        compare(0, int'(forward_out.exponent), forward_out.saturated, forward_out.train,
                int'(forward_out.tag));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && inverse_out.valid) begin
      if (inverse_out.first) cycle_in_frame[1] = 0;
      capture(1, inverse_out.sample);
      if (inverse_out.last) begin
        compare(1, int'(inverse_out.exponent), inverse_out.saturated, inverse_out.train,
                int'(inverse_out.tag));
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic bit nothing_expected();
    return expected[0].size() == 0 && expected[1].size() == 0;
  endfunction

  // Input exponents up to 12 keep every output exponent far below 256
  function automatic int random_exponent();
    return $urandom_range(12);
  endfunction

  // Training frame, then frames of random kind and level on both sides at once
  task automatic run_alone(input int frames);
    fork
      begin
        send(0, 1'b1, random_exponent());
        for (int f = 0; f < frames; f++) send(0, 1'b0, random_exponent());
        stop(0);
      end
      begin
        send(1, 1'b1, random_exponent());
        for (int f = 0; f < frames; f++) send(1, 1'b0, random_exponent());
        stop(1);
      end
    join
    wait_idle();
  endtask

  // Forward output straight into the inverse transform
  task automatic run_chain(input int frames);
    chain = 1'b1;
    send(0, 1'b1, 0);
    for (int f = 0; f < frames; f++) send(0, 1'b0, 0);
    stop(0);
    wait_idle();
    chain = 1'b0;
  endtask

  int log2_min = 10;
  int log2_max = LOG2_MAX;
  int seed = 1;
  int frames = 4;

  initial begin
    void'($value$plusargs("log2_min=%d", log2_min));
    void'($value$plusargs("log2_max=%d", log2_max));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    if (log2_min < 10 || log2_max > LOG2_MAX || log2_min > log2_max) begin
      $fatal(1, "tb_acq_fft_exact: sizes 2^%0d to 2^%0d outside this build", log2_min, log2_max);
    end
    process::self().srandom(seed);
    kgm_acq_fft_clear(0);
    kgm_acq_fft_clear(1);

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    for (size_log2 = log2_min; size_log2 <= log2_max; size_log2++) begin
      run_alone(frames);
      run_chain(frames);
    end

    $display(
        "tb_acq_fft_exact: forward %0d frames (%0d saturated), inverse %0d frames (%0d saturated), shifts of 0, 1 and 2 taken %0d, %0d and %0d times",
        frames_compared[0], frames_saturated[0], frames_compared[1], frames_saturated[1],
        shift_count[0], shift_count[1], shift_count[2]);
    $display("tb_acq_fft_exact: %0d forward and %0d inverse frames differ from the model",
             frames_wrong[0], frames_wrong[1]);
    if (frames_compared[0] == 0 || frames_compared[1] == 0) fail("no frame compared");
    if (kgm_acq_errors() != 0) fail("the acquisition model reported errors");
    if (errors == 0) begin
      $display("PASS tb_acq_fft_exact");
    end else begin
      $display("FAIL tb_acq_fft_exact: %0d errors", errors);
      $fatal(1, "tb_acq_fft_exact failed");
    end
    $finish;
  end

endmodule
