// ============================================================================
// tb_sample_monitor.sv : ADC port monitor feeding the sample path model
// ============================================================================

module tb_sample_monitor
  import tb_top_pkg::*;
  import kg_model_dpi::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] adc_l1_i,
    input logic [3:0] adc_l1_q,
    input logic [3:0] adc_l5,
    input logic [7:0] agc_l1_gain,
    input logic [7:0] agc_l5_gain
);

  localparam int HISTORY_LOG2 = 20;
  localparam int HISTORY = 1 << HISTORY_LOG2;

  // ==========================================================================
  // Receiver count and history
  // ==========================================================================

  // Codes kept by count, so the model can start from a restart count that
  // firmware learns only after the samples have passed.
  logic [11:0] history[HISTORY];

  longint unsigned count = 0;
  bit started = 1'b0;

  // ==========================================================================
  // Expected results, numbered from the restart
  // ==========================================================================

  mit_window_t mit_expected[BANDS][$];
  hist_window_t hist_expected[$];

  typedef struct {
    longint unsigned count;
    logic [7:0]      gain[2];
  } agc_check_t;

  agc_check_t  agc_checks       [$];

  bit          check_agc = 1'b1;
  int unsigned agc_compared = 0;
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("sample monitor: %s", message);
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic void push(input longint unsigned sample_count, input logic [11:0] codes);
    byte unsigned code_i = byte'(codes[3:0]);
    byte unsigned code_q = byte'(codes[7:4]);
    byte unsigned code_l5 = byte'(codes[11:8]);
    int mask;

    // Histograms and AGC
    if (kgm_hist_push(sample_count, code_i, code_q, code_l5) != 0) begin
      hist_window_t window;
      agc_check_t   check;

      for (int converter = 0; converter < CONVERTERS; converter++) begin
        for (int code = 0; code < HIST_BINS; code++) begin
          window.counts[converter][code] = 25'(kgm_hist_bin(converter, code));
        end
      end
      window.gain[0] = 8'(kgm_agc_gain(0));
      window.gain[1] = 8'(kgm_agc_gain(1));
      window.last_count = sample_count;
      hist_expected.push_back(window);

      check.count   = sample_count + AGC_SETTLE_PERIODS + 1;
      check.gain[0] = window.gain[0];
      check.gain[1] = window.gain[1];
      agc_checks.push_back(check);
    end

    // Front end and mitigation
    mask = kgm_fe_push(sample_count, code_i, code_q, code_l5);
    for (int band = 0; band < BANDS; band++) begin
      if (mask[band]) begin
        longint unsigned index;
        shortint value_i;
        shortint value_q;
        byte out_i;
        byte out_q;
        byte blanked;

        kgm_fe_output(band, index, value_i, value_q);
        if (kgm_mit_push(band, index, value_i, value_q, out_i, out_q, blanked) != 0) begin
          mit_window_t window;
          int unsigned power_in;
          int unsigned power_out;
          int blank_count;
          int scale;

          kgm_mit_window(band, power_in, power_out, blank_count, scale);
          window.power_in = power_in;
          window.power_out = power_out;
          window.blank_count = 11'(blank_count);
          window.scale = 12'(scale);
          mit_expected[band].push_back(window);
        end
      end
    end
  endfunction

  // Starts the model at restart count c0 and replays the samples since then.
  // Front-end and mitigation settings must be given to the model first.
  function automatic void start(input longint unsigned c0, input int unsigned nco_l1,
                                input int unsigned nco_g1, input int unsigned nco_l5);
    if (c0 > count || count - c0 >= HISTORY) begin
      fail($sformatf(
           "restart count %0d is outside the %0d samples kept before count %0d", c0, HISTORY, count
           ));
      return;
    end
    kgm_fe_restart(c0, nco_l1, nco_g1, nco_l5);
    kgm_mit_restart();
    kgm_hist_restart(c0);
    for (int band = 0; band < BANDS; band++) mit_expected[band].delete();
    hist_expected.delete();
    agc_checks.delete();
    agc_compared = 0;
    for (longint unsigned replay = c0; replay < count; replay++) begin
      push(replay, history[replay[HISTORY_LOG2-1:0]]);
    end
    started = 1'b1;
  endfunction

  function automatic void stop();
    started = 1'b0;
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================

  // The values read here are those the design samples at this edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      count   = 0;
      started = 1'b0;
    end else begin
      logic [11:0] codes;
      agc_check_t check;

      codes = {adc_l5, adc_l1_q, adc_l1_i};
      if ($isunknown(codes)) fail($sformatf("unknown ADC code at count %0d", count));

      // AGC word on the port once it has settled
      while (started && check_agc && agc_checks.size() != 0 && agc_checks[0].count <= count) begin
        check = agc_checks.pop_front();
        if (check.count == count) begin
          agc_compared++;
          if (agc_l1_gain !== check.gain[0] || agc_l5_gain !== check.gain[1]) begin
            fail($sformatf(
                 "AGC words %0d and %0d at count %0d, model %0d and %0d",
                 agc_l1_gain,
                 agc_l5_gain,
                 count,
                 check.gain[0],
                 check.gain[1]
                 ));
          end
        end
      end

      history[count[HISTORY_LOG2-1:0]] = codes;
      if (started) push(count, codes);
      count++;
    end
  end

endmodule
