// ============================================================================
// tb_gates_reset.sv : netlist leaving reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module tb_gates_reset;
  import tb_top_pkg::*;

  parameter int NUM_CHANNELS = 128;
  parameter int NUM_ENGINES = 2;
  parameter int NUM_LANES = 8;
  parameter int FFT_MAX_POINTS = 16384;

  parameter int CORE_RESET_CYCLES = 20;
  parameter int ADC_RESET_CYCLES = 6;
  localparam int CORE_CHECK_CYCLES = 600;
  localparam int ADC_CHECK_CYCLES = 100;
  localparam int RESPONSE_CYCLES = 32;
  localparam int CYCLE_LIMIT = 20_000;
  localparam int REPORT_LIMIT = 20;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic core_clk = 1'b0;
  logic adc_clk = 1'b0;

  // Both resets are asserted from time 0, before the first clock edge.
  logic core_rst_n = 1'b0;
  logic adc_rst_n = 1'b0;

  localparam int CORE_HIGH_PS = CORE_PERIOD_PS / 2 + 1;
  localparam int CORE_LOW_PS = CORE_PERIOD_PS - CORE_HIGH_PS;
  localparam int ADC_HIGH_PS = ADC_PERIOD_PS / 2 + 1;
  localparam int ADC_LOW_PS = ADC_PERIOD_PS - ADC_HIGH_PS;

  initial begin
    forever begin
      #(CORE_LOW_PS) core_clk = 1'b1;
      #(CORE_HIGH_PS) core_clk = 1'b0;
    end
  end

  initial begin
    #($urandom_range(ADC_PERIOD_PS));
    forever begin
      #(ADC_LOW_PS) adc_clk = 1'b1;
      #(ADC_HIGH_PS) adc_clk = 1'b0;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  `include "tb_top_signals.svh"

  // Inputs idle from time 0
  initial begin
    adc_l1_i       = 4'd8;
    adc_l1_q       = 4'd8;
    adc_l5         = 4'd8;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = 3'd0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = 3'd0;
    s_axil_rready  = 1'b1;
    m_axi_awready  = 1'b1;
    m_axi_wready   = 1'b1;
    m_axi_bvalid   = 1'b0;
    m_axi_bid      = '0;
    m_axi_bresp    = RESP_OKAY;
    m_axi_arready  = 1'b1;
    m_axi_rvalid   = 1'b0;
    m_axi_rid      = '0;
    m_axi_rdata    = '0;
    m_axi_rresp    = RESP_OKAY;
    m_axi_rlast    = 1'b0;
  end

  kg_top #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_ENGINES   (NUM_ENGINES),
      .NUM_LANES     (NUM_LANES),
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_dut (
      `include "tb_top_connections.svh"
  );

  // Known ADC codes that change every sample
  always @(posedge adc_clk) begin
    adc_l1_i <= 4'($urandom);
    adc_l1_q <= 4'($urandom);
    adc_l5   <= 4'($urandom);
  end

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  localparam int CORE_CONTROLS = 34;
  localparam int ADC_CONTROLS = 4;

  localparam string CORE_CONTROL_NAMES[CORE_CONTROLS] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_bresp",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axil_rresp",
      "m_axi_awvalid",
      "m_axi_awid",
      "m_axi_awlen",
      "m_axi_awsize",
      "m_axi_awburst",
      "m_axi_awlock",
      "m_axi_awcache",
      "m_axi_awprot",
      "m_axi_awqos",
      "m_axi_wvalid",
      "m_axi_wstrb",
      "m_axi_wlast",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_arid",
      "m_axi_arlen",
      "m_axi_arsize",
      "m_axi_arburst",
      "m_axi_arlock",
      "m_axi_arcache",
      "m_axi_arprot",
      "m_axi_arqos",
      "m_axi_rready",
      "irq_ring",
      "irq_acq",
      "irq_time",
      "irq_error"
  };

  localparam string ADC_CONTROL_NAMES[ADC_CONTROLS] = '{
      "agc_l1_gain",
      "agc_l5_gain",
      "pps_out",
      "pps_qerr_valid"
  };

  logic core_unknown[CORE_CONTROLS];
  logic adc_unknown [ ADC_CONTROLS];

  // Same order as the names above
  always_comb begin
    core_unknown = '{
        $isunknown(s_axil_awready),
        $isunknown(s_axil_wready),
        $isunknown(s_axil_bvalid),
        $isunknown(s_axil_bresp),
        $isunknown(s_axil_arready),
        $isunknown(s_axil_rvalid),
        $isunknown(s_axil_rresp),
        $isunknown(m_axi_awvalid),
        $isunknown(m_axi_awid),
        $isunknown(m_axi_awlen),
        $isunknown(m_axi_awsize),
        $isunknown(m_axi_awburst),
        $isunknown(m_axi_awlock),
        $isunknown(m_axi_awcache),
        $isunknown(m_axi_awprot),
        $isunknown(m_axi_awqos),
        $isunknown(m_axi_wvalid),
        $isunknown(m_axi_wstrb),
        $isunknown(m_axi_wlast),
        $isunknown(m_axi_bready),
        $isunknown(m_axi_arvalid),
        $isunknown(m_axi_arid),
        $isunknown(m_axi_arlen),
        $isunknown(m_axi_arsize),
        $isunknown(m_axi_arburst),
        $isunknown(m_axi_arlock),
        $isunknown(m_axi_arcache),
        $isunknown(m_axi_arprot),
        $isunknown(m_axi_arqos),
        $isunknown(m_axi_rready),
        $isunknown(irq_ring),
        $isunknown(irq_acq),
        $isunknown(irq_time),
        $isunknown(irq_error)
    };
    adc_unknown = '{
        $isunknown(agc_l1_gain),
        $isunknown(agc_l5_gain),
        $isunknown(pps_out),
        $isunknown(pps_qerr_valid)
    };
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors = 0;
  int unsigned reports = 0;
  int unsigned core_cycles = 0;
  int unsigned core_reset_edges = 0;
  int unsigned adc_reset_edges = 0;
  int unsigned core_checked = 0;
  int unsigned adc_checked = 0;

  function automatic void fail(input string message);
    errors++;
    if (reports < REPORT_LIMIT) begin
      reports++;
      $error("%s", message);
    end
  endfunction

  always @(posedge core_clk) begin
    core_cycles++;
    if (!core_rst_n) core_reset_edges++;
    if (core_cycles == CYCLE_LIMIT) begin
      $fatal(1, "tb_gates_reset: still running after %0d core cycles", CYCLE_LIMIT);
    end
  end

  always @(posedge adc_clk) begin
    if (!adc_rst_n) adc_reset_edges++;
  end

  // Outputs are sampled mid-cycle, where the zero-delay netlist has settled.
  // The values required during a reset hold from its second edge on, because
  // outputs start unknown and a synchronous reset acts at an edge.
  always @(negedge core_clk) begin
    if (core_rst_n === 1'b0 && core_reset_edges >= 2) begin
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0) begin
        fail($sformatf("AXI4-Lite ready or valid not low in core reset at %0t", $time));
      end
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 ||
          m_axi_bready !== 1'b1 || m_axi_rready !== 1'b1) begin
        fail($sformatf("AXI4 manager handshake outputs wrong in core reset at %0t", $time));
      end
      if ({irq_ring, irq_acq, irq_time, irq_error} !== 4'b0000) begin
        fail($sformatf("interrupt output not low in core reset at %0t", $time));
      end
    end
    if (core_rst_n === 1'b1) begin
      core_checked++;
      foreach (core_unknown[k]) begin
        if (core_unknown[k]) begin
          fail($sformatf("%s unknown in core cycle %0d", CORE_CONTROL_NAMES[k], core_checked));
        end
      end
    end
  end

  always @(negedge adc_clk) begin
    if (adc_rst_n === 1'b0 && adc_reset_edges >= 2) begin
      if (agc_l1_gain !== 8'd0 || agc_l5_gain !== 8'd0 || pps_out !== 1'b0 ||
          pps_qerr_valid !== 1'b0) begin
        fail($sformatf("AGC word or PPS output not cleared in ADC reset at %0t", $time));
      end
    end
    if (adc_rst_n === 1'b1) begin
      adc_checked++;
      foreach (adc_unknown[k]) begin
        if (adc_unknown[k]) begin
          fail($sformatf("%s unknown in ADC cycle %0d", ADC_CONTROL_NAMES[k], adc_checked));
        end
      end
    end
  end

  // ==========================================================================
  // Register accesses
  // ==========================================================================

  function automatic logic [31:0] build_word();
    return {
      12'd0,
      4'($clog2(FFT_MAX_POINTS)),
      4'(NUM_LANES),
      1'b0,
      3'(NUM_ENGINES),
      8'(NUM_CHANNELS % 256)
    };
  endfunction

  // Handshakes are decided on outputs sampled mid-cycle, because the cells
  // of the netlist update in the same time step as the clock edge.
  typedef enum {
    READ_ADDRESS,
    READ_DATA,
    WRITE_RESPONSE
  } handshake_e;

  function automatic logic handshake_output(input handshake_e which);
    case (which)
      READ_ADDRESS: return s_axil_arready;
      READ_DATA: return s_axil_rvalid;
      default: return s_axil_bvalid;
    endcase
  endfunction

  task automatic wait_mid_cycle(input handshake_e which, output bit seen);
    int unsigned waited = 0;

    @(negedge core_clk);
    seen = handshake_output(which) === 1'b1;
    while (!seen && waited < RESPONSE_CYCLES) begin
      @(negedge core_clk);
      seen = handshake_output(which) === 1'b1;
      waited++;
    end
  endtask

  // A read whose address phase starts at the next rising edge
  task automatic read_register(input logic [15:0] address, input logic [31:0] expected);
    bit seen;

    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address;
    wait_mid_cycle(READ_ADDRESS, seen);
    @(posedge core_clk);
    s_axil_arvalid <= 1'b0;
    if (!seen) begin
      fail($sformatf("read of 0x%04h not accepted within %0d cycles", address, RESPONSE_CYCLES));
      return;
    end

    wait_mid_cycle(READ_DATA, seen);
    if (!seen) begin
      fail($sformatf("read of 0x%04h not answered within %0d cycles", address, RESPONSE_CYCLES));
    end else if (s_axil_rresp !== RESP_OKAY || s_axil_rdata !== expected) begin
      fail($sformatf(
           "read of 0x%04h gave 0x%08h response %0d, expected 0x%08h OKAY",
           address,
           s_axil_rdata,
           s_axil_rresp,
           expected
           ));
    end
    @(posedge core_clk);
  endtask

  // Address and data are presented together and held until each is taken.
  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    int unsigned waited = 0;
    bit address_done = 0;
    bit data_done = 0;
    bit seen;

    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    while (!(address_done && data_done) && waited < RESPONSE_CYCLES) begin
      @(negedge core_clk);
      if (s_axil_awvalid && s_axil_awready === 1'b1) address_done = 1;
      if (s_axil_wvalid && s_axil_wready === 1'b1) data_done = 1;
      @(posedge core_clk);
      if (address_done) s_axil_awvalid <= 1'b0;
      if (data_done) s_axil_wvalid <= 1'b0;
      waited++;
    end
    if (!(address_done && data_done)) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      fail($sformatf("write of 0x%04h not accepted within %0d cycles", address, RESPONSE_CYCLES));
      return;
    end

    wait_mid_cycle(WRITE_RESPONSE, seen);
    if (!seen) begin
      fail($sformatf("write of 0x%04h not answered within %0d cycles", address, RESPONSE_CYCLES));
    end else if (s_axil_bresp !== RESP_OKAY) begin
      fail($sformatf("write of 0x%04h gave response %0d", address, s_axil_bresp));
    end
    @(posedge core_clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int unsigned unknown_at_start;
    logic [31:0] pattern;
    logic [3:0] opcode;

    // Outputs driven from registers are unknown before the first edge,
    // unless the simulator started the registers at known values.
    #1;
    unknown_at_start = 0;
    foreach (core_unknown[k]) unknown_at_start += core_unknown[k];
    foreach (adc_unknown[k]) unknown_at_start += adc_unknown[k];
    $display("tb_gates_reset: %0d of %0d control outputs unknown at time 1 ps", unknown_at_start,
             CORE_CONTROLS + ADC_CONTROLS);
    if (unknown_at_start == 0) begin
      fail("no control output is unknown before the first edge, so the start is not unknown");
    end

    // The first read starts on the first rising edge after the core release.
    fork
      begin
        repeat (CORE_RESET_CYCLES) @(posedge core_clk);
        core_rst_n <= 1'b1;
        read_register(REG_ID, ID_VALUE);
      end
      begin
        repeat (ADC_RESET_CYCLES) @(posedge adc_clk);
        adc_rst_n <= 1'b1;
      end
    join

    read_register(REG_BUILD, build_word());
    pattern = $urandom;
    write_register(REG_SCRATCH, pattern);
    read_register(REG_SCRATCH, pattern);

    // Commands that wait in the queue for a far start sample, with +commands
    if ($test$plusargs("commands")) begin

      // Every window word of the channel written first, because the
      // configuration is not reset and a START reads all of it
      write_register(REG_CH_SELECT, 32'd5);
      write_register(REG_CH_WORD, 32'd0);
      repeat (64) write_register(REG_CH_DATA, 32'd0);

      for (int push = 0; push < 3; push++) begin
        opcode = (push == 0) ? OPCODE_START : OPCODE_CODE_RATE;
        write_register(REG_CMD_WORD0, {8'(push), 9'd0, 7'd5, 4'd0, opcode});
        write_register(REG_CMD_WORD0 + 16'h4, push);
        write_register(REG_CMD_WORD0 + 16'h8, (push == 0) ? 32'h0 : 32'h0100_0000);
        write_register(REG_CMD_WORD3, (push == 0) ? 32'h4000_0000 : 32'h0);
      end
      $display("tb_gates_reset: 3 commands pushed");
    end

    wait (core_checked >= CORE_CHECK_CYCLES && adc_checked >= ADC_CHECK_CYCLES);
    @(posedge core_clk);

    $display("tb_gates_reset: %0d core and %0d ADC cycles checked after reset", core_checked,
             adc_checked);
    if (errors != 0) begin
      $error("tb_gates_reset: FAILED with %0d errors", errors);
    end else begin
      $display("tb_gates_reset: PASSED");
    end
    $finish;
  end

endmodule
