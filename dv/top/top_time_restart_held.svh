// ============================================================================
// top_time_restart_held.svh : restarts behind a disabled measurement ring
// ============================================================================

localparam int HELD_RESTART_ROUNDS = 3;
localparam int HELD_RESTARTS[HELD_RESTART_ROUNDS] = '{2, 3, 5};
localparam int HELD_SETTLE_CYCLES = 2000;

// Restarts `restarts` times with the ring disabled, then enables it and
// expects the timebase record of the last restart alone
task automatic held_restarts(input int restarts);
  int none[$];
  int unsigned size = 1 << MEASURE_RING_LOG2;
  int unsigned pointer;
  int unsigned found = 0;
  int unsigned words[16];
  logic [31:0] write_pointer;
  logic [31:0] status;
  logic [31:0] count_low;
  logic [31:0] count_high;
  longint unsigned c0;
  bit ok;

  wait_core(HELD_SETTLE_CYCLES);
  time_drain_once();
  pointer = time_ring_read_pointer;
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h0);
  for (int k = 0; k < restarts; k++) begin
    time_restart(none, ok);
    if (!ok) return;
  end
  u_axil.read(REG_SAMPLE_STATUS, status);
  u_axil.read(REG_RESTART_COUNT_LO, count_low);
  u_axil.read(REG_RESTART_COUNT_HI, count_high);
  c0 = {count_high, count_low};

  // The drain is held, and a pass already under way is let finish, so the
  // records are read here first
  time_drain_hold = 1'b1;
  wait_core(2 * TIME_DRAIN_CYCLES);
  u_axil.write(ring_reg(RING_MEASURE, RING_CTRL), 32'h1);
  wait_core(HELD_SETTLE_CYCLES);
  u_axil.read(ring_reg(RING_MEASURE, RING_WRITE), write_pointer);
  while (pointer != write_pointer) begin
    time_read_record(pointer, words);
    if (words[0][3:0] == KIND_TIMEBASE) begin
      found++;
      $display("tb_top: %0d restarts held: timebase record of restart %0d, C0 %0d", restarts,
               words[0][23:16], {words[2], words[1]});
      if (words[0][23:16] != status[23:16] || {words[2], words[1]} != c0) begin
        fail($sformatf("%0d restarts held: timebase record of restart %0d with C0 %0d, want restart %0d with C0 %0d",
                       restarts, words[0][23:16], {words[2], words[1]}, status[23:16], c0));
      end
    end
    pointer = (pointer + RECORD_BYTES) % size;
  end
  if (found != 1) begin
    fail($sformatf("%0d restarts held: %0d timebase records, want only that of restart %0d",
                   restarts, found, status[23:16]));
  end
  time_drain_hold = 1'b0;
  time_drain_once();
endtask

task automatic test_time_restart_held();
  build_sky();
  choose_sample_settings();
  time_test_start();
  for (int round = 0; round < HELD_RESTART_ROUNDS; round++) held_restarts(HELD_RESTARTS[round]);
  channel_test_end();
  time_test_end("top_time_restart_held");
endtask
