// ============================================================================
// tb_acq_model.sv : acquisition model checks without the design
// ============================================================================

module tb_acq_model;
  import kg_model_dpi::*;
  import kg_acq_dpi::*;

  localparam string CASE_FOLDER = "dv/tests/cases/acq_model";
  localparam int POINTS_MAX = KGA_POINTS_MAX;
  localparam int FRAME_WORDS = 2 * POINTS_MAX;
  localparam int REFERENCE_FRACTION = 16;

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ==========================================================================
  // Transform against NumPy
  // ==========================================================================

  typedef struct {
    int log2;
    int frame;
    int train;
    int saturation;
  } fft_case_t;

  logic [31:0] case_input  [FRAME_WORDS];
  logic [79:0] case_forward[FRAME_WORDS];

  function automatic real signed40(input logic [39:0] word);
    return real'($signed(word));
  endfunction

  task automatic read_cases(output fft_case_t cases[$]);
    int file = $fopen({CASE_FOLDER, "/cases.txt"}, "r");
    fft_case_t entry;
    string line;

    cases.delete();
    if (file == 0) begin
      fail({"cannot open ", CASE_FOLDER, "/cases.txt"});
      return;
    end
    while ($fgets(line, file) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %d %d %d", entry.log2, entry.frame, entry.train, entry.saturation) != 4)
      begin
        fail({"cases.txt line not understood: ", line});
        continue;
      end
      cases.push_back(entry);
    end
    $fclose(file);
    if (cases.size() == 0) fail("cases.txt holds no case");
  endtask

  // Runs every frame of one size through one transform and checks each
  // unsaturated frame against the error bounds of the specification.
  task automatic check_size(input int inverse, input int log2, input fft_case_t cases[$],
                            inout int unsigned frames_checked);
    int points = 1 << log2;
    int in_i[POINTS_MAX];
    int in_q[POINTS_MAX];
    int out_i[POINTS_MAX];
    int out_q[POINTS_MAX];
    int shifts[8];
    string name = inverse ? "inverse" : "forward";

    for (int p = 0; p < FRAME_WORDS; p++) begin
      case_input[p]   = 'x;
      case_forward[p] = 'x;
    end
    $readmemh($sformatf("%s/input_%0d.hex", CASE_FOLDER, log2), case_input);
    $readmemh($sformatf("%s/forward_%0d.hex", CASE_FOLDER, log2), case_forward);
    kgm_acq_fft_clear(inverse);

    foreach (cases[c]) begin
      int  saturated;
      int  exponent;
      real scale;
      real sum_exact = 0.0;
      real sum_error = 0.0;
      real largest = 0.0;
      real sigma;
      real rms;
      real bound_rms;
      real bound_max;
      int  base = cases[c].frame * points;

      if (cases[c].log2 != log2) continue;
      if ($isunknown(case_input[base+points-1]) || $isunknown(case_forward[base+points-1])) begin
        fail($sformatf(
             "%s transform of %0d points: frame %0d missing from the case files",
             name,
             points,
             cases[c].frame
             ));
        continue;
      end
      for (int n = 0; n < points; n++) begin
        in_i[n] = int'($signed(case_input[base+n][15:0]));
        in_q[n] = int'($signed(case_input[base+n][31:16]));
      end
      exponent = kgm_acq_fft(inverse, log2, cases[c].train, 0, in_i, in_q, out_i, out_q, saturated,
                             shifts);
      frames_checked++;

      if (saturated != cases[c].saturation) begin
        fail($sformatf(
             "%s transform of %0d points, frame %0d: saturated %0d, want %0d",
             name,
             points,
             cases[c].frame,
             saturated,
             cases[c].saturation
             ));
        continue;
      end
      if (saturated != 0) begin
        $display("tb_acq_model: %s %0d points frame %0d saturated, as it must", name, points,
                 cases[c].frame);
        continue;
      end

      // The exact inverse of x is N ifft(x), which is X at -k mod N.
      scale = 1.0 / (real'(REFERENCE_FRACTION) * (2.0 ** exponent));
      for (int k = 0; k < points; k++) begin
        int  source = inverse ? (points - k) % points : k;
        real exact_i = signed40(case_forward[base+source][39:0]) * scale;
        real exact_q = signed40(case_forward[base+source][79:40]) * scale;
        real error_i = real'(out_i[k]) - exact_i;
        real error_q = real'(out_q[k]) - exact_q;
        real error = $sqrt(error_i * error_i + error_q * error_q);

        sum_exact += exact_i * exact_i + exact_q * exact_q;
        sum_error += error * error;
        if (error > largest) largest = error;
      end
      sigma = $sqrt(sum_exact / real'(points));
      rms   = $sqrt(sum_error / real'(points));
      kgm_acq_fft_bounds(inverse, sigma, bound_rms, bound_max);
      $display(
          "tb_acq_model: %s %0d points frame %0d (exponent %0d, shifts %0d %0d %0d %0d %0d %0d %0d %0d): rms error %0.3f of %0.3f, largest %0.3f of %0.3f",
          name, points, cases[c].frame, exponent, shifts[0], shifts[1], shifts[2], shifts[3],
          shifts[4], shifts[5], shifts[6], shifts[7], rms, bound_rms, largest, bound_max);
      if (rms > bound_rms || largest > bound_max) begin
        fail($sformatf(
             "%s transform of %0d points, frame %0d: error beyond the bound",
             name,
             points,
             cases[c].frame
             ));
      end
    end
  endtask

  task automatic test_fft();
    fft_case_t cases[$];
    int sizes[$];
    int unsigned frames_checked = 0;

    read_cases(cases);
    foreach (cases[c]) if (!(cases[c].log2 inside {sizes})) sizes.push_back(cases[c].log2);
    for (int inverse = 0; inverse < 2; inverse++) begin
      foreach (sizes[s]) check_size(inverse, sizes[s], cases, frames_checked);
    end
    $display("tb_acq_model: %0d frames compared with NumPy's transform", frames_checked);
    if (frames_checked != 2 * cases.size()) fail("not every frame of the case files was checked");
  endtask

  // ==========================================================================
  // Detection at 42 dB-Hz
  // ==========================================================================

  localparam int DETECTION_CASES = 200;
  localparam int DETECTION_PERCENT = 95;
  localparam real CN0_DBHZ = 42.0;
  localparam real ADC_RATE_HZ = 81.84e6;
  localparam real L1_IF_HZ = -6.0e6;
  localparam real GPS_L1_HZ = 1575.42e6;
  localparam real CHIP_HZ = 1.023e6;
  localparam int CODE_CHIPS = 1023;
  localparam int L1_BAND = 0;
  localparam int L1_DECIMATION = 4;
  localparam int L1_GROUP_DELAY = 15;
  // 1 ms of L1 C/A (20,460 ring samples) decimated to 4,096 points, about
  // four samples per chip, and 500 Hz bins over +-5 kHz
  localparam int LOG2_POINTS = 12;
  localparam int BLOCKS = 4;
  localparam int DOPPLER_BINS = 21;
  localparam real SPACING_HZ = 500.0;
  localparam real DOPPLER_MAX_HZ = 5000.0;
  localparam int DECIMATION = 327_360;
  localparam int FIRST_BLOCK = 2;
  localparam int WINDOW = 8;
  localparam int SCALE_START = 100;

  localparam logic [31:0] ACQ_START_SEARCH = 32'h0000_0015;
  localparam logic [31:0] ACQ_START_CAPTURE = 32'h0000_0001;
  localparam logic [31:0] ACQ_START_BUILD = 32'h0000_0021;

  function automatic int unsigned nco_word(input real if_hz);
    real cycles = if_hz / ADC_RATE_HZ;

    if (cycles < 0.0) cycles += 1.0;
    return int'(longint'(cycles * 4294967296.0) & 64'hFFFF_FFFF);
  endfunction

  // GPS C/A code: G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9
  // + x^10, both from all ones, and a random pair of G2 phase-selector taps
  localparam int unsigned CA_FEEDBACK1 = 32'h204;
  localparam int unsigned CA_OUTPUT1 = 32'h200;
  localparam int unsigned CA_FEEDBACK2 = 32'h3A6;
  localparam int unsigned CA_INIT = 32'h3FF;

  function automatic int unsigned ca_selector();
    int unsigned first = kgm_sig_random() % 10;
    int unsigned second = (first + 1 + kgm_sig_random() % 9) % 10;

    return (32'd1 << first) | (32'd1 << second);
  endfunction

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'(kgm_sig_random()) / 4294967295.0;
  endfunction

  // L1/E1 sub-band samples from the model's signal, front end and
  // mitigation into the acquisition model's ring history
  function automatic void synthesize(input longint unsigned last_index);
    longint unsigned count = 0;
    longint unsigned index = 0;

    while (index < last_index) begin
      byte unsigned code_i;
      byte unsigned code_q;
      byte unsigned code_l5;

      kgm_sig_next(code_i, code_q, code_l5);
      if (kgm_fe_push(count, code_i, code_q, code_l5) % 2 == 1) begin
        shortint value_i;
        shortint value_q;
        byte out_i;
        byte out_q;
        byte blanked;

        kgm_fe_output(L1_BAND, index, value_i, value_q);
        void'(kgm_mit_push(L1_BAND, index, value_i, value_q, out_i, out_q, blanked));
        kgm_acq_band_sample(L1_BAND, index, out_i, out_q);
      end
      count++;
    end
  endfunction

  function automatic void finish(input string what);
    if (kgm_acq_finish(kgm_acq_status(), 0, 0) != 0) fail({what, " refused by the model"});
  endfunction

  task automatic test_detection(input longint unsigned seed_base);
    int unsigned found = 0;
    int unsigned points = 1 << LOG2_POINTS;
    longint unsigned first_index = FIRST_BLOCK * 1024;
    longint unsigned last_index = first_index + (longint'(BLOCKS) * points * DECIMATION + 65535) /
        65536 + 1024;
    real rate_hz = 20.46e6 * 65536.0 / real'(DECIMATION);
    real percent;

    $display(
        "tb_acq_model: detection with N = %0d, ACQ_DECIM = %0d (%0.2f samples per chip), %0d blocks, %0d bins of %0.0f Hz from %0.0f Hz, window %0d",
        points, DECIMATION, real'(points) / real'(CODE_CHIPS), BLOCKS, DOPPLER_BINS, SPACING_HZ,
        -real'(DOPPLER_BINS / 2) * SPACING_HZ, WINDOW);
    for (int number = 0; number < DETECTION_CASES; number++) begin
      longint unsigned seed = seed_base + longint'(number);
      int unsigned feedback1, output1, init1, feedback2, output2, init2;
      int unsigned words[KGA_RECORD_WORDS];
      int sat;
      real doppler;
      real rate;
      real middle;
      real phase;
      real true_cell;
      real true_hz;
      real found_hz;
      real distance;
      int peak_cell;
      int bin;

      // Satellite
      kgm_sig_init(seed);
      kgm_sig_noise(KGM_PATH_L1, 3.0);
      kgm_sig_noise(KGM_PATH_L5, 3.0);
      doppler = uniform(-DOPPLER_MAX_HZ, DOPPLER_MAX_HZ);
      rate = uniform(-1.0, 1.0);
      sat = kgm_sig_add_sat(
          KGM_PATH_L1,
          L1_IF_HZ,
          doppler,
          rate,
          GPS_L1_HZ,
          CHIP_HZ,
          uniform(
              0.0, real'(CODE_CHIPS)
          ),
          CN0_DBHZ,
          KGM_MOD_BPSK
      );
      kgm_sig_sat_lfsr(sat, KGM_COMP_DATA, 10, CA_FEEDBACK1, CA_OUTPUT1, CA_INIT, CA_FEEDBACK2,
                       ca_selector(), CA_INIT, CODE_CHIPS);
      kgm_sig_sat_data(sat, 20);
      kgm_sig_sat_lfsr_get(sat, KGM_COMP_DATA, feedback1, output1, init1, feedback2, output2,
                           init2);

      // Sample path from count 0
      kgm_fe_restart(0, nco_word(L1_IF_HZ), 0, 0);
      kgm_mit_config(L1_BAND, 0, 32'h7FFF, 0, 1, SCALE_START, 64, 256);
      kgm_mit_restart();
      synthesize(last_index);

      // Capture, spectrum build and search
      kgm_acq_reset(POINTS_MAX);
      void'(kgm_acq_write(
          KGA_REG_SIZE, {10'd0, 6'(DOPPLER_BINS), 4'd0, 4'(BLOCKS), 4'd0, 4'(LOG2_POINTS)}
      ));
      void'(kgm_acq_write(KGA_REG_DECIM, DECIMATION));
      void'(kgm_acq_write(KGA_REG_LENGTH, BLOCKS * points));
      void'(kgm_acq_write(KGA_REG_WINDOW, WINDOW));
      void'(kgm_acq_write(KGA_REG_CODE + 4, {8'd0, 8'd1, 2'd0, 14'(CODE_CHIPS)}));
      void'(kgm_acq_write(KGA_REG_CODE + 8, {2'd0, 14'(output1), 2'd0, 14'(feedback1)}));
      void'(kgm_acq_write(KGA_REG_CODE + 12, init1));
      void'(kgm_acq_write(KGA_REG_CODE + 16, {2'd0, 14'(output2), 2'd0, 14'(feedback2)}));
      void'(kgm_acq_write(KGA_REG_CODE + 20, init2));
      void'(kgm_acq_write(KGA_REG_DOPPLER_INDEX, 0));
      for (int d = 0; d < DOPPLER_BINS; d++) begin
        real hz = real'(d - DOPPLER_BINS / 2) * SPACING_HZ;

        void'(kgm_acq_write(
            KGA_REG_DOPPLER_DATA, 32'(longint'($floor(hz / rate_hz * 4294967296.0 + 0.5)))
        ));
      end
      void'(kgm_acq_write(KGA_REG_CTRL, ACQ_START_CAPTURE));
      if (kgm_acq_finish(KGA_STATUS_DONE, first_index * L1_DECIMATION, BLOCKS * points) != 0)
        fail("capture refused by the model");
      void'(kgm_acq_record_pop(words));
      void'(kgm_acq_write(KGA_REG_CTRL, ACQ_START_BUILD));
      finish("spectrum build");
      void'(kgm_acq_record_pop(words));
      void'(kgm_acq_write(KGA_REG_CTRL, ACQ_START_SEARCH));
      finish("search");
      while (kgm_acq_record_pop(words) != 0 && words[0][3:0] != KGA_KIND_SUMMARY);

      // Truth at the middle of decimated sample 0, whose ring samples lie in
      // [0, D / 2^16) on average, and at the middle of the capture
      middle = real'(first_index) + real'(DECIMATION) / 65536.0 / 2.0;
      phase =
          kgm_sig_sat_code_phase(sat, longint'($floor(middle * L1_DECIMATION - L1_GROUP_DELAY)));
      true_cell = -phase * real'(points) / real'(CODE_CHIPS);
      true_cell = true_cell - real'(points) * $floor(true_cell / real'(points));
      true_hz = doppler + rate * real'(BLOCKS) * 0.5e-3;

      peak_cell = int'(words[1][31:16]);
      bin = int'(words[1][7:0]);
      found_hz = real'(bin - DOPPLER_BINS / 2) * SPACING_HZ;
      distance = real'(peak_cell) - true_cell;
      distance = distance - real'(points) * $floor(distance / real'(points) + 0.5);
      if (distance < 0.0) distance = -distance;

      if (distance <= 1.0 && found_hz - true_hz <= SPACING_HZ && true_hz - found_hz <= SPACING_HZ)
      begin
        found++;
      end else begin
        $display(
            "tb_acq_model: miss, seed %0d: code peak_cell %0d against %0.2f, Doppler %0.0f Hz against %0.1f Hz, peak %0d, second %0d, floor %0d, status %0d",
            seed, peak_cell, true_cell, found_hz, true_hz, words[2], words[3], words[4],
            words[0][23:16]);
      end
    end

    percent = 100.0 * real'(found) / real'(DETECTION_CASES);
    $display(
        "tb_acq_model: detection at %0.0f dB-Hz, 1 ms coherent, %0d noncoherent, N = %0d, %0d bins of %0.0f Hz: %0d of %0d found (%0.1f%%, target %0d%%), make test row acq_model_detection",
        CN0_DBHZ, BLOCKS, points, DOPPLER_BINS, SPACING_HZ, found, DETECTION_CASES, percent,
        DETECTION_PERCENT);
    if (found * 100 < DETECTION_PERCENT * DETECTION_CASES) fail("detection below the target");
    if (kgm_acq_errors() != 0) fail("the acquisition model reported errors");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  initial begin
    automatic string test_name = "fft";
    automatic int unsigned first_seed = 1;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("first_seed=%d", first_seed));
    case (test_name)
      "fft": test_fft();
      "detection": test_detection(longint'(first_seed));
      default: fail({"no test named ", test_name});
    endcase
    if (errors != 0) $error("tb_acq_model: %s FAILED with %0d errors", test_name, errors);
    else $display("tb_acq_model: %s PASSED", test_name);
    $finish;
  end

endmodule
