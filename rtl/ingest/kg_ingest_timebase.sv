// ============================================================================
// kg_ingest_timebase.sv : restart handshake, sample counting, watchdog
// ============================================================================

module kg_ingest_timebase
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic        sample_enable,
    input logic [23:0] stop_timeout,

    // Restart handshake, ack and heartbeat already synchronized
    output logic request,
    input  logic ack,
    input  logic heartbeat,

    // Sample FIFO read side
    input  logic                        fifo_valid,
    output logic                        fifo_ready,
    input  logic                        fifo_first,
    input  logic [CONVERTERS*ADC_W-1:0] fifo_codes,

    // Count word of the first sample
    input logic               word_valid,
    input logic [COUNT_W-1:0] word_data,

    // Sample stream
    output logic                        sample_valid,
    output logic                        sample_first,
    output logic [         COUNT_W-1:0] sample_count,
    output logic [CONVERTERS*ADC_W-1:0] sample_codes,

    // Timebase
    output logic               restart,
    output logic               open,
    output logic [COUNT_W-1:0] first_count,
    output logic [COUNT_W-1:0] latest_count,

    // Status and events
    output logic        clock_lost,
    output logic        clock_lost_pulse,
    output logic [15:0] restarts
);

  localparam int HALF_W = COUNT_W / 2;

  // Heartbeat edges that prove the ADC side has acted on a low request:
  // three for its request synchronizer and state, one more if the
  // synchronizer goes metastable, and one that may predate the drop.
  localparam int DRAIN_EDGES = 5;
  localparam int DRAIN_W = $clog2(DRAIN_EDGES + 1);

  typedef enum logic [1:0] {
    STATE_DRAIN = 2'd0,
    STATE_READY = 2'd1,
    STATE_START = 2'd2,
    STATE_OPEN  = 2'd3
  } state_e;

  // ==========================================================================
  // Restart handshake
  // ==========================================================================

  state_e               state_q;
  logic   [DRAIN_W-1:0] drain_edges_q;
  logic                 heartbeat_q;
  logic                 heartbeat_edge;
  logic                 ack_seen_q;
  logic                 drained;
  logic                 opening;
  logic                 keep_open;
  logic                 close_start;

  // Count word and its precomputed halves
  logic   [COUNT_W-1:0] word_q;
  logic                 word_pending_q;
  logic                 word_ready_q;
  logic   [ HALF_W-1:0] word_high_plus_one_q;
  logic                 word_low_ones_q;

  // Every entry left in the FIFO once the ADC side has stopped writing is
  // read and dropped, so the first entry after the request rises is the
  // first sample of the new timebase.
  assign heartbeat_edge = (heartbeat != heartbeat_q);
  assign drained = (drain_edges_q == DRAIN_W'(DRAIN_EDGES)) && !ack && !fifo_valid;
  assign opening = (state_q == STATE_START) && sample_enable && ack && word_ready_q && !word_valid;
  assign keep_open = sample_enable && ack;

  // An acknowledge that rose and fell again before the opening belongs to a
  // start that an ADC reset undid, so its count word is not trusted.
  assign close_start = !sample_enable || (ack_seen_q && !ack);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= STATE_DRAIN;
      drain_edges_q <= '0;
      heartbeat_q   <= 1'b0;
      ack_seen_q    <= 1'b0;
    end else begin
      heartbeat_q <= heartbeat;

      case (state_q)
        STATE_DRAIN: begin
          if (drained) begin
            state_q <= STATE_READY;
          end else if (heartbeat_edge && (drain_edges_q != DRAIN_W'(DRAIN_EDGES))) begin
            drain_edges_q <= drain_edges_q + 1'b1;
          end
        end

        STATE_READY: begin
          if (sample_enable) begin
            state_q    <= STATE_START;
            ack_seen_q <= 1'b0;
          end
        end

        STATE_START: begin
          if (ack) begin
            ack_seen_q <= 1'b1;
          end
          if (opening) begin
            state_q <= STATE_OPEN;
          end else if (close_start) begin
            state_q       <= STATE_DRAIN;
            drain_edges_q <= '0;
          end
        end

        default: begin
          if (!keep_open) begin
            state_q       <= STATE_DRAIN;
            drain_edges_q <= '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= 1'b0;
    end else begin
      request <= (state_q == STATE_READY && sample_enable) || (state_q == STATE_START && !close_start) ||
          (state_q == STATE_OPEN && keep_open);
    end
  end

  // Count word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_pending_q <= 1'b0;
      word_ready_q   <= 1'b0;
    end else if (state_q != STATE_START) begin
      word_pending_q <= 1'b0;
      word_ready_q   <= 1'b0;
    end else begin
      word_pending_q <= word_valid;
      word_ready_q   <= word_valid ? 1'b0 : (word_ready_q || word_pending_q);
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      word_q <= word_data;
    end
    if (word_pending_q) begin
      word_high_plus_one_q <= word_q[COUNT_W-1:HALF_W] + 1'b1;
      word_low_ones_q      <= &word_q[HALF_W-1:0];
    end
  end

  // ==========================================================================
  // Sample counting
  // ==========================================================================

  // The count is kept in halves with the next upper half ready in advance,
  // so a sample in every cycle needs only one 32-bit increment per half.
  localparam int SPACING_W = $clog2(RAW_SPACING_MIN);

  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W-1:0] high_next_q;
  logic              low_ones_q;
  logic              pop;

  // Pace the stream: a backlog left in the FIFO at opening would otherwise
  // leave back to back, closer than the front end accepts.
  logic [SPACING_W-1:0] spacing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_q <= '0;
    end else if (pop) begin
      spacing_q <= SPACING_W'(RAW_SPACING_MIN - 1);
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  assign pop        = (state_q == STATE_OPEN) && keep_open && fifo_valid && (spacing_q == '0);
  assign fifo_ready = pop || (fifo_valid && (state_q == STATE_DRAIN || state_q == STATE_READY));

  always_ff @(posedge clk) begin
    if (opening) begin
      low_q       <= word_q[HALF_W-1:0];
      high_q      <= word_q[COUNT_W-1:HALF_W];
      high_next_q <= word_high_plus_one_q;
      low_ones_q  <= word_low_ones_q;
    end else if (pop) begin
      low_q      <= low_q + 1'b1;
      low_ones_q <= (low_q == {{(HALF_W - 1) {1'b1}}, 1'b0});
      if (low_ones_q) begin
        high_q      <= high_next_q;
        high_next_q <= high_next_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sample stream and timebase
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      restart      <= 1'b0;
      open         <= 1'b0;
      restarts     <= '0;
      first_count  <= '0;
      latest_count <= '0;
    end else begin
      sample_valid <= pop;
      restart      <= opening;
      open         <= opening || (state_q == STATE_OPEN && keep_open);
      if (opening) begin
        restarts    <= restarts + 1'b1;
        first_count <= word_q;
      end
      if (pop) begin
        latest_count <= {high_q, low_q};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      sample_first <= fifo_first;
      sample_count <= {high_q, low_q};
      sample_codes <= fifo_codes;
    end
  end

  // ==========================================================================
  // Clock-stop watchdog
  // ==========================================================================

  // Counts down from the timeout after each sample, and from the cycle
  // after sample_enable is seen set, so a clock that stops during a restart
  // is reported too.
  logic        watch_q;
  logic [23:0] remaining_q;
  logic        expired;

  assign expired = watch_q && !sample_valid && (remaining_q == '0) && !clock_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q          <= 1'b0;
      remaining_q      <= '0;
      clock_lost       <= 1'b0;
      clock_lost_pulse <= 1'b0;
    end else begin
      watch_q <= sample_enable;

      if (!watch_q || sample_valid) begin
        remaining_q <= stop_timeout;
      end else if (remaining_q != '0) begin
        remaining_q <= remaining_q - 1'b1;
      end

      clock_lost_pulse <= expired;
      if (!watch_q || sample_valid) begin
        clock_lost <= 1'b0;
      end else if (expired) begin
        clock_lost <= 1'b1;
      end
    end
  end

endmodule
