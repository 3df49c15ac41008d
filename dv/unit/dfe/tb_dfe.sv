// ============================================================================
// tb_dfe.sv : front-end unit testbench against the C model
// ============================================================================

module tb_dfe;
  timeunit 1ns; timeprecision 1ps;

  import kg_pkg::*;
  import kg_model_dpi::*;

  localparam real CLK_PERIOD = 1.739;
  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int SEGMENTS = 40;
  localparam int DRAIN_CYCLES = 120;
  localparam int MIN_GAP = 6;
  localparam int MAX_GAP = 9;
  localparam int MAX_REPORTS = 20;

  // G1 has the fewest outputs, and fewer than this means a short run
  localparam int MIN_OUTPUTS_G1 = 1000;

  typedef enum int {
    STIM_RANDOM,
    STIM_TONE_L1,
    STIM_TONE_G1,
    STIM_FULL_SCALE
  } stimulus_e;

  typedef enum int {
    END_DRAIN,
    END_RESTART,
    END_RESET
  } segment_end_e;

  typedef struct {
    longint unsigned index;
    shortint         i;
    shortint         q;
    bit              first;
    int unsigned     pushed;
  } expected_t;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic     clk = 1'b0;
  logic     rst_n;
  dfe_cfg_t cfg;

  always #(CLK_PERIOD / 2.0) clk = !clk;

  kg_if_timebase timebase ();
  kg_if_raw_sample raw ();
  kg_if_band_sample #(.WIDTH(DFE_W)) l1_out ();
  kg_if_band_sample #(.WIDTH(DFE_W)) g1_out ();
  kg_if_band_sample #(.WIDTH(DFE_W)) l5_out ();

  kg_dfe u_dfe (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .timebase(timebase),
      .raw     (raw),
      .l1_out  (l1_out),
      .g1_out  (g1_out),
      .l5_out  (l5_out)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL tb_dfe: watchdog after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Reference monitor
  // ==========================================================================

  // The monitor sees the ports as the design does and feeds the model with
  // the samples the design must accept, so no expected value comes from it.
  expected_t             expected           [BANDS] [$];
  int                    errors = 0;
  int                    reports = 0;
  int                    compared           [BANDS];
  int                    firsts             [BANDS];
  int                    model_errors = 0;
  int                    largest            [BANDS];
  int                    latency            [BANDS];
  bit                    model_open = 1'b0;
  bit                    model_fresh = 1'b0;
  bit                    first_due          [BANDS];
  bit                    reset_last = 1'b1;
  logic      [NCO_W-1:0] latched            [BANDS];

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $error("tb_dfe: %s", message);
    end
  endfunction

  function automatic int max_magnitude(input int so_far, input int i, input int q);
    int result;
    result = so_far;
    if (i > result) result = i;
    if (-i > result) result = -i;
    if (q > result) result = q;
    if (-q > result) result = -q;
    return result;
  endfunction

  function automatic void flush();
    for (int b = 0; b < BANDS; b++) begin
      expected[b].delete();
    end
  endfunction

  function automatic void check_band(
      input int band, input logic valid, input logic first, input logic [INDEX_W-1:0] index,
      input logic signed [DFE_W-1:0] i, input logic signed [DFE_W-1:0] q, input logic blanked);
    expected_t want;
    if (cycle == 0) begin
      return;
    end
    if (valid !== 1'b1) begin
      if (valid !== 1'b0) begin
        fail($sformatf("band %0d valid is %b", band, valid));
      end
      return;
    end
    if (reset_last) begin
      fail($sformatf("band %0d valid in reset", band));
      return;
    end
    if (expected[band].size() == 0) begin
      fail($sformatf("band %0d unexpected sample index %0d", band, index));
      return;
    end
    want = expected[band].pop_front();
    compared[band]++;
    largest[band] = max_magnitude(largest[band], i, q);
    if (first) begin
      firsts[band]++;
    end
    if (blanked !== 1'b0) begin
      fail($sformatf("band %0d index %0d blanked", band, index));
    end
    if (index !== want.index || i !== DFE_W'(want.i) || q !== DFE_W'(want.q) ||
        first !== want.first) begin
      fail($sformatf(
           "band %0d got %0d (%0d, %0d) %b, model %0d (%0d, %0d) %b",
           band,
           index,
           i,
           q,
           first,
           want.index,
           want.i,
           want.q,
           want.first
           ));
    end
    if (latency[band] < 0) begin
      latency[band] = int'(cycle - want.pushed);
    end else if (latency[band] != int'(cycle - want.pushed)) begin
      fail($sformatf(
           "band %0d index %0d latency %0d cycles, earlier %0d",
           band,
           index,
           cycle - want.pushed,
           latency[band]
           ));
    end
  endfunction

  always @(posedge clk) begin
    int        mask;
    expected_t item;

    // Outputs of this cycle first, since they left before any input below
    check_band(0, l1_out.valid, l1_out.first, l1_out.index, l1_out.i, l1_out.q, l1_out.blanked);
    check_band(1, g1_out.valid, g1_out.first, g1_out.index, g1_out.i, g1_out.q, g1_out.blanked);
    check_band(2, l5_out.valid, l5_out.first, l5_out.index, l5_out.i, l5_out.q, l5_out.blanked);

    if (rst_n !== 1'b1) begin
      flush();
      model_open  = 1'b0;
      model_fresh = 1'b0;
    end else begin
      if (timebase.restart) begin
        flush();
        model_open  = 1'b1;
        model_fresh = 1'b1;
        for (int b = 0; b < BANDS; b++) begin
          latched[b]   = cfg.nco_frequency[b];
          first_due[b] = 1'b1;
        end
      end

      if (raw.valid && model_open) begin
        if (model_fresh) begin
          model_errors += kgm_fe_errors();
          kgm_fe_restart(raw.count, latched[BAND_L1], latched[BAND_G1], latched[BAND_L5]);
          model_fresh = 1'b0;
        end
        mask = kgm_fe_push(raw.count, 8'(raw.l1_i), 8'(raw.l1_q), 8'(raw.l5));
        for (int b = 0; b < BANDS; b++) begin
          if (mask[b]) begin
            kgm_fe_output(b, item.index, item.i, item.q);
            item.first   = first_due[b];
            item.pushed  = cycle;
            first_due[b] = 1'b0;
            expected[b].push_back(item);
          end
        end
      end
    end

    reset_last = (rst_n !== 1'b1);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  logic            [NCO_W-1:0] cfg_word                 [BANDS];
  longint unsigned             next_count;
  longint unsigned             sample_number;
  stimulus_e                   stimulus;
  int                          restarts_with_sample = 0;
  int                          resets_in_stream = 0;
  int                          abrupt_restarts = 0;

  function automatic logic [ADC_W-1:0] to_code(input real value);
    int code;
    code = int'($floor(7.5 + value + 0.5));
    if (code < 0) code = 0;
    if (code > 15) code = 15;
    return ADC_W'(code);
  endfunction

  function automatic logic [NCO_W-1:0] random_word();
    int pick;
    pick = $urandom_range(7);
    case (pick)
      0:       return '0;
      1:       return 32'h8000_0000;
      2:       return 32'hFFFF_FFFF;
      3:       return 32'h0400_0000;
      default: return $urandom();
    endcase
  endfunction

  // Restart counts cover small and odd values and the 32-bit carry of every
  // band index, which crosses at count 2^33, 2^34 and 2^35.
  function automatic longint unsigned random_start();
    longint unsigned base;
    int              pick;
    pick = $urandom_range(7);
    case (pick)
      0:       base = 64'($urandom_range(15));
      1:       base = (64'd1 << 33) - 64'($urandom_range(700));
      2:       base = (64'd1 << 34) - 64'($urandom_range(1400));
      3:       base = (64'd1 << 35) - 64'($urandom_range(2800));
      4:       base = {32'h0, $urandom()};
      5:       base = {2'b00, 30'($urandom()), $urandom()};
      default: base = {24'h0, 8'($urandom()), $urandom()};
    endcase
    return base;
  endfunction

  function automatic void stimulus_codes(output logic [ADC_W-1:0] code_i,
                                         output logic [ADC_W-1:0] code_q,
                                         output logic [ADC_W-1:0] code_l5);
    real pi;
    real angle_l1;
    real angle_l5;
    real cycles_l1;
    real cycles_l5;
    pi = 3.14159265358979;

    // Tones sit on the band NCO, so they come out of the mixer near zero frequency
    cycles_l1 = real'(stimulus == STIM_TONE_G1 ? cfg_word[BAND_G1] : cfg_word[BAND_L1]) / 4294967296.0;
    cycles_l5 = real'(cfg_word[BAND_L5]) / 4294967296.0;
    angle_l1 = 2.0 * pi * (cycles_l1 * real'(sample_number) + 0.01);
    angle_l5 = 2.0 * pi * (cycles_l5 * real'(sample_number) + 0.02);
    case (stimulus)
      STIM_TONE_L1, STIM_TONE_G1: begin
        code_i  = to_code(7.4 * $cos(angle_l1));
        code_q  = to_code(7.4 * $sin(angle_l1));
        code_l5 = to_code(7.4 * $cos(angle_l5));
      end
      STIM_FULL_SCALE: begin
        code_i  = $urandom_range(1) ? 4'd15 : 4'd0;
        code_q  = $urandom_range(1) ? 4'd15 : 4'd0;
        code_l5 = $urandom_range(1) ? 4'd15 : 4'd0;
      end
      default: begin
        code_i  = 4'($urandom());
        code_q  = 4'($urandom());
        code_l5 = 4'($urandom());
      end
    endcase
  endfunction

  localparam int RESTART_SWEEP = 48;

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives one sample in the coming cycle, then the rest of the gap idle
  task automatic send_sample(input bit first, input int gap);
    logic [ADC_W-1:0] code_i;
    logic [ADC_W-1:0] code_q;
    logic [ADC_W-1:0] code_l5;
    stimulus_codes(code_i, code_q, code_l5);
    raw.valid      = 1'b1;
    raw.first      = first;
    raw.count      = next_count;
    raw.l1_i       = code_i;
    raw.l1_q       = code_q;
    raw.l5         = code_l5;
    timebase.count = next_count;
    @(negedge clk);
    raw.valid = 1'b0;
    raw.first = 1'b0;
    timebase.restart = 1'b0;
    next_count++;
    sample_number++;
    idle(gap - 1);
  endtask

  // Pulses restart, with the first sample in the same cycle or up to five
  // cycles later. The frequency words change right after the pulse, and the
  // design must keep the ones it sampled.
  task automatic start_timebase(input longint unsigned start);
    int lead;
    lead = $urandom_range(5);
    for (int b = 0; b < BANDS; b++) begin
      cfg_word[b]          = random_word();
      cfg.nco_frequency[b] = cfg_word[b];
    end
    next_count           = start;
    sample_number        = 0;
    timebase.restart     = 1'b1;
    timebase.open        = 1'b1;
    timebase.first_count = start;
    if (lead == 0) begin
      restarts_with_sample++;
      send_sample(1'b1, $urandom_range(MAX_GAP, MIN_GAP));
    end else begin
      @(negedge clk);
      timebase.restart = 1'b0;
      for (int b = 0; b < BANDS; b++) begin
        cfg.nco_frequency[b] = $urandom();
      end
      idle(lead - 1);
      send_sample(1'b1, $urandom_range(MAX_GAP, MIN_GAP));
    end
    for (int b = 0; b < BANDS; b++) begin
      cfg.nco_frequency[b] = $urandom();
    end
  endtask

  // Restart pulse on its own, with the first sample after the spacing limit
  task automatic restart_alone(input longint unsigned start);
    for (int b = 0; b < BANDS; b++) begin
      cfg_word[b]          = random_word();
      cfg.nco_frequency[b] = cfg_word[b];
    end
    next_count           = start;
    sample_number        = 0;
    timebase.restart     = 1'b1;
    timebase.first_count = start;
    @(negedge clk);
    timebase.restart = 1'b0;
    idle(MIN_GAP);
    send_sample(1'b1, $urandom_range(MAX_GAP, MIN_GAP));
  endtask

  // Reset while samples keep arriving, which the design must ignore
  task automatic reset_in_stream(input int cycles);
    rst_n         = 1'b0;
    timebase.open = 1'b0;
    for (int k = 0; k < cycles; k++) begin
      raw.valid = ($urandom_range(MIN_GAP - 1) == 0);
      raw.count = {$urandom(), $urandom()};
      raw.l1_i  = 4'($urandom());
      raw.l1_q  = 4'($urandom());
      raw.l5    = 4'($urandom());
      @(negedge clk);
    end
    raw.valid = 1'b0;
    rst_n     = 1'b1;
  endtask

  function automatic bit queues_empty();
    for (int b = 0; b < BANDS; b++) begin
      if (expected[b].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int           samples;
    segment_end_e ending;
    int           total_outputs;

    rst_n                = 1'b0;
    cfg                  = '0;
    timebase.restart     = 1'b0;
    timebase.open        = 1'b0;
    timebase.first_count = '0;
    timebase.count       = '0;
    raw.valid            = 1'b0;
    raw.first            = 1'b0;
    raw.count            = '0;
    raw.l1_i             = '0;
    raw.l1_q             = '0;
    raw.l5               = '0;
    for (int b = 0; b < BANDS; b++) begin
      compared[b] = 0;
      firsts[b]   = 0;
      largest[b]  = 0;
      latency[b]  = -1;
      cfg_word[b] = '0;
    end

    // Reset with samples on the port, then a restart and a sample in the
    // first cycle after release
    @(negedge clk);
    reset_in_stream(8);
    stimulus = STIM_RANDOM;
    timebase.restart = 1'b1;
    for (int b = 0; b < BANDS; b++) begin
      cfg_word[b]          = $urandom();
      cfg.nco_frequency[b] = cfg_word[b];
    end
    next_count           = 64'd3;
    sample_number        = 0;
    timebase.open        = 1'b1;
    timebase.first_count = next_count;
    restarts_with_sample++;
    send_sample(1'b1, MIN_GAP);

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      samples = $urandom_range(700, 1600);
      for (int k = 0; k < samples; k++) begin
        send_sample(1'b0, $urandom_range(MAX_GAP, MIN_GAP));
      end

      ending   = segment_end_e'($urandom_range(4) < 2 ? END_DRAIN : $urandom_range(2));
      stimulus = stimulus_e'($urandom_range(3));
      case (ending)
        END_DRAIN: begin
          idle(DRAIN_CYCLES);
          if (!queues_empty()) begin
            fail($sformatf("segment %0d: samples missing after drain", segment));
            flush();
          end
        end
        END_RESTART: begin
          abrupt_restarts++;
        end
        default: begin
          resets_in_stream++;
          reset_in_stream($urandom_range(1, 12));
        end
      endcase
      start_timebase(random_start());
    end

    // Restart at every distance from the last sample, so a restart meets
    // each pipeline position of every band
    for (int offset = 1; offset <= RESTART_SWEEP; offset++) begin
      for (int k = 0; k < 24; k++) begin
        send_sample(1'b0, $urandom_range(MAX_GAP, MIN_GAP));
      end
      send_sample(1'b0, offset);
      abrupt_restarts++;
      restart_alone(random_start());
    end

    idle(DRAIN_CYCLES);
    if (!queues_empty()) begin
      fail("samples missing at the end");
    end
    model_errors += kgm_fe_errors();
    if (model_errors != 0) begin
      fail($sformatf("model saw %0d count gaps", model_errors));
    end
    if (compared[BAND_G1] < MIN_OUTPUTS_G1) begin
      fail($sformatf("only %0d G1 samples compared", compared[BAND_G1]));
    end
    for (int b = 0; b < BANDS; b++) begin
      if (firsts[b] < SEGMENTS / 2) begin
        fail($sformatf("band %0d saw only %0d first samples", b, firsts[b]));
      end
    end

    total_outputs = compared[0] + compared[1] + compared[2];
    $display(
        "tb_dfe: compared L1 %0d, G1 %0d, L5 %0d; restarts with sample %0d, abrupt %0d, resets %0d",
        compared[0], compared[1], compared[2], restarts_with_sample, abrupt_restarts,
        resets_in_stream);
    $display("tb_dfe: latency L1 %0d, G1 %0d, L5 %0d cycles", latency[0], latency[1], latency[2]);
    $display("tb_dfe: largest component L1 %0d, G1 %0d, L5 %0d", largest[0], largest[1],
             largest[2]);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_dfe: %0d errors in %0d samples", errors, total_outputs);
    end
    $display("PASS tb_dfe: %0d samples bit-exact over %0d cycles", total_outputs, cycle);
    $finish;
  end

endmodule
