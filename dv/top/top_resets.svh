// ============================================================================
// top_resets.svh : each reset alone under traffic, and the first access
// ============================================================================

localparam int OPEN_BOUND_PERIODS = 16;
localparam int GAIN_BOUND_PERIODS = 16;

// ============================================================================
// Helpers
// ============================================================================

bit traffic_stop;

// Reads SCRATCH and ID back to back until told to stop, checking each value
task automatic register_traffic(input logic [31:0] scratch);
  while (!traffic_stop) begin
    u_axil.read_expect(REG_SCRATCH, scratch);
    u_axil.read_expect(REG_ID, ID_VALUE);
  end
endtask

// Gain words on the ports after a reset
task automatic check_gain_ports(input logic [7:0] l5_word, input string what);
  logic [31:0] gains;

  wait_adc(GAIN_BOUND_PERIODS);
  @(posedge core_clk);
  u_axil.read(REG_AGC_GAIN, gains);
  if (agc_l1_gain !== gains[7:0] || agc_l5_gain !== l5_word) begin
    fail($sformatf(
         "%s: AGC ports %0d and %0d, %0d ADC periods after release, words %0d and %0d",
         what,
         agc_l1_gain,
         agc_l5_gain,
         GAIN_BOUND_PERIODS,
         gains[7:0],
         l5_word
         ));
  end
endtask

// Registers that a core reset returns to their reset values
task automatic check_core_reset_values(input string what);
  $display("tb_top: %s: reset values", what);
  u_axil.read_expect(REG_SCRATCH, 32'h0);
  u_axil.read_expect(REG_SAMPLE_CTRL, 32'h0);
  u_axil.read_expect(REG_SAMPLE_TIMEOUT, 32'd1000);
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0);
  u_axil.read_expect(REG_HIST_CTRL, 32'd16, 32'h1F);
  u_axil.read_expect(REG_AGC_CTRL, 32'h8080_0100, 32'hFFFF_0F03);
  u_axil.read_expect(REG_AGC_GAIN, 32'h8080, 32'hFFFF);
  u_axil.read_expect(REG_INT_MASK, 32'h0, 32'h7FFF);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'h7FFF & ~(32'(1) << INT_TIMEBASE));
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);
  u_axil.read_expect(REG_CMD_REFUSED, 32'h0);
  u_axil.read_expect(REG_CMD_LEVEL, 32'h0);
  for (int ring = 0; ring < RINGS; ring++) begin
    u_axil.read_expect(ring_reg(ring, RING_CTRL), 32'h0, 32'h1);
    u_axil.read_expect(ring_reg(ring, RING_WRITE), 32'h0);
  end
  for (int band = 0; band < BANDS; band++) begin
    u_axil.read_expect(mit_reg(band, MIT_BLANK), 32'h0010_7FFF, 32'h03FF_FFFF);
    u_axil.read_expect(mit_reg(band, MIT_SEQUENCE), 32'h0, 32'hFFFF);
  end
endtask

logic [31:0] queued;

// Settings that differ from their reset values, for a core reset to undo
task automatic dirty_registers(input logic [31:0] scratch);
  u_axil.write(REG_SCRATCH, scratch);
  u_axil.write(REG_SAMPLE_TIMEOUT, 32'd777);
  u_axil.write(REG_INT_MASK, 32'h7FFF);
  u_axil.write(mit_reg(1, MIT_BLANK), 32'h0020_8123);

  // Commands that wait in the queue for a far start sample
  for (int push = 0; push < 3; push++) begin
    logic [1:0] resp;

    push_command((push == 0) ? OPCODE_START : OPCODE_CODE_RATE, 5, push,
                 (push == 0) ? 64'h4000_0000_0000_0000 : 64'h0100_0000, 8'(push), resp);
  end
  u_axil.read(REG_CMD_LEVEL, queued);
endtask

// One core reset placed by `phase`, released with the bus idle, then an
// access in the first cycle after release. A response phase waits for the
// response itself, held by the manager, because the read response comes
// some cycles after the address is accepted.
typedef enum int {
  PHASE_WRITE_REQUEST,
  PHASE_WRITE_RESPONSE,
  PHASE_READ_REQUEST,
  PHASE_READ_RESPONSE
} reset_phase_e;

task automatic core_reset_in_transfer(input reset_phase_e phase, input bit first_is_write);
  logic [31:0] scratch = $urandom;
  logic [31:0] pattern = $urandom;
  logic [31:0] data;
  int unsigned aborted_before;
  int unsigned hold = 1 + $urandom_range(5);
  string what = $sformatf("core reset in %s", phase.name());

  dirty_registers(scratch);
  aborted_before = u_axil.aborted;
  fork
    begin
      case (phase)
        PHASE_WRITE_REQUEST, PHASE_WRITE_RESPONSE: begin
          u_axil.hold_bready = (phase == PHASE_WRITE_RESPONSE);
          u_axil.write(REG_SCRATCH, pattern);
        end
        default: begin
          u_axil.hold_rready = (phase == PHASE_READ_RESPONSE);
          u_axil.read(REG_SCRATCH, data);
        end
      endcase
    end
    begin
      case (phase)
        PHASE_WRITE_RESPONSE: wait (u_axil.write_accepted && s_axil_bvalid);
        PHASE_READ_RESPONSE:  wait (u_axil.read_accepted && s_axil_rvalid);
        PHASE_WRITE_REQUEST:  wait (s_axil_awvalid || s_axil_wvalid);
        default:              wait (s_axil_arvalid);
      endcase
      repeat ($urandom_range(3)) @(posedge core_clk);
      @(posedge core_clk);
      core_rst_n <= 1'b0;
      repeat (hold) @(posedge core_clk);
    end
  join
  u_axil.hold_bready = 1'b0;
  u_axil.hold_rready = 1'b0;

  // Released with both channels of the driver free
  while (u_axil.write_busy || u_axil.read_busy) @(posedge core_clk);
  if (u_axil.aborted == aborted_before &&
      phase inside {PHASE_WRITE_RESPONSE, PHASE_READ_RESPONSE}) begin
    fail($sformatf("%s: the transfer was not cut", what));
  end
  u_axil.valid_delay_max = 0;
  core_rst_n <= 1'b1;
  if (first_is_write) begin
    u_axil.write(REG_SCRATCH, pattern);
    u_axil.valid_delay_max = 2;
    u_axil.read_expect(REG_SCRATCH, pattern);
  end else begin
    u_axil.read_expect(REG_SCRATCH, 32'h0);
    u_axil.valid_delay_max = 2;
  end
  $display("tb_top: %s for at least %0d cycles with %0d commands queued, first access a %s", what,
           hold, queued, first_is_write ? "write" : "read");
  if (first_is_write) u_axil.write(REG_SCRATCH, 32'h0);
  check_core_reset_values(what);
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_resets();
  int unsigned windows = 2;
  int unsigned hold;
  logic [31:0] data;
  logic [31:0] scratch;
  logic [31:0] restarts;
  longint unsigned c0;
  int unsigned loads_before;

  void'($value$plusargs("windows=%d", windows));
  build_sky();
  choose_sample_settings();
  u_adc.enable = 1'b1;

  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);
  configure_sample_path();
  open_timebase();
  compare_windows(1, 1'b1);

  // ==========================================================================
  // ADC reset alone, long and of one period
  // ==========================================================================

  for (int round = 0; round < 2; round++) begin
    hold = (round == 0) ? 30 + $urandom_range(30) : 1;
    scratch = $urandom;
    u_axil.write(REG_SCRATCH, scratch);
    u_axil.write(REG_INT_STATUS, 32'hFFFF_FFFF);
    u_axil.read(REG_SAMPLE_STATUS, restarts);
    $display("tb_top: ADC reset for %0d periods at count %0d", hold, u_monitor.count);

    traffic_stop = 1'b0;
    fork
      register_traffic(scratch);
      begin
        @(posedge adc_clk);
        adc_rst_n <= 1'b0;
        if (hold > 25) begin
          wait_adc(25);
          read_sequence_bases(1'b0, 1'b1);
          wait_adc(hold - 25);
        end else begin
          wait_adc(hold);
        end
        traffic_stop = 1'b1;
      end
    join

    // Access in the first core cycle after the release
    @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    u_axil.valid_delay_max = 0;
    fork
      u_axil.read_expect(REG_SCRATCH, ~scratch);
      u_axil.write(REG_SCRATCH, ~scratch);
    join
    u_axil.valid_delay_max = 2;
    u_axil.read_expect(REG_SCRATCH, ~scratch);

    // Timebase open within the bound, one more restart, near count zero
    wait_adc(OPEN_BOUND_PERIODS);
    u_axil.read_expect(REG_SAMPLE_STATUS, {restarts[31:16] + 16'd1, 16'h1}, 32'hFFFF_0003);
    u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_TIMEBASE, 32'(1) << INT_TIMEBASE);
    read_restart_count(0, u_monitor.count, c0);
    check_gain_ports(8'(sample_settings.agc_manual_l5), "ADC reset");

    if (round == 0) begin
      if (u_monitor.count + 64 >= (2 << sample_settings.hist_log2)) begin
        fail($sformatf("histogram base read too late, at count %0d", u_monitor.count));
      end
      read_sequence_bases(1'b1, 1'b0);
      sync_agc_gain();
      u_monitor.start(c0, sample_settings.nco[0], sample_settings.nco[1], sample_settings.nco[2]);
      compare_windows(windows, 1'b1);
    end
  end

  // ==========================================================================
  // Core reset alone, in each phase of a write and a read
  // ==========================================================================

  // The ADC side keeps its histogram window across a core reset, so only
  // the mitigation windows are compared after it.
  u_monitor.check_agc = 1'b0;
  u_monitor.stop();
  core_reset_in_transfer(PHASE_WRITE_REQUEST, 1'b0);
  core_reset_in_transfer(PHASE_WRITE_RESPONSE, 1'b1);
  core_reset_in_transfer(PHASE_READ_REQUEST, 1'b1);
  core_reset_in_transfer(PHASE_READ_RESPONSE, 1'b0);
  check_gain_ports(8'h80, "core reset");

  // ==========================================================================
  // Core reset during a code-memory load
  // ==========================================================================

  u_memory.latency_max = 120;
  u_axil.write(REG_LOAD_ADDR_LO, 32'h0004_0000);
  u_axil.write(REG_LOAD_ADDR_HI, 32'h0);
  u_axil.write(REG_LOAD_WORDS, 32'd3000);
  u_axil.write(REG_LOAD_TARGET, 32'd0);
  loads_before = u_memory.read_bursts;
  u_axil.write(REG_LOAD_CTRL, 32'h1);
  while (u_memory.read_bursts < loads_before + 4) @(posedge core_clk);
  @(posedge core_clk);
  core_rst_n <= 1'b0;

  // Held until the memory has returned every read it owes
  wait_core(2);
  while (u_memory.reads_outstanding != 0) @(posedge core_clk);
  $display("tb_top: core reset during a load after %0d read bursts",
           u_memory.read_bursts - loads_before);
  u_axil.valid_delay_max = 0;
  core_rst_n <= 1'b1;
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);
  u_axil.valid_delay_max = 2;
  loads_before = u_memory.read_bursts;
  wait_core(2000);
  if (u_memory.read_bursts != loads_before) begin
    fail($sformatf(
         "%0d read bursts after a core reset ended the load", u_memory.read_bursts - loads_before));
  end
  u_memory.latency_max = 40;

  // ==========================================================================
  // Sample path after the core resets
  // ==========================================================================

  configure_sample_path();
  open_timebase();
  u_axil.read_expect(REG_SAMPLE_STATUS, 32'h0001_0001, 32'hFFFF_0003);
  compare_windows(windows, 1'b0);
  check_latest_count();
endtask
