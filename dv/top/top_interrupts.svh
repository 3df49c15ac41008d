// ============================================================================
// top_interrupts.svh : interrupt sources, mask, clear and outputs
// ============================================================================

localparam int IRQ_SETTLE_CYCLES = 8;
localparam int PUSHES_MAX = 300;

// ============================================================================
// Helpers
// ============================================================================

function automatic logic [3:0] irq_expected(input logic [INT_SOURCES-1:0] status,
                                            input logic [INT_SOURCES-1:0] mask);
  logic [INT_SOURCES-1:0] enabled = status & mask;

  return {
    |(enabled & INT_GROUP_RING),
    |(enabled & INT_GROUP_ACQ),
    |(enabled & INT_GROUP_TIME),
    |(enabled & INT_GROUP_ERROR)
  };
endfunction

// Sets the mask and compares the four outputs once they have settled
task automatic check_irq_outputs(input logic [INT_SOURCES-1:0] status,
                                 input logic [INT_SOURCES-1:0] mask, input string what);
  logic [3:0] want = irq_expected(status, mask);
  logic [3:0] seen;

  u_axil.write(REG_INT_MASK, 32'(mask));
  wait_core(IRQ_SETTLE_CYCLES);
  seen = {irq_ring, irq_acq, irq_time, irq_error};
  if (seen !== want) begin
    fail($sformatf(
         "%s: status 0x%04h, mask 0x%04h: ring, acq, time, error %04b, expected %04b",
         what,
         status,
         mask,
         seen,
         want
         ));
  end
endtask

// The source alone sets its bit and raises its own output only through the mask
task automatic check_source(input int source, input string what);
  logic [31:0] status;

  u_axil.read(REG_INT_STATUS, status);
  if (!status[source]) begin
    fail($sformatf("%s: INT_STATUS 0x%04h without bit %0d", what, status, source));
    return;
  end
  check_irq_outputs(status[INT_SOURCES-1:0], '0, {what, ", mask clear"});
  check_irq_outputs(status[INT_SOURCES-1:0], INT_SOURCES'(1) << source, {what, ", own bit"});
  // Histogram windows keep closing, so that bit stays out of the mask.
  check_irq_outputs(
      status[INT_SOURCES-1:0],
      ~(INT_SOURCES'(1) << source) & ~status[INT_SOURCES-1:0] & ~(INT_SOURCES'(1) << INT_HISTOGRAM),
      {what, ", other bits"});
  u_axil.write(REG_INT_MASK, 32'h0);
endtask

// An L1/E1 channel with a 1,023-chip LFSR code, one period an epoch, and
// no secondary code. Every field passes the START checks.
localparam logic [31:0] QUEUE_FILL_CONFIG[22] = '{
    32'h0000_0200,  // CH_CTRL: L1/E1, BPSK, LFSR codes, dumps on
    32'h0001_03FF,  // CH_CODE: L = 1023, M = 1
    32'h0000_0101,  // CH_SECONDARY: no secondary codes
    32'h0000_0000,
    32'h0200_0204,  // CH_PILOT_LFSR1
    32'h0000_03FF,
    32'h0006_03A6,  // CH_PILOT_LFSR2
    32'h0000_03FF,
    32'h0200_0204,  // CH_DATA_LFSR1
    32'h0000_03FF,
    32'h0006_03A6,  // CH_DATA_LFSR2
    32'h0000_03FF,
    32'h0000_0000,
    32'h0000_0000,
    32'hFF80_FE00,  // CH_TAPS_EARLY
    32'h0200_0080,  // CH_TAPS_LATE
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0CCC_CCCD,  // CH_START_CODE_RATE: 1.023 Mchip/s at 20.46 Msps
    32'h0000_0000
};

// Writes the configuration words of an idle channel. A block without the
// channel contexts answers the window with SLVERR, which the channel tests
// check, so the response is only reported here.
task automatic configure_queue_fill_channel(input int channel);
  int unsigned refused_words = 0;

  u_axil.write(REG_CH_SELECT, 32'(channel));
  u_axil.write(REG_CH_WORD, 32'h0);
  u_axil.check_bresp = 1'b0;
  foreach (QUEUE_FILL_CONFIG[word]) begin
    u_axil.write(REG_CH_DATA, QUEUE_FILL_CONFIG[word]);
    if (u_axil.last_bresp != RESP_OKAY) refused_words++;
  end
  u_axil.check_bresp = 1'b1;
  if (refused_words != 0) begin
    $display("tb_top: channel window answered %0d of %0d configuration writes with an error",
             refused_words, $size(QUEUE_FILL_CONFIG));
  end
endtask

task automatic push_command(input logic [3:0] opcode, input int channel, input int unsigned epoch,
                            input logic [63:0] payload, input logic [7:0] tag,
                            output logic [1:0] resp);
  u_axil.write(REG_CMD_WORD0, {tag, 9'd0, 7'(channel), 4'd0, opcode});
  u_axil.write(REG_CMD_WORD0 + 16'h4, epoch);
  u_axil.write(REG_CMD_WORD0 + 16'h8, payload[31:0]);
  u_axil.check_bresp = 1'b0;
  u_axil.write(REG_CMD_WORD3, payload[63:32]);
  u_axil.check_bresp = 1'b1;
  resp = u_axil.last_bresp;
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_interrupts();
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] refused;
  logic [1:0] resp;
  logic [INT_SOURCES-1:0] expected;
  logic [INT_SOURCES-1:0] mask;
  int unsigned pushes;
  int unsigned elapsed;
  bit ring_or_acq_seen;

  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;
  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);

  // Every output low with no source set
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'h7FFF);
  check_irq_outputs('0, '1, "no source");
  u_axil.write(REG_INT_MASK, 32'h0);

  // Ring and acquisition sources cannot fire while the rings are disabled
  // and no acquisition job runs, so their outputs are watched throughout.
  ring_or_acq_seen = 1'b0;
  fork
    begin
      forever begin
        @(posedge core_clk);
        if (irq_ring !== 1'b0 || irq_acq !== 1'b0) ring_or_acq_seen = 1'b1;
      end
    end
  join_none

  // ==========================================================================
  // TIMEBASE and HISTOGRAM from opening the timebase
  // ==========================================================================

  configure_sample_path();
  u_axil.write(REG_SAMPLE_TIMEOUT, 32'd300);
  open_timebase();
  check_source(INT_TIMEBASE, "TIMEBASE");

  u_axil.poll(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM, 32'(1) << INT_HISTOGRAM, 2000, data);
  check_source(INT_HISTOGRAM, "HISTOGRAM");

  // Cleared just after a window, it stays clear until the next one
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM);
  u_axil.poll(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM, 32'(1) << INT_HISTOGRAM, 2000, data);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_HISTOGRAM);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_HISTOGRAM);
  wait_core(IRQ_SETTLE_CYCLES);
  if (irq_time !== 1'b0) fail("irq_time high after HISTOGRAM was cleared");
  u_axil.poll(REG_INT_STATUS, 32'(1) << INT_HISTOGRAM, 32'(1) << INT_HISTOGRAM, 2000, data);
  wait_core(IRQ_SETTLE_CYCLES);
  if (irq_time !== 1'b1) fail("irq_time low after the next histogram window");
  u_axil.write(REG_INT_MASK, 32'h0);

  // ==========================================================================
  // CLOCK_LOST from a stopped ADC clock
  // ==========================================================================

  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_CLOCK_LOST);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_CLOCK_LOST);
  stop_adc_clock(300 + LOST_SLACK_CYCLES + LOST_PORT_CYCLES + 64, elapsed);
  check_lost_delay(elapsed, 300, "CLOCK_LOST");
  start_adc_clock();
  u_axil.poll(REG_SAMPLE_STATUS, 32'h2, 32'h0, 50, data);
  u_axil.write(REG_INT_MASK, 32'h0);
  check_source(INT_CLOCK_LOST, "CLOCK_LOST");

  // ==========================================================================
  // CMD_REFUSED from a push
  // ==========================================================================

  // A valid channel starts at a sample far in the future, so it never
  // reaches the epochs that the rate commands name, and they stay queued
  // until a push is refused.
  configure_queue_fill_channel(0);
  u_axil.read(REG_CMD_REFUSED, refused);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_CMD_REFUSED);
  resp = RESP_OKAY;
  for (pushes = 0; pushes < PUSHES_MAX && resp == RESP_OKAY; pushes++) begin
    push_command((pushes == 0) ? OPCODE_START : OPCODE_CODE_RATE, 0,
                 (pushes == 0) ? 0 : 16 + pushes,
                 (pushes == 0) ? 64'h4000_0000_0000_0000 : 64'h0100_0000, 8'(pushes), resp);
    if (resp != RESP_OKAY && resp != RESP_SLVERR) fail($sformatf("push response %0d", resp));
  end
  $display("tb_top: push %0d refused", pushes);
  if (resp != RESP_SLVERR) fail($sformatf("no push refused in %0d", PUSHES_MAX));
  u_axil.read_expect(REG_CMD_REFUSED, refused + 1);
  u_axil.read(REG_CMD_LEVEL, data);
  $display("tb_top: CMD_LEVEL %0d after the refusal", data);
  if (data > 256) fail($sformatf("CMD_LEVEL %0d above the queue size", data));
  check_source(INT_CMD_REFUSED, "CMD_REFUSED");

  // A push with a strobe clear returns SLVERR and is not counted
  u_axil.write(REG_CMD_WORD3, 32'h0, 4'b1011, RESP_SLVERR);
  u_axil.read_expect(REG_CMD_REFUSED, refused + 1);

  // ==========================================================================
  // LOAD_ERROR from a load
  // ==========================================================================

  u_memory.add_error_range(40'h00_0010_0000, 40'h00_0010_0FFF, RESP_SLVERR, 1'b1, 1'b0);
  run_load(40'h00_000F_F000, 512, 0, "load for LOAD_ERROR", data);
  u_memory.clear_error_ranges();
  u_axil.read_expect(REG_LOAD_STATUS, 32'h2, 32'h3);
  check_source(INT_LOAD_ERROR, "LOAD_ERROR");

  // ==========================================================================
  // Mask patterns over the sources now set
  // ==========================================================================

  // Closing the timebase stops the histogram windows, so the status holds.
  u_axil.write(REG_SAMPLE_CTRL, 32'h0);
  u_monitor.stop();
  wait_core(200);
  u_axil.read(REG_INT_STATUS, status);
  expected = (INT_SOURCES'(1) << INT_TIMEBASE) | (INT_SOURCES'(1) << INT_HISTOGRAM) |
      (INT_SOURCES'(1) << INT_CLOCK_LOST) | (INT_SOURCES'(1) << INT_CMD_REFUSED) |
      (INT_SOURCES'(1) << INT_LOAD_ERROR);
  if (status[INT_SOURCES-1:0] !== expected) begin
    fail($sformatf("INT_STATUS 0x%04h with every source fired, expected 0x%04h", status, expected));
  end
  for (int round = 0; round < 24; round++) begin
    mask = INT_SOURCES'($urandom);
    check_irq_outputs(expected, mask, $sformatf("mask round %0d", round));
  end

  // ==========================================================================
  // Clearing
  // ==========================================================================

  u_axil.write(REG_INT_MASK, 32'h7FFF);

  // Zeros, and ones under a clear strobe, leave every bit set
  u_axil.write(REG_INT_STATUS, 32'h0);
  u_axil.read_expect(REG_INT_STATUS, 32'(expected), 32'h7FFF);
  u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF, 4'b1101);
  u_axil.read_expect(REG_INT_STATUS, 32'(expected), 32'h7FFF);

  // One bit at a time, in random order
  while (expected != '0) begin
    int source;

    do source = $urandom_range(INT_SOURCES - 1); while (!expected[source]);
    u_axil.write(REG_INT_STATUS, 32'(1) << source);
    expected[source] = 1'b0;
    u_axil.read_expect(REG_INT_STATUS, 32'(expected), 32'h7FFF);
    wait_core(IRQ_SETTLE_CYCLES);
    if ({irq_ring, irq_acq, irq_time, irq_error} !== irq_expected(expected, '1)) begin
      fail($sformatf(
           "outputs %04b after the clear of bit %0d, expected %04b",
           {
             irq_ring, irq_acq, irq_time, irq_error
           },
           source,
           irq_expected(
               expected, '1
           )
           ));
    end
  end

  // The load error flag is cleared on its own register
  u_axil.read_expect(REG_LOAD_STATUS, 32'h2, 32'h3);
  u_axil.write(REG_LOAD_STATUS, 32'h2);
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);

  disable fork;
  if (ring_or_acq_seen) fail("irq_ring or irq_acq rose with no ring or acquisition source");
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'h001F);
endtask
