// ============================================================================
// top_notch_cw.svh : a CW or swept CW jammer on every sub-band
// ============================================================================

// Offsets from the sub-band centre, and sweeps of a quarter of the largest
// rate the lock bound allows on L1/E1 and G1 (a twentieth on L5/E5a, so the
// jammer stays in band)
localparam real NOTCH_CW_OFFSET_HZ[BANDS] = '{1.3e6, -0.9e6, 2.7e6};
localparam real NOTCH_SWEEP_OFFSET_HZ[BANDS] = '{-2.0e6, -0.5e6, -1.6e6};
localparam real NOTCH_SWEEP_SHARE[BANDS] = '{0.25, 0.25, 0.05};
localparam logic [31:0] NOTCH_CW_SETTING[BANDS] = '{32'h91, 32'h92, 32'h91};
localparam logic [31:0] NOTCH_SWEEP_SETTING[BANDS] = '{32'hA1, 32'hA1, 32'hA1};

task automatic notch_cw_run(input bit sweep);
  logic [31:0] setting[BANDS];
  int channels[$];
  bit ok;

  notch_sky();
  for (int band = 0; band < BANDS; band++) begin
    int shift;
    real rate = 0.0;

    setting[band] = sweep ? NOTCH_SWEEP_SETTING[band] : NOTCH_CW_SETTING[band];
    shift = int'(setting[band][7:4]);
    if (sweep) begin
      rate = NOTCH_SWEEP_SHARE[band] * NOTCH_BAND_RATE_HZ[band] * NOTCH_BAND_RATE_HZ[band] *
          real'(1 << shift) / 67108864.0;
    end
    notch_jammer(band, sweep ? NOTCH_SWEEP_OFFSET_HZ[band] : NOTCH_CW_OFFSET_HZ[band], 5.0, rate);
    $display("tb_top: %s jammer at %.3f MHz from the centre, sweep %.3g Hz/s, MIT_NOTCH 0x%02h",
             BAND_NAME[band], (sweep ? NOTCH_SWEEP_OFFSET_HZ[band] : NOTCH_CW_OFFSET_HZ[band]) / 1.0e6,
             rate, setting[band]);
  end
  notch_test_start(setting, 1'b0);
  notch_channels(channels, ok);
  if (!ok) return;
  notch_wait_dumps(channels, ok);
  if (!ok) return;
  foreach (notch_jammers[k]) notch_check_lock(notch_jammers[k], int'(setting[notch_jammers[k].band][1]));
  notch_test_end(sweep ? "top_notch_sweep" : "top_notch_cw", channels);
endtask

task automatic test_notch_cw();
  notch_cw_run(1'b0);
endtask

task automatic test_notch_sweep();
  notch_cw_run(1'b1);
endtask
