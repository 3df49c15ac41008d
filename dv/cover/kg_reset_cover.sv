// ============================================================================
// kg_reset_cover.sv : cover points of resets in traffic
// ============================================================================

module kg_reset_cover (
    input logic core_clk,
    input logic core_rst_n,
    input logic adc_rst_n,
    input logic open,

    input logic awvalid,
    input logic wvalid,
    input logic bvalid,
    input logic arvalid,
    input logic rvalid
);

  typedef enum logic [2:0] {
    PHASE_IDLE           = 3'd0,
    PHASE_WRITE_REQUEST  = 3'd1,
    PHASE_WRITE_RESPONSE = 3'd2,
    PHASE_READ_REQUEST   = 3'd3,
    PHASE_READ_RESPONSE  = 3'd4,
    PHASE_ADC_STREAMING  = 3'd5
  } reset_phase_e;

  // Phase of each reset as it begins, counted when the first cycle after
  // it offers a read or a write
  covergroup cg_reset_phase with function sample (reset_phase_e phase);
    cp_phase: coverpoint phase {
      bins core_idle = {PHASE_IDLE};
      bins core_write_request = {PHASE_WRITE_REQUEST};
      bins core_write_response = {PHASE_WRITE_RESPONSE};
      bins core_read_request = {PHASE_READ_REQUEST};
      bins core_read_response = {PHASE_READ_RESPONSE};
      bins adc_streaming = {PHASE_ADC_STREAMING};
    }
  endgroup

  cg_reset_phase phases = new();

  reset_phase_e  phase;
  reset_phase_e  core_phase_q;
  logic          core_reset_q;
  logic          adc_reset_q;
  logic          adc_streaming_q;
  logic          access;

  assign access = awvalid || arvalid;

  always_comb begin
    if (bvalid) phase = PHASE_WRITE_RESPONSE;
    else if (rvalid) phase = PHASE_READ_RESPONSE;
    else if (awvalid || wvalid) phase = PHASE_WRITE_REQUEST;
    else if (arvalid) phase = PHASE_READ_REQUEST;
    else phase = PHASE_IDLE;
  end

  // The ADC reset is seen on core edges, which is enough for a cover point
  always_ff @(posedge core_clk) begin
    core_reset_q <= !core_rst_n;
    adc_reset_q  <= !adc_rst_n;
    if (core_rst_n && !core_reset_q) begin
      core_phase_q <= phase;
    end
    if (adc_rst_n && !adc_reset_q) begin
      adc_streaming_q <= open;
    end
    if (core_rst_n && core_reset_q && access) begin
      phases.sample(core_phase_q);
    end
    if (core_rst_n && adc_rst_n && adc_reset_q && adc_streaming_q && access) begin
      phases.sample(PHASE_ADC_STREAMING);
    end
  end

endmodule
