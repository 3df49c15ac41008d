// ============================================================================
// top_time_tic_burst.svh : three TIC_NOW writes in a row, spacing swept
// ============================================================================

localparam int BURST_WRITES = 3;
localparam int BURST_STATUS_DELAY = 30;
localparam int BURST_SPACINGS = 7;
localparam int BURST_SPACING[BURST_SPACINGS] = '{0, 0, 1, 2, 3, 4, 6};

longint unsigned burst_high[BURST_WRITES];

// L at the latest moment the write can reach the unit
task automatic burst_note_high(input int index);
  wait_core(TIC_NOW_CYCLES);
  burst_high[index] = latest_high();
endtask

// Three TIC_NOW writes, each `spacing` idle cycles after the previous
// response, then TIC_STATUS 30 cycles after the last against the model
task automatic burst_tic_now(input int spacing, input int round);
  string label = $sformatf("round %0d, %0d idle cycles between writes", round, spacing);
  longint unsigned low[BURST_WRITES];
  int outcome[BURST_WRITES];
  int number = kgt_tic_number();
  int done = kgt_records(KIND_TIC_DONE);
  bit refused;
  logic [31:0] status;
  bit ok;

  time_tic_latest();
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  for (int k = 0; k < BURST_WRITES; k++) begin
    automatic int index = k;

    if (k != 0) wait_core(spacing);
    low[k] = latest_low();
    u_axil.write(REG_TIC_CTRL, 32'(1) << TIC_CTRL_NOW);
    fork
      burst_note_high(index);
    join_none
  end
  u_axil.valid_delay_max = 2;
  u_axil.ready_delay_max = 2;
  wait_core(BURST_STATUS_DELAY);
  u_axil.read(REG_TIC_STATUS, status);

  // The model takes the writes in order, the third settled from TIC_STATUS
  // where the completions it needs are not yet in
  for (int k = 0; k < BURST_WRITES; k++) begin
    outcome[k] = kgt_tic_now(low[k], burst_high[k]);
    if (outcome[k] == KGT_TIC_OPEN) begin
      kgt_tic_outcome(status[TIC_STATUS_REFUSED] ? 0 : 1);
      outcome[k] = status[TIC_STATUS_REFUSED] ? KGT_TIC_REFUSED : KGT_TIC_SET;
    end
  end
  refused = outcome[BURST_WRITES-1] == KGT_TIC_REFUSED;
  $display("tb_top: %s: TIC_STATUS 0x%08h, model outcomes %0d %0d %0d", label, status,
           outcome[0], outcome[1], outcome[2]);
  if (outcome[0] != KGT_TIC_SET || outcome[1] != KGT_TIC_SET) begin
    fail($sformatf("%s: the model refuses one of the first two TICs", label));
  end
  if (status[TIC_STATUS_REFUSED] != refused || int'(status[15:8]) != kgt_tic_number() ||
      status[1:0] != 2'd2) begin
    fail($sformatf("%s: TIC_STATUS 0x%08h, want NUMBER %0d, PENDING 2 and REFUSED %0d", label,
                   status, kgt_tic_number(), refused));
  end
  if (refused) begin
    time_tics_refused++;
    u_axil.write(REG_TIC_STATUS, 32'(1) << TIC_STATUS_REFUSED);
  end

  time_wait_done(done + int'(kgt_tic_number() - number + 256) % 256, TIME_DONE_CYCLES, ok);
  time_tic_status_check({label, ", completed"});
endtask

task automatic test_time_tic_burst();
  build_sky();
  choose_sample_settings();
  time_test_start();
  for (int round = 0; round < BURST_SPACINGS; round++) burst_tic_now(BURST_SPACING[round], round);
  channel_test_end();
  time_test_end("top_time_tic_burst");
endtask
