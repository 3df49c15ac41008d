// ============================================================================
// tb_acq_fft.sv : acquisition transforms against NumPy's FFT
// ============================================================================

module tb_acq_fft;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;
  import kg_acq_fft_pkg::fft_tag_t;

  parameter int FFT_MAX_POINTS = 16384;

  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int POSITION_W = LOG2_MAX - 1;
  localparam int PAIRS = LOG2_MAX / 2;
  localparam int STAGES = PAIRS + 1;  // index PAIRS is the cross stage
  localparam int CASE_FRAMES = 3;
  localparam int CYCLE_BUDGET = 3000000;
  localparam int ERRORS_SHOWN = 50;
  localparam string TB_NAME = "tb_acq_fft";
  localparam real REFERENCE_SCALE = 256.0;

  import "DPI-C" function string acq_fft_generate(input string arguments);
  import "DPI-C" function void acq_fft_remove(input string path);

  `include "tb_acq_fft_common.svh"

  // Case memories, frame f at f * FFT_MAX_POINTS
  logic [31:0] input_memory[CASE_FRAMES * FFT_MAX_POINTS];
  logic [127:0] forward_memory[CASE_FRAMES * FFT_MAX_POINTS];
  logic [127:0] inverse_memory[CASE_FRAMES * FFT_MAX_POINTS];

  int gap_max = 0;
  int inverse_exponent = 3;

  function automatic acq_cplx_t point(input int frame, input int index);
    logic [31:0] word = input_memory[frame*FFT_MAX_POINTS+index];
    return '{q: word[31:16], i: word[15:0]};
  endfunction

  // Reference of the case: forward, inverse or the input itself times N
  typedef enum int {
    REF_FORWARD,
    REF_INVERSE,
    REF_CHAIN
  } reference_e;

  typedef struct {
    int         frame;
    bit         train;
    reference_e reference;
    int         exponent;
    int         number;
  } expect_t;

  expect_t forward_expect   [$];
  expect_t inverse_expect   [$];
  int      frame_number = 0;

  // The transform takes cycle t of a frame as positions 2t and 2t + 1. Inputs
  // change on the falling edge, so that both simulators sample them alike.
  task automatic send(input bit inverse, input int frame, input bit train, input int cut);
    int half = 1 << (size_log2 - 1);
    int gap = (gap_max > 0) ? $urandom_range(gap_max) : 0;
    expect_t item;
    item.frame     = frame;
    item.train     = train;
    item.exponent  = inverse ? inverse_exponent : 0;
    item.number    = frame_number % 256;
    item.reference = inverse ? REF_INVERSE : REF_FORWARD;
    frame_number++;
    if (gap > 0) begin
      if (inverse) inverse_drive <= '0;
      else forward_drive <= '0;
      repeat (gap) @(negedge clk);
    end
    if (!inverse) begin
      forward_expect.push_back(item);
      if (chain) begin
        item.reference = REF_CHAIN;
        inverse_expect.push_back(item);
      end
    end else begin
      inverse_expect.push_back(item);
    end

    for (int t = 0; t < half; t++) begin
      drive_t word;
      int k;
      word.valid     = 1'b1;
      word.first     = (t == 0);
      word.last      = (t == half - 1);
      word.train     = train;
      word.size_log2 = ACQ_SIZE_W'(size_log2);
      word.tag       = ACQ_FRAME_TAG_W'(item.number);
      word.exponent  = ACQ_EXP_W'(item.exponent);
      if (!inverse) begin
        word.sample[0] = point(frame, 2 * t);
        word.sample[1] = point(frame, 2 * t + 1);
      end else begin
        k              = reverse_bits(t, size_log2 - 1);
        word.sample[0] = point(frame, k);
        word.sample[1] = point(frame, k + half);
      end
      if (cut >= 0) clear <= (cut == t);
      if (inverse) inverse_drive <= word;
      else forward_drive <= word;
      @(negedge clk);
    end
    if (cut >= 0) clear <= 1'b0;
  endtask

  // Called only after the last frame of a sequence. The two simulators order
  // this update and the first word of a frame in the same step differently.
  task automatic stop(input bit inverse);
    if (inverse) inverse_drive <= '0;
    else forward_drive <= '0;
  endtask

  // ==========================================================================
  // Shift probes
  // ==========================================================================

  // Exponent of each frame after each scaling stage, in frame order
  int forward_after[STAGES][$];
  int inverse_after[STAGES][$];

  // The shift rule is checked on the levels that the points entering each
  // scaling stage really have, so the levels come from inside the design.
  int level_bits[2][STAGES];
  int lambda_last[2][STAGES];
  int expected_shift[2][STAGES][$];
  int entering_exponent[2][STAGES][$];
  int rule_checks = 0;

  function automatic int component_bits(input acq_pair_t data);
    int bits = 0;
    for (int lane = 0; lane < 2; lane++) begin
      bits |= int'(data[lane].i < 0 ? -int'(data[lane].i) - 1 : int'(data[lane].i));
      bits |= int'(data[lane].q < 0 ? -int'(data[lane].q) - 1 : int'(data[lane].q));
    end
    return bits;
  endfunction

  function automatic int bit_length(input int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  task automatic observe_stage(input int side, input int stage, input fft_tag_t in_tag,
                               input acq_pair_t in_data, input fft_tag_t out_tag);
    int active_min = (stage == PAIRS) ? 0 : 2 * stage + 2;
    int shift;
    int expected;
    if (!rst_n || clear) begin
      if (side == 0) forward_after[stage].delete();
      else inverse_after[stage].delete();
      expected_shift[side][stage].delete();
      entering_exponent[side][stage].delete();
      if (!rst_n) lambda_last[side][stage] = 0;
      return;
    end
    if (in_tag.valid) begin
      bit active = int'(in_tag.size_log2) >= active_min;
      if (in_tag.first) begin
        level_bits[side][stage] = 0;
        if (!active) expected = 0;
        else if (in_tag.train) expected = ACQ_SHIFT_TRAIN;
        else expected = lambda_last[side][stage] - int'(in_tag.exponent) - ACQ_LEVEL_BITS;
        if (expected < 0) expected = 0;
        if (expected > ACQ_SHIFT_MAX) expected = ACQ_SHIFT_MAX;
        expected_shift[side][stage].push_back(expected);
        entering_exponent[side][stage].push_back(int'(in_tag.exponent));
      end
      level_bits[side][stage] |= component_bits(in_data);
      if (in_tag.last && active) begin
        lambda_last[side][stage] = bit_length(level_bits[side][stage]) + int'(in_tag.exponent);
      end
    end
    if (out_tag.valid && out_tag.first) begin
      if (side == 0) forward_after[stage].push_back(int'(out_tag.exponent));
      else inverse_after[stage].push_back(int'(out_tag.exponent));
      if (expected_shift[side][stage].size() == 0) begin
        fail($sformatf("scaling stage %0d of side %0d: frame out that did not enter", stage, side));
      end else begin
        expected = expected_shift[side][stage].pop_front();
        shift    = int'(out_tag.exponent) - entering_exponent[side][stage].pop_front();
        rule_checks++;
        if (shift != expected) begin
          fail($sformatf(
               "%s scaling stage %0d: shift %0d, the rule gives %0d",
               side ? "inverse" : "forward",
               stage,
               shift,
               expected
               ));
        end
      end
    end
  endtask


  for (genvar g = 0; g < PAIRS; g++) begin : gen_probe
    always @(posedge clk) begin
      observe_stage(0, g, dut_forward.gen_pair[g].u_scale.in_tag,
                    dut_forward.gen_pair[g].u_scale.in_data,
                    dut_forward.gen_pair[g].u_scale.out_tag);
      observe_stage(1, g, dut_inverse.gen_pair[g].u_scale.in_tag,
                    dut_inverse.gen_pair[g].u_scale.in_data,
                    dut_inverse.gen_pair[g].u_scale.out_tag);
    end
  end

  always @(posedge clk) begin
    observe_stage(0, PAIRS, dut_forward.u_cross_scale.in_tag, dut_forward.u_cross_scale.in_data,
                  dut_forward.u_cross_scale.out_tag);
    observe_stage(1, PAIRS, dut_inverse.u_cross_scale.in_tag, dut_inverse.u_cross_scale.in_data,
                  dut_inverse.u_cross_scale.out_tag);
  end

  // ==========================================================================
  // Error bound of the specification
  // ==========================================================================

  // shifts[g] for pair g, shifts[PAIRS] for the cross stage
  function automatic void bounds(input int log2_n, input bit inverse, input int shifts[STAGES],
                                 input real sigma, output real rms_bound, output real max_bound);
    int m = log2_n - 1;
    int k = log2_n / 2;
    int order_shift[STAGES];
    int shift_r[STAGES];
    int twiddle_r[STAGES];  // -1 when the stage has no twiddle
    int later;
    rms_bound = 0.0;
    max_bound = 0.0;
    for (int j = 0; j <= k; j++) begin
      int g;
      if (!inverse) begin
        if (j < k) begin
          g              = k - 1 - j;
          order_shift[j] = shifts[g];
          shift_r[j]     = 2 * g + ((2 * g + 1 <= m - 1) ? 2 : 1) + 1;
          twiddle_r[j]   = (g >= 1) ? 2 * g + 1 : -1;
        end else begin
          order_shift[j] = shifts[PAIRS];
          shift_r[j]     = 1;
          twiddle_r[j]   = 1;
        end
      end else begin
        if (j == 0) begin
          order_shift[j] = shifts[PAIRS];
          shift_r[j]     = m + 1;
          twiddle_r[j]   = m;
        end else begin
          g              = j - 1;
          order_shift[j] = shifts[g];
          shift_r[j]     = m - 2 * g;
          twiddle_r[j]   = (g >= 1) ? m - 2 * g : -1;
        end
      end
    end
    for (int j = 0; j <= k; j++) begin
      later = 0;
      for (int i = j + 1; i <= k; i++) later += order_shift[i];
      if (order_shift[j] > 0) begin
        rms_bound += 0.75 * (2.0 ** (shift_r[j] / 2.0 - later));
        max_bound += 0.75 * (2.0 ** (shift_r[j] - later));
      end
      if (twiddle_r[j] >= 0) begin
        rms_bound += 0.75 * (2.0 ** (twiddle_r[j] / 2.0 - later));
        max_bound += 0.75 * (2.0 ** (twiddle_r[j] - later));
        max_bound += 2.0 ** (twiddle_r[j] - later + 1);
      end
    end
    rms_bound += (2.0 ** -14) * k * sigma;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  real captured_i[2][FFT_MAX_POINTS];
  real captured_q[2][FFT_MAX_POINTS];
  int cycle_in_frame[2];
  int chain_exponent_in[$];
  real forward_rms_bounds[$];
  real forward_max_bounds[$];
  real worst_rms_ratio[3];
  real worst_max_ratio[3];
  real worst_rms[3];
  int frames_checked[3];
  int saturated_frames[3];
  int saturation_allowed = 0;  // bit 0 forward, 1 inverse, 2 chain
  int entry_cycles[2][$];
  int latency_over_half[2] = '{-1, -1};  // largest latency less N / 2
  int dump_file = 0;
  string kind = "noise";

  function automatic real reference_value(input expect_t item, input int index, input bit imag);
    logic [127:0] word;
    logic signed [63:0] part;
    acq_cplx_t x;
    case (item.reference)
      REF_FORWARD: begin
        word = forward_memory[item.frame*FFT_MAX_POINTS+index];
        part = imag ? word[127:64] : word[63:0];
        return real'(part) / REFERENCE_SCALE;
      end
      REF_INVERSE: begin
        word = inverse_memory[item.frame*FFT_MAX_POINTS+index];
        part = imag ? word[127:64] : word[63:0];
        return real'(part) / REFERENCE_SCALE;
      end
      default: begin
        x = point(item.frame, index);
        return real'(imag ? x.q : x.i) * (2.0 ** size_log2);
      end
    endcase
  endfunction

  task automatic check_frame(input int side, input int exponent, input bit saturated,
                             input bit train, input int tag);
    int n = 1 << size_log2;
    int e_in;
    int shifts[STAGES];
    int after[STAGES];
    int previous;
    int entering;
    real scale;
    real sum_square = 0.0;
    real sum_error = 0.0;
    real largest_error = 0.0;
    real largest_value = 0.0;
    real sigma;
    real rms_error;
    real rms_bound;
    real max_bound;
    int kind_index;
    expect_t item;
    string name = side ? "inverse" : "forward";

    if (side == 0 && forward_expect.size() == 0 || side == 1 && inverse_expect.size() == 0) begin
      fail($sformatf("%s: frame out that was not sent", name));
      return;
    end
    item = side ? inverse_expect.pop_front() : forward_expect.pop_front();
    kind_index = int'(item.reference);
    if (tag != item.number || train != item.train) begin
      fail($sformatf("%s: frame %0d out, frame %0d expected", name, tag, item.number));
    end

    // Shifts from the exponent after each scaling stage
    for (int s = 0; s < STAGES; s++) begin
      if (side == 0 && forward_after[s].size() == 0 || side == 1 && inverse_after[s].size() == 0)
      begin
        fail($sformatf("%s: no exponent of scaling stage %0d", name, s));
        return;
      end
      after[s] = side ? inverse_after[s].pop_front() : forward_after[s].pop_front();
    end
    // A chained inverse frame enters with the forward output exponent, while
    // its reference is the forward input, of exponent 0.
    e_in     = (item.reference == REF_CHAIN) ? 0 : item.exponent;
    entering = (item.reference == REF_CHAIN) ? chain_exponent_in.pop_front() : e_in;
    previous = entering;
    if (side == 0) begin
      for (int g = PAIRS - 1; g >= 0; g--) begin
        shifts[g] = after[g] - previous;
        previous  = after[g];
      end
      shifts[PAIRS] = after[PAIRS] - previous;
      previous      = after[PAIRS];
    end else begin
      shifts[PAIRS] = after[PAIRS] - previous;
      previous      = after[PAIRS];
      for (int g = 0; g < PAIRS; g++) begin
        shifts[g] = after[g] - previous;
        previous  = after[g];
      end
    end
    if (previous != exponent) begin
      fail($sformatf("%s: exponent %0d out, stages add to %0d", name, exponent, previous));
    end
    for (int s = 0; s < STAGES; s++) begin
      bit active = (s == PAIRS) || (2 * s + 2 <= size_log2);
      if (shifts[s] < 0 || shifts[s] > 2 || (!active && shifts[s] != 0)) begin
        fail($sformatf("%s: shift %0d at scaling stage %0d", name, shifts[s], s));
      end
      if (train && active && shifts[s] != 2) begin
        fail($sformatf("%s: training frame with shift %0d at stage %0d", name, shifts[s], s));
      end
    end

    // Errors against the reference on the output scale
    scale = 2.0 ** (exponent - e_in);
    for (int k = 0; k < n; k++) begin
      real ref_i = reference_value(item, k, 1'b0) / scale;
      real ref_q = reference_value(item, k, 1'b1) / scale;
      real error = $sqrt((captured_i[side][k] - ref_i) ** 2 + (captured_q[side][k] - ref_q) ** 2);
      sum_square += ref_i * ref_i + ref_q * ref_q;
      sum_error += error * error;
      if (error > largest_error) largest_error = error;
      if ($sqrt(ref_i * ref_i + ref_q * ref_q) > largest_value)
        largest_value = $sqrt(ref_i * ref_i + ref_q * ref_q);
    end
    sigma     = $sqrt(sum_square / n);
    rms_error = $sqrt(sum_error / n);
    bounds(size_log2, side == 1, shifts, sigma, rms_bound, max_bound);
    if (item.reference == REF_CHAIN) begin
      int  inverse_shift = exponent - entering;
      real forward_rms = forward_rms_bounds.pop_front();
      real forward_max = forward_max_bounds.pop_front();
      rms_bound += $sqrt(n) * (2.0 ** -inverse_shift) * forward_rms;
      max_bound += n * (2.0 ** -inverse_shift) * forward_max;
    end else if (side == 0 && chain) begin
      forward_rms_bounds.push_back(rms_bound);
      forward_max_bounds.push_back(max_bound);
    end

    $display(
        "%s %s N=%0d frame=%0d%s e=%0d shifts=%p rms %.3f (bound %.3f) max %.3f (bound %.2f)%s",
        name, item.reference == REF_CHAIN ? "chain" : "alone", n, item.frame,
        train ? " train" : "", exponent, shifts, rms_error, rms_bound, largest_error, max_bound,
        saturated ? " saturated" : "");

    frames_checked[kind_index]++;
    if (saturated) begin
      saturated_frames[kind_index]++;
      if (!saturation_allowed[kind_index]) begin
        fail($sformatf("%s: saturation in a frame of kind %s", name, kind));
      end
    end else begin
      if (rms_error > rms_bound)
        fail($sformatf("%s: rms error %.3f above bound %.3f", name, rms_error, rms_bound));
      if (largest_error > max_bound)
        fail($sformatf("%s: error %.3f above bound %.3f", name, largest_error, max_bound));
      if (largest_value > real'(ACQ_DATA_MAX) + max_bound)
        fail($sformatf(
             "%s: value %.1f out of range without the saturation flag", name, largest_value));
      if (rms_error / rms_bound > worst_rms_ratio[kind_index])
        worst_rms_ratio[kind_index] = rms_error / rms_bound;
      if (largest_error / max_bound > worst_max_ratio[kind_index])
        worst_max_ratio[kind_index] = largest_error / max_bound;
      if (rms_error > worst_rms[kind_index]) worst_rms[kind_index] = rms_error;
    end

    if (dump_file != 0) begin
      $fdisplay(dump_file, "%s N=%0d tag=%0d exponent=%0d saturated=%0d", name, n, tag, exponent,
                saturated);
      for (int k = 0; k < n; k++) begin
        $fdisplay(dump_file, "%0d %0d", int'(captured_i[side][k]), int'(captured_q[side][k]));
      end
    end
  endtask

  // Cycles from a frame's first input cycle to its first output cycle
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_cycles[0].delete();
      entry_cycles[1].delete();
    end else begin
      if (forward_in.valid && forward_in.first) entry_cycles[0].push_back(cycle);
      if (inverse_in.valid && inverse_in.first) entry_cycles[1].push_back(cycle);
    end
  end

  function automatic void note_latency(input int side);
    int over;
    if (entry_cycles[side].size() == 0) return;
    over = cycle - entry_cycles[side].pop_front() - (1 << (size_log2 - 1));
    if (over > latency_over_half[side]) latency_over_half[side] = over;
  endfunction

  // Output points in natural order
  task automatic capture(input int side, input acq_pair_t sample);
    int half = 1 << (size_log2 - 1);
    int t = cycle_in_frame[side];
    int k;
    if (side == 0) begin
      k                     = reverse_bits(t, size_log2 - 1);
      captured_i[0][k]      = real'(sample[0].i);
      captured_q[0][k]      = real'(sample[0].q);
      captured_i[0][k+half] = real'(sample[1].i);
      captured_q[0][k+half] = real'(sample[1].q);
    end else begin
      captured_i[1][2*t]   = real'(sample[0].i);
      captured_q[1][2*t]   = real'(sample[0].q);
      captured_i[1][2*t+1] = real'(sample[1].i);
      captured_q[1][2*t+1] = real'(sample[1].q);
    end
    cycle_in_frame[side] = t + 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cycle_in_frame[0] = 0;
      forward_expect.delete();
      forward_rms_bounds.delete();
      forward_max_bounds.delete();
    end else if (forward_out.valid) begin
      if (forward_out.first) begin
        cycle_in_frame[0] = 0;
        note_latency(0);
      end
      capture(0, forward_out.sample);
      if (forward_out.last) begin
        if (chain) begin
          chain_exponent_in.push_back(int'(forward_out.exponent));
        end
        check_frame(0, int'(forward_out.exponent), forward_out.saturated, forward_out.train,
                    int'(forward_out.tag));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cycle_in_frame[1] = 0;
      inverse_expect.delete();
      chain_exponent_in.delete();
    end else if (inverse_out.valid) begin
      if (inverse_out.first) begin
        cycle_in_frame[1] = 0;
        note_latency(1);
      end
      capture(1, inverse_out.sample);
      if (inverse_out.last) begin
        check_frame(1, int'(inverse_out.exponent), inverse_out.saturated, inverse_out.train,
                    int'(inverse_out.tag));
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic bit nothing_expected();
    return forward_expect.size() == 0 && inverse_expect.size() == 0;
  endfunction

  task automatic load_case(input int case_seed);
    string folder;
    string arguments;
    int file;
    arguments = $sformatf("--kind %s --log2 %0d --frames %0d --seed %0d", kind, size_log2,
                          CASE_FRAMES, case_seed);
    folder = acq_fft_generate(arguments);
    if (folder == "") begin
      $fatal(1, "tb_acq_fft: the case generator failed (%s)", arguments);
    end
    for (int f = 0; f < CASE_FRAMES; f++) begin
      string names[3];
      names[0] = $sformatf("%s/input_%0d.hex", folder, f);
      names[1] = $sformatf("%s/forward_%0d.hex", folder, f);
      names[2] = $sformatf("%s/inverse_%0d.hex", folder, f);
      foreach (names[i]) begin
        file = $fopen(names[i], "r");
        if (file == 0) $fatal(1, "tb_acq_fft: case file %s is missing", names[i]);
        $fclose(file);
      end
      $readmemh(names[0], input_memory, f * FFT_MAX_POINTS,
                f * FFT_MAX_POINTS + (1 << size_log2) - 1);
      $readmemh(names[1], forward_memory, f * FFT_MAX_POINTS,
                f * FFT_MAX_POINTS + (1 << size_log2) - 1);
      $readmemh(names[2], inverse_memory, f * FFT_MAX_POINTS,
                f * FFT_MAX_POINTS + (1 << size_log2) - 1);
    end
    acq_fft_remove(folder);
  endtask

  // Training frame, then every frame of the case, on both transforms at once
  task automatic run_alone(input int repeats);
    fork
      begin
        send(1'b0, 0, 1'b1, -1);
        for (int r = 0; r < repeats; r++) begin
          for (int f = 0; f < CASE_FRAMES; f++) send(1'b0, f, 1'b0, -1);
        end
        stop(1'b0);
      end
      begin
        send(1'b1, 0, 1'b1, -1);
        for (int r = 0; r < repeats; r++) begin
          for (int f = 0; f < CASE_FRAMES; f++) send(1'b1, f, 1'b0, -1);
        end
        stop(1'b1);
      end
    join
    wait_idle();
  endtask

  task automatic run_chain();
    chain = 1'b1;
    send(1'b0, 0, 1'b1, -1);
    for (int f = 0; f < CASE_FRAMES; f++) send(1'b0, f, 1'b0, -1);
    stop(1'b0);
    wait_idle();
    chain = 1'b0;
  endtask

  // A clear in the middle of a frame, then the transforms start again
  task automatic run_clear();
    int half = 1 << (size_log2 - 1);
    fork
      begin
        send(1'b0, 0, 1'b1, -1);
        send(1'b0, 1, 1'b0, -1);
        send(1'b0, 2, 1'b0, half / 3);
        stop(1'b0);
      end
      begin
        send(1'b1, 0, 1'b1, -1);
        send(1'b1, 1, 1'b0, -1);
        stop(1'b1);
      end
    join
    if (!forward_idle || !inverse_idle) begin
      repeat (2) @(negedge clk);
      if (!forward_idle || !inverse_idle) fail("transforms not idle after clear");
    end
    run_alone(1);
  endtask

  int    log2_min = 10;
  int    log2_max = LOG2_MAX;
  int    seed = 1;
  int    repeats = 1;
  bit    do_clear = 1'b0;
  string dump_name;

  initial begin

    void'($value$plusargs("kind=%s", kind));
    void'($value$plusargs("log2_min=%d", log2_min));
    void'($value$plusargs("log2_max=%d", log2_max));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gaps=%d", gap_max));
    void'($value$plusargs("repeats=%d", repeats));
    do_clear = $test$plusargs("clear");
    void'($value$plusargs("saturation_allowed=%d", saturation_allowed));
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
    end
    if (log2_min < 10 || log2_max > LOG2_MAX || log2_min > log2_max) begin
      $fatal(1, "tb_acq_fft: sizes 2^%0d to 2^%0d outside this build", log2_min, log2_max);
    end
    process::self().srandom(seed);

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    for (size_log2 = log2_min; size_log2 <= log2_max; size_log2++) begin
      load_case(seed);
      run_alone(repeats);
      run_chain();
      if (do_clear) run_clear();
    end

    for (int side = 0; side < 3; side++) begin
      $display(
          "tb_acq_fft: %s frames %0d, saturated %0d, worst rms error %.3f, worst ratio to the rms bound %.3f, to the max bound %.3f",
          side == 0 ? "forward" : side == 1 ? "inverse" : "chain", frames_checked[side],
          saturated_frames[side], worst_rms[side], worst_rms_ratio[side], worst_max_ratio[side]);
    end
    $display("tb_acq_fft: %0d shift choices checked against the rule", rule_checks);
    if (rule_checks == 0) fail("no shift choice checked");
    $display("tb_acq_fft: latency at most N / 2 + %0d cycles (forward), N / 2 + %0d (inverse)",
             latency_over_half[0], latency_over_half[1]);
    if (kind == "overflow" && saturated_frames[0] == 0)
      fail("overflow case raised no saturation flag");
    if (frames_checked[0] == 0 || frames_checked[1] == 0 || frames_checked[2] == 0)
      fail("no frame checked");
    if (dump_file != 0) $fclose(dump_file);
    if (errors == 0) begin
      $display("PASS tb_acq_fft");
    end else begin
      $display("FAIL tb_acq_fft: %0d errors", errors);
      $fatal(1, "tb_acq_fft failed");
    end
    $finish;
  end

endmodule
