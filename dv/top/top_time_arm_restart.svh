// ============================================================================
// top_time_arm_restart.svh : TIC_NEXT_HI writes swept across a restart
// ============================================================================

localparam int ARM_AHEAD = 600;
localparam int ARM_OBSERVE = 200;
localparam int ARM_CLOSED_CYCLES = 100;
localparam int ARM_WINDOW = 16;
localparam int ARM_PERIOD = 8192;
localparam int ARM_RECORD_CYCLES = 4000;
localparam int ARM_ROUNDS = 30;
localparam int ARM_OFFSET[ARM_ROUNDS] = '{
    -32, -24, -17, -16, -15, -12, -8, -4, 0, 4, 8, 12, 14, 16, 18, 20, 22, 24,
    26, 28, 32, 48, 96, 200,
    -24, -8, 0, 16, 24, 64
};
localparam int ARM_PERIODIC_ROUNDS = 24;

// AXI4-Lite writes of TIC_NEXT_HI and SAMPLE_CTRL, the TIMEBASE interrupt
// and the first measurement-ring burst after the enable, in core cycles
bit              arm_watch = 1'b0;
longint unsigned arm_cycle = 0;
bit              arm_address_done = 1'b0;
bit              arm_data_done = 1'b0;
logic     [15:0] arm_address;
logic     [31:0] arm_data;
longint unsigned arm_hi_accept;
longint unsigned arm_hi_response;
longint unsigned arm_enable_accept;
longint unsigned arm_irq_at;
longint unsigned arm_record_at;

always @(posedge core_clk) begin
  arm_cycle++;
  if (arm_watch) begin
    if (s_axil_awvalid && s_axil_awready) begin
      arm_address_done = 1'b1;
      arm_address = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      arm_data_done = 1'b1;
      arm_data = s_axil_wdata;
    end
    if (arm_address_done && arm_data_done) begin
      if (arm_address == REG_TIC_NEXT_HI) arm_hi_accept = arm_cycle;
      if (arm_address == REG_SAMPLE_CTRL && arm_data[0]) arm_enable_accept = arm_cycle;
      arm_address_done = 1'b0;
      arm_data_done = 1'b0;
    end
    if (s_axil_bvalid && s_axil_bready && arm_address == REG_TIC_NEXT_HI) begin
      arm_hi_response = arm_cycle;
    end
    if (arm_enable_accept != 0 && arm_irq_at == 0 && irq_error) arm_irq_at = arm_cycle;
    if (arm_enable_accept != 0 && arm_record_at == 0 && m_axi_awvalid && m_axi_awready &&
        m_axi_awid == AXI_ID_W'(RING_MEASURE)) begin
      arm_record_at = arm_cycle;
    end
  end
end

function automatic longint arm_delta(input longint unsigned from, input longint unsigned to);
  return longint'(to) - longint'(from);
endfunction

// ============================================================================
// One write against one restart
// ============================================================================

// Each round takes two restarts, and the time model keeps 64.
//
// The timebase is closed, TIC_NEXT_LO is written, and TIC_NEXT_HI is written
// `offset` cycles before (negative) or after the write that sets ENABLE.
// The written count lies 600 counts ahead, so a TIC set soon after the
// restart was moved to C0, and one still armed was taken as written.
task automatic arm_round(input int round, input int offset, input bit periodic, output bit ok);
  int none[$];
  int number_before = kgt_tic_number();
  int done_before = kgt_records(KIND_TIC_DONE);
  string label;
  longint unsigned next;
  longint unsigned c0;
  logic [31:0] status;
  logic [31:0] count_low;
  logic [31:0] count_high;
  logic [31:0] data;
  bit moved;
  bit before_required;
  bit after_required;

  ok = 1'b1;

  // Closed timebase, the model's view held until the outcome is known
  time_restart_begin();
  time_tic_ctrl(periodic);
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  wait_core(ARM_CLOSED_CYCLES);
  feed_running = 1'b0;
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_TIMEBASE);
  next = u_monitor.count + ARM_AHEAD + $urandom_range(7);
  u_axil.write(REG_TIC_NEXT_LO, next[31:0]);

  // The two writes, back to back where the offset allows
  arm_hi_accept = 0;
  arm_hi_response = 0;
  arm_enable_accept = 0;
  arm_irq_at = 0;
  arm_record_at = 0;
  arm_watch = 1'b1;
  u_axil.valid_delay_max = 0;
  u_axil.ready_delay_max = 0;
  if (offset < 0) begin
    u_axil.write(REG_TIC_NEXT_HI, next[63:32]);
    wait_core(-offset);
    u_axil.write(REG_SAMPLE_CTRL, 32'h1);
  end else begin
    u_axil.write(REG_SAMPLE_CTRL, 32'h1);
    wait_core(offset);
    u_axil.write(REG_TIC_NEXT_HI, next[63:32]);
  end
  u_axil.valid_delay_max = 2;
  u_axil.ready_delay_max = 2;

  u_axil.poll(REG_SAMPLE_STATUS, 32'h1, 32'h1, 200, data);
  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  c0 = {count_high, count_low};
  timebase_count = c0;
  for (int k = 0; k < ARM_RECORD_CYCLES && arm_record_at == 0; k += 16) wait_core(16);
  arm_watch = 1'b0;
  if (arm_record_at == 0 || arm_irq_at == 0) begin
    fail($sformatf("round %0d: no %s within %0d cycles of the enable", round,
                   arm_irq_at == 0 ? "TIMEBASE interrupt" : "measurement-ring burst",
                   ARM_RECORD_CYCLES));
    ok = 1'b0;
    return;
  end

  // A write answered more than 16 cycles before ENABLE was set came before
  // the restart reached the unit by more than 16 cycles. A write accepted
  // after the timebase record went out came after the restart.
  before_required = arm_hi_response + ARM_WINDOW < arm_enable_accept;
  after_required = arm_hi_accept > arm_record_at;

  // Outcome, from TIC_STATUS once L is well past C0 and short of A - 64
  time_wait_count(c0 + ARM_OBSERVE);
  u_axil.read(REG_TIC_STATUS, status);
  moved = int'(status[15:8]) != number_before;
  label = $sformatf(
      "round %0d, offset %0d, %s: write answered %0d cycles from the enable, accepted %0d from the interrupt and %0d from the record",
      round,
      offset,
      periodic ? "periodic" : "one-shot",
      arm_delta(arm_enable_accept, arm_hi_response),
      arm_delta(arm_irq_at, arm_hi_accept),
      arm_delta(arm_record_at, arm_hi_accept));
  $display("tb_top: %s: %s", label, moved ? "moved to C0" : "taken as written");
  if (!status[TIC_STATUS_ARMED]) begin
    fail($sformatf("%s: TIC_STATUS 0x%08h, ARMED clear", label, status));
  end
  if (moved && !periodic) fail($sformatf("%s: a one-shot TIC set before its count", label));
  if (moved && after_required) fail($sformatf("%s: moved to C0, though written after the restart",
                                              label));
  if (!moved && periodic && before_required) begin
    fail($sformatf("%s: taken as written, though written before the restart", label));
  end

  // The model takes the write on the side it fell
  u_axil.read(REG_SAMPLE_STATUS, data);
  if (moved) begin
    kgt_tic_arm(next, c0, c0);
    kgt_timebase_restart(c0, int'(data[31:16]));
  end else begin
    kgt_timebase_restart(c0, int'(data[31:16]));
    kgt_tic_arm(next, c0, c0 + ARM_WINDOW);
  end
  kgm_chan_timebase();
  feed_from(c0);
  time_tic_watch  = 1'b1;
  time_drain_hold = 1'b0;
  time_wait_done(done_before + 1, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_tic_status_check(label);

  // End of the series: a restart forgets T_p, and a TIC armed at a passed
  // count is set at once and used up
  time_tic_ctrl(1'b0);
  time_restart(none, ok);
  if (!ok) return;
  time_tic_arm(latest_low());
  time_wait_done(done_before + 2, TIME_DONE_CYCLES, ok);
  if (!ok) return;
  time_tic_status_check({label, ", series ended"});
  u_axil.read_expect(REG_TIC_STATUS, 32'h0, 32'(1) << TIC_STATUS_ARMED);
endtask

task automatic test_time_arm_restart();
  bit ok;

  build_sky();
  choose_sample_settings();
  time_test_start();
  time_tic_period(ARM_PERIOD);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_TIMEBASE);
  for (int round = 0; round < ARM_ROUNDS; round++) begin
    arm_round(round, ARM_OFFSET[round], round < ARM_PERIODIC_ROUNDS, ok);
    if (!ok) break;
  end
  u_axil.write(REG_INT_MASK, 32'h0);
  channel_test_end();
  time_test_end("top_time_arm_restart");
endtask
