// ============================================================================
// kg_ingest_adc.sv : ADC capture, receiver count and restart answer
// ============================================================================

module kg_ingest_adc
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Converters
    input logic [ADC_W-1:0] l1_i,
    input logic [ADC_W-1:0] l1_q,
    input logic [ADC_W-1:0] l5,

    // Receiver count of the captured sample
    output logic [COUNT_W-1:0] count,
    output logic               count_valid,

    // Restart handshake
    input  logic request,
    output logic ack,
    output logic heartbeat,

    // Sample FIFO write side
    output logic                        fifo_valid,
    input  logic                        fifo_ready,
    output logic                        fifo_first,
    output logic [CONVERTERS*ADC_W-1:0] fifo_codes,

    // Count word of the first sample
    output logic               word_valid,
    input  logic               word_ready,
    output logic [COUNT_W-1:0] word_data,

    // Gain words
    input  logic                             gain_valid,
    input  logic [ADC_PATHS-1:0][GAIN_W-1:0] gain_data,
    output logic [   GAIN_W-1:0]             agc_l1_gain,
    output logic [   GAIN_W-1:0]             agc_l5_gain
);

  typedef enum logic {
    ADC_CLEAR = 1'b0,
    ADC_RUN   = 1'b1
  } adc_state_e;

  // ==========================================================================
  // Capture and receiver count
  // ==========================================================================

  logic [COUNT_W-1:0] next_count_q;
  logic [CONVERTERS*ADC_W-1:0] codes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_count_q <= '0;
      count        <= '0;
      count_valid  <= 1'b0;
      heartbeat    <= 1'b0;
    end else begin
      next_count_q <= next_count_q + 1'b1;
      count        <= next_count_q;
      count_valid  <= 1'b1;
      heartbeat    <= !heartbeat;
    end
  end

  always_ff @(posedge clk) begin
    codes_q <= {l5, l1_q, l1_i};
  end

  // ==========================================================================
  // Restart answer
  // ==========================================================================

  // A new timebase starts only when the count word can leave at once and
  // the FIFO takes the first sample, so the word and the sample always
  // belong to the same start.
  adc_state_e state_q;
  logic       start;

  assign start = (state_q == ADC_CLEAR) && request && count_valid && fifo_ready && word_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ADC_CLEAR;
    end else begin
      case (state_q)
        ADC_CLEAR: begin
          if (start) begin
            state_q <= ADC_RUN;
          end
        end
        default: begin
          if (!request) begin
            state_q <= ADC_CLEAR;
          end
        end
      endcase
    end
  end

  assign ack = (state_q == ADC_RUN);

  // Samples
  assign fifo_valid = count_valid && fifo_ready && request && (ack || start);
  assign fifo_first = start;
  assign fifo_codes = codes_q;

  // Count word
  assign word_valid = start;
  assign word_data = count;

  // ==========================================================================
  // Gain words
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agc_l1_gain <= '0;
      agc_l5_gain <= '0;
    end else if (gain_valid) begin
      agc_l1_gain <= gain_data[0];
      agc_l5_gain <= gain_data[1];
    end
  end

endmodule
