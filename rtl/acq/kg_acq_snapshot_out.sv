// ============================================================================
// kg_acq_snapshot_out.sv : snapshot to the snapshot ring
// ============================================================================

module kg_acq_snapshot_out
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORDS = 4 * FFT_MAX_POINTS / LANES_PER_WORD,
    localparam int WORD_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                    start,
    input  logic                    stop,
    input  logic [ACQ_LENGTH_W-1:0] length,
    output logic                    done,
    output logic [ACQ_LENGTH_W-1:0] done_samples,

    // Snapshot reads
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic [WORD_ADDR_W-1:0] read_word,
    input  logic                   rsp_valid,
    input  logic [     WORD_W-1:0] rsp_data,

    kg_if_record.source records
);

  localparam int SAMPLE_W = 2 * CODE_W;
  localparam int RECORD_SAMPLES = SNAPSHOT_BEATS * BEAT_BYTES;
  localparam int RECORD_WORDS = RECORD_SAMPLES / LANES_PER_WORD;
  localparam int SLOT_W = $clog2(RECORD_WORDS);
  localparam int LANE_W = $clog2(LANES_PER_WORD);
  localparam int COUNT_W_WORDS = WORD_ADDR_W + 1;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_OFFER,
    STATE_FINISH
  } state_e;

  state_e                               state_q;
  logic                                 stopping_q;
  logic   [          COUNT_W_WORDS-1:0] words_total_q;
  logic   [          COUNT_W_WORDS-1:0] next_read_q;
  logic   [          COUNT_W_WORDS-1:0] next_response_q;
  logic   [          COUNT_W_WORDS-1:0] record_end_q;
  logic   [           ACQ_LENGTH_W-1:0] remaining_q;
  logic   [           ACQ_LENGTH_W-1:0] sent_q;
  logic   [                 LANE_W-1:0] last_lanes_q;
  logic   [          COUNT_W_WORDS-1:0] last_word_q;
  logic   [RECORD_SAMPLES*SAMPLE_W-1:0] buffer_q;

  logic                                 record_read;
  logic                                 record_complete;
  logic                                 accepted;
  logic   [           ACQ_LENGTH_W-1:0] record_samples;
  logic   [          COUNT_W_WORDS-1:0] words_total;
  logic   [          COUNT_W_WORDS-1:0] following_end;

  assign words_total = COUNT_W_WORDS'((length + ACQ_LENGTH_W'(LANES_PER_WORD - 1)) >> LANE_W);
  assign record_read = next_read_q == record_end_q;
  assign record_complete = record_read && next_response_q == record_end_q;
  assign accepted = records.valid && records.ready;
  assign record_samples  = (remaining_q > ACQ_LENGTH_W'(RECORD_SAMPLES)) ?
      ACQ_LENGTH_W'(RECORD_SAMPLES) : remaining_q;
  assign following_end   = (words_total_q - record_end_q > COUNT_W_WORDS'(RECORD_WORDS)) ?
      record_end_q + COUNT_W_WORDS'(RECORD_WORDS) : words_total_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      stopping_q      <= 1'b0;
      next_read_q     <= '0;
      next_response_q <= '0;
      sent_q          <= '0;
    end else begin
      if (stop && state_q != STATE_IDLE) begin
        stopping_q <= 1'b1;
      end

      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q         <= STATE_READ;
            stopping_q      <= 1'b0;
            next_read_q     <= '0;
            next_response_q <= '0;
            sent_q          <= '0;
          end
        end
        STATE_READ: begin
          if (next_read_q == next_response_q && (stopping_q || stop)) begin
            state_q <= STATE_FINISH;
          end else if (record_complete) begin
            state_q <= STATE_OFFER;
          end
        end
        STATE_OFFER: begin
          if (accepted) begin
            sent_q <= sent_q + record_samples;
            if (stopping_q || stop || record_end_q == words_total_q) begin
              state_q <= STATE_FINISH;
            end else begin
              state_q <= STATE_READ;
            end
          end
        end
        default: begin
          state_q <= STATE_IDLE;
        end
      endcase

      if (read_valid && read_ready) begin
        next_read_q <= next_read_q + 1'b1;
      end
      if (rsp_valid) begin
        next_response_q <= next_response_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      words_total_q <= words_total;
      remaining_q <= length;
      record_end_q  <= (words_total > COUNT_W_WORDS'(RECORD_WORDS)) ?
          COUNT_W_WORDS'(RECORD_WORDS) : words_total;
      last_word_q <= words_total - 1'b1;
      last_lanes_q <= LANE_W'(length - 1'b1);
    end else if (state_q == STATE_OFFER && accepted) begin
      remaining_q  <= remaining_q - record_samples;
      record_end_q <= following_end;
    end
  end

  assign read_valid   = state_q == STATE_READ && !record_read && !stopping_q && !stop;
  assign read_word    = next_read_q[WORD_ADDR_W-1:0];
  assign done         = state_q == STATE_FINISH;
  assign done_samples = sent_q;

  // ==========================================================================
  // Record buffer
  // ==========================================================================

  // Samples past the length in the last word are zero, and words past the
  // last are never read, so they keep the zero of the cleared buffer.
  logic [WORD_W-1:0] masked;

  always_comb begin
    masked = rsp_data;
    if (next_response_q == last_word_q) begin
      for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
        if (LANE_W'(lane) > last_lanes_q) begin
          masked[lane*SAMPLE_W+:SAMPLE_W] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start || (state_q == STATE_OFFER && accepted)) begin
      buffer_q <= '0;
    end else if (rsp_valid) begin
      buffer_q[next_response_q[SLOT_W-1:0]*WORD_W+:WORD_W] <= masked;
    end
  end

  assign records.valid = state_q == STATE_OFFER;
  assign records.data  = buffer_q;

endmodule
