// ============================================================================
// kg_acq_capture.sv : ring and raw capture into the snapshot
// ============================================================================

module kg_acq_capture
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
    input  logic [             1:0] source,
    input  logic                    raw_l5,
    input  logic [       NCO_W-1:0] mixer,
    input  logic [            31:0] decimation,
    input  logic [ACQ_LENGTH_W-1:0] length,
    output logic                    done,
    output logic                    done_overrun,
    output logic [ACQ_LENGTH_W-1:0] done_samples,
    output logic                    first_taken,
    output logic [     COUNT_W-1:0] first_count,

    // Sources
    kg_if_ring_read.reader ring,
    kg_if_ring_status.sink ring_status,
    kg_if_raw_sample.sink  raw,

    // Snapshot writes
    output logic                   write_valid,
    input  logic                   write_ready,
    output logic [WORD_ADDR_W-1:0] write_word,
    output logic [     WORD_W-1:0] write_data
);

  localparam int SAMPLE_W = 2 * CODE_W;
  localparam int LANE_W = $clog2(LANES_PER_WORD);
  localparam int BLOCK_WORD_W = $clog2(BLOCK_WORDS);
  localparam int READY_W = 4;
  localparam int PACE_CYCLES = LANES_PER_WORD;
  localparam int HALF_INDEX_W = BLOCK_INDEX_W / 2;
  localparam int BLOCK_PART_W = 18;
  localparam int BLOCK_PARTS = BLOCK_INDEX_W / BLOCK_PART_W;
  localparam int FIRST_INDEX_W = HALF_INDEX_W / 2 + 1;
  localparam int SECOND_INDEX_W = HALF_INDEX_W - FIRST_INDEX_W;
  localparam int RAW_MIDPOINT = 15;
  localparam logic [1:0] SOURCE_RAW = 2'd3;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_WAIT_FIRST,
    STATE_RUN,
    STATE_DRAIN,
    STATE_FLUSH,
    STATE_FINISH
  } state_e;

  state_e              state_q;

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic                raw_source_q;
  logic                raw_l5_q;
  logic   [BAND_W-1:0] band_q;
  logic                direct_q;

  always_ff @(posedge clk) begin
    if (start) begin
      raw_source_q <= source == SOURCE_RAW;
      raw_l5_q     <= raw_l5;
      band_q       <= source;
      direct_q     <= decimation == '0;
    end
  end

  // Ring status of the band, band 0 for a raw capture
  logic                     band_complete;
  logic [BLOCK_INDEX_W-1:0] band_newest;
  logic                     band_writing_valid;
  logic [BLOCK_INDEX_W-1:0] band_writing;

  always_comb begin
    case (band_q)
      2'd1: begin
        band_complete      = ring_status.complete[BAND_G1];
        band_newest        = ring_status.newest[BAND_G1];
        band_writing_valid = ring_status.writing_valid[BAND_G1];
        band_writing       = ring_status.writing[BAND_G1];
      end
      2'd2: begin
        band_complete      = ring_status.complete[BAND_L5];
        band_newest        = ring_status.newest[BAND_L5];
        band_writing_valid = ring_status.writing_valid[BAND_L5];
        band_writing       = ring_status.writing[BAND_L5];
      end
      default: begin
        band_complete      = ring_status.complete[BAND_L1];
        band_newest        = ring_status.newest[BAND_L1];
        band_writing_valid = ring_status.writing_valid[BAND_L1];
        band_writing       = ring_status.writing[BAND_L1];
      end
    endcase
  end

  // ==========================================================================
  // Input side control
  // ==========================================================================

  logic                    feed_valid;
  logic                    feed_closes;
  logic                    feeding;
  logic                    stopping_q;
  logic                    overrun_q;
  logic [ACQ_LENGTH_W-1:0] remaining_q;
  logic [ACQ_LENGTH_W-1:0] taken_q;
  logic [ACQ_LENGTH_W-1:0] stored_q;
  logic [ACQ_LENGTH_W-1:0] before_block_q;
  logic                    first_pending_q;
  logic                    check_fail;
  logic                    drained;
  logic                    lane_empty;
  logic                    wrote_last;

  // Feeding stops at the close of the last output, at a stop and at an
  // overrun.
  assign feeding = state_q == STATE_RUN && !stopping_q && remaining_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      stopping_q      <= 1'b0;
      overrun_q       <= 1'b0;
      remaining_q     <= '0;
      taken_q         <= '0;
      first_pending_q <= 1'b0;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q         <= STATE_WAIT_FIRST;
            stopping_q      <= 1'b0;
            overrun_q       <= 1'b0;
            remaining_q     <= length;
            taken_q         <= '0;
            first_pending_q <= 1'b1;
          end
        end
        STATE_WAIT_FIRST: begin
          if (stop) begin
            state_q <= STATE_FINISH;
          end else if (raw_source_q || band_complete) begin
            state_q <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (stop) begin
            stopping_q <= 1'b1;
          end
          if (check_fail) begin
            overrun_q  <= 1'b1;
            stopping_q <= 1'b1;
          end
          if (stopping_q || remaining_q == '0) begin
            state_q <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (drained) begin
            state_q <= STATE_FLUSH;
          end
        end
        STATE_FLUSH: begin
          if (wrote_last) begin
            state_q <= STATE_FINISH;
          end
        end
        default: begin
          state_q <= STATE_IDLE;
        end
      endcase

      if (feed_valid) begin
        first_pending_q <= 1'b0;
      end
      if (feed_valid && feed_closes) begin
        taken_q     <= taken_q + 1'b1;
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  logic first_feed;

  assign first_feed = feed_valid && first_pending_q;
  assign done = state_q == STATE_FINISH;
  assign done_overrun = overrun_q;
  assign done_samples = overrun_q ? before_block_q : stored_q;

  // ==========================================================================
  // Ring reads
  // ==========================================================================

  logic [BLOCK_INDEX_W-1:0] block_q;
  logic [      READY_W-1:0] ready_blocks_q;
  logic                     block_open_q;
  logic [ BLOCK_WORD_W-1:0] request_word_q;
  logic                     requests_left_q;
  logic [ BLOCK_WORD_W-1:0] response_word_q;
  logic [       LANE_W-1:0] pace_q;
  logic                     block_begin;
  logic                     request_accept;
  logic                     block_last_response;
  logic                     check_pass;
  logic                     checking_q;
  logic                     ring_run;

  assign ring_run = !raw_source_q && state_q == STATE_RUN && !stopping_q;
  assign block_begin = ring_run && !block_open_q && !checking_q && ready_blocks_q != '0;
  assign ring.req_valid = block_open_q && requests_left_q && pace_q == '0 && feeding;
  assign ring.req_band = band_q;
  assign ring.req_word = {block_q[RING_WORD_ADDR_W-BLOCK_WORD_W-1:0], request_word_q};
  assign request_accept = ring.req_valid && ring.req_ready;
  assign block_last_response = ring.rsp_valid && response_word_q == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_blocks_q  <= '0;
      block_open_q    <= 1'b0;
      requests_left_q <= 1'b0;
      request_word_q  <= '0;
      response_word_q <= '0;
      pace_q          <= '0;
    end else begin
      if (state_q == STATE_WAIT_FIRST) begin
        ready_blocks_q <= READY_W'(band_complete);
      end else if (band_complete && !block_begin) begin
        if (ready_blocks_q != '1) begin
          ready_blocks_q <= ready_blocks_q + 1'b1;
        end
      end else if (block_begin && !band_complete) begin
        ready_blocks_q <= ready_blocks_q - 1'b1;
      end

      if (block_begin) begin
        block_open_q    <= 1'b1;
        requests_left_q <= 1'b1;
        request_word_q  <= '0;
      end else if (block_last_response || state_q == STATE_IDLE) begin
        block_open_q <= 1'b0;
      end

      if (request_accept) begin
        request_word_q <= request_word_q + 1'b1;
        if (request_word_q == '1) begin
          requests_left_q <= 1'b0;
        end
      end

      if (request_accept) begin
        pace_q <= LANE_W'(PACE_CYCLES - 1);
      end else if (pace_q != '0) begin
        pace_q <= pace_q - 1'b1;
      end

      if (start) begin
        response_word_q <= '0;
      end else if (ring.rsp_valid) begin
        response_word_q <= response_word_q + 1'b1;
      end
    end
  end

  // First block and block advance
  // The index advances in parts, each taking the carry of the part below one
  // cycle late, so that no carry runs more than one part. The upper parts
  // settle two cycles after a pass. The next end-of-block check reads them
  // a whole block later, and ring requests use the lowest part only.
  logic [BLOCK_PARTS-1:1] block_carry_q;

  if (BLOCK_INDEX_W != BLOCK_PARTS * BLOCK_PART_W) begin : gen_part_check
    $error("kg_acq_capture: the block index does not split into whole parts");
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == STATE_WAIT_FIRST) begin
      block_carry_q <= '0;
    end else begin
      block_carry_q[1] <= check_pass && (&block_q[BLOCK_PART_W-1:0]);
      for (int part = 2; part < BLOCK_PARTS; part++) begin
        block_carry_q[part] <= block_carry_q[part-1] &&
            (&block_q[(part-1)*BLOCK_PART_W+:BLOCK_PART_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == STATE_WAIT_FIRST) begin
      block_q <= band_newest;
    end else begin
      if (check_pass) begin
        block_q[BLOCK_PART_W-1:0] <= block_q[BLOCK_PART_W-1:0] + 1'b1;
      end
      for (int part = 1; part < BLOCK_PARTS; part++) begin
        if (block_carry_q[part]) begin
          block_q[part*BLOCK_PART_W+:BLOCK_PART_W] <=
              block_q[part*BLOCK_PART_W+:BLOCK_PART_W] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // End-of-block check
  // ==========================================================================

  // The slot was rewritten while it was read if the ring has started block
  // k + 8. The difference of the 54-bit indices is taken in two halves, and
  // the verdict a cycle after the upper half.
  logic                     sample_valid_q;
  logic [BLOCK_INDEX_W-1:0] sample_writing_q;
  logic                     sample_ok_q;
  logic                     low_borrow_q;
  logic                     low_valid_q;
  logic                     low_ok_q;
  logic                     high_valid_q;
  logic                     high_ok_q;
  logic                     verdict_valid_q;
  logic                     first_borrow_q;
  logic                     first_ok_q;
  logic [  FIRST_INDEX_W:0] first_difference;
  logic [ SECOND_INDEX_W:0] second_difference;
  logic                     high_same;

  // The lower half is itself taken in two parts, in the first two cycles
  assign first_difference = {1'b0, sample_writing_q[FIRST_INDEX_W-1:0]} -
      {1'b0, block_q[FIRST_INDEX_W-1:0]};
  assign second_difference = {1'b0, sample_writing_q[HALF_INDEX_W-1:FIRST_INDEX_W]} -
      {1'b0, block_q[HALF_INDEX_W-1:FIRST_INDEX_W]} - (SECOND_INDEX_W + 1)'(first_borrow_q);
  // The upper difference is zero exactly when the upper halves differ by
  // the borrow, which an equality test finds without a subtractor.
  assign high_same = sample_writing_q[BLOCK_INDEX_W-1:HALF_INDEX_W] ==
      block_q[BLOCK_INDEX_W-1:HALF_INDEX_W] + HALF_INDEX_W'(low_borrow_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid_q  <= 1'b0;
      low_valid_q     <= 1'b0;
      high_valid_q    <= 1'b0;
      verdict_valid_q <= 1'b0;
      checking_q      <= 1'b0;
    end else begin
      sample_valid_q <= block_last_response;
      low_valid_q    <= sample_valid_q;
      high_valid_q   <= low_valid_q;
      verdict_valid_q <= high_valid_q;
      if (block_last_response) begin
        checking_q <= 1'b1;
      end else if (verdict_valid_q) begin
        checking_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_last_response) begin
      sample_ok_q      <= band_writing_valid;
      sample_writing_q <= band_writing;
    end
    if (sample_valid_q) begin
      first_borrow_q <= first_difference[FIRST_INDEX_W];
      first_ok_q     <= first_difference[FIRST_INDEX_W-1:LANE_W] == '0;
    end
    if (low_valid_q) begin
      low_borrow_q <= second_difference[SECOND_INDEX_W];
      low_ok_q     <= sample_ok_q && first_ok_q && second_difference[SECOND_INDEX_W-1:0] == '0;
    end
    if (high_valid_q) begin
      high_ok_q <= high_same;
    end
  end

  logic check_ok;

  assign check_ok   = low_ok_q && high_ok_q;
  assign check_pass = verdict_valid_q && check_ok;
  assign check_fail = verdict_valid_q && !check_ok;

  // ==========================================================================
  // Sample serializer
  // ==========================================================================

  logic [  WORD_W-1:0] lanes_q;
  logic [    LANE_W:0] lanes_left_q;
  logic                lane_first_q;
  logic [SAMPLE_W-1:0] feed_sample;

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == STATE_IDLE) begin
      lanes_left_q <= '0;
    end else if (ring.rsp_valid) begin
      lanes_left_q <= (LANE_W + 1)'(LANES_PER_WORD);
    end else if (lanes_left_q != '0) begin
      lanes_left_q <= lanes_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring.rsp_valid) begin
      lanes_q      <= ring.rsp_data;
      lane_first_q <= response_word_q == '0;
    end else if (lanes_left_q != '0) begin
      lanes_q      <= lanes_q >> SAMPLE_W;
      lane_first_q <= 1'b0;
    end
  end

  // Raw codes are offset binary, ring samples two's complement
  logic signed [ACQ_LEVEL_IN_W-1:0] level_i;
  logic signed [ACQ_LEVEL_IN_W-1:0] level_q;
  logic        [         ADC_W-1:0] raw_code_i;
  logic        [         ADC_W-1:0] raw_code_q;

  assign raw_code_i = raw_l5_q ? raw.l5 : raw.l1_i;
  assign raw_code_q = raw.l1_q;

  always_comb begin
    if (raw_source_q) begin
      feed_valid  = feeding && raw.valid && !raw.first;
      feed_sample = raw_l5_q ? {4'd0, raw.l5} : {raw.l1_q, raw.l1_i};
      level_i     = $signed({raw_code_i, 1'b0}) - ACQ_LEVEL_IN_W'(RAW_MIDPOINT);
      level_q     = raw_l5_q ? '0 : $signed({raw_code_q, 1'b0}) - ACQ_LEVEL_IN_W'(RAW_MIDPOINT);
    end else begin
      feed_valid  = feeding && lanes_left_q != '0;
      feed_sample = lanes_q[SAMPLE_W-1:0];
      level_i     = ACQ_LEVEL_IN_W'($signed(lanes_q[CODE_W-1:0]));
      level_q     = ACQ_LEVEL_IN_W'($signed(lanes_q[SAMPLE_W-1:CODE_W]));
    end
  end

  // Count and first sample of each block
  always_ff @(posedge clk) begin
    if (feed_valid && !raw_source_q && lane_first_q) begin
      before_block_q <= taken_q;
    end
    if (start) begin
      before_block_q <= '0;
    end
  end

  // First count
  logic [COUNT_W-1:0] ring_first_count;

  assign ring_first_count = COUNT_W'({block_q, BLOCK_SHIFT'(0)}) << decim_shift(band_e'(band_q));

  // The count is registered, so first_taken follows the first sample by a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_taken <= 1'b0;
    end else begin
      first_taken <= first_feed;
    end
    if (first_feed) begin
      first_count <= raw_source_q ? raw.count : ring_first_count;
    end
  end

  // ==========================================================================
  // Mixer and decimator
  // ==========================================================================

  logic                     decim_closes;
  logic                     decim_valid;
  logic signed [CODE_W-1:0] decim_i;
  logic signed [CODE_W-1:0] decim_q;

  kg_acq_decim u_decim (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start),
      .mixer     (mixer),
      .step      (decimation[ACQ_DECIM_STEP_W-1:0]),
      .raw_source(source == SOURCE_RAW),
      .in_valid  (feed_valid && !direct_q),
      .in_i      (level_i),
      .in_q      (level_q),
      .in_closes (decim_closes),
      .out_valid (decim_valid),
      .out_i     (decim_i),
      .out_q     (decim_q)
  );

  assign feed_closes = direct_q || decim_closes;

  // ==========================================================================
  // Word packing
  // ==========================================================================

  logic                   direct_valid_q;
  logic [   SAMPLE_W-1:0] direct_sample_q;
  logic                   out_valid;
  logic [   SAMPLE_W-1:0] out_sample;
  logic [     LANE_W-1:0] lane_q;
  logic [     WORD_W-1:0] packed_q;
  logic [WORD_ADDR_W-1:0] word_q;
  logic                   word_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else begin
      direct_valid_q <= feed_valid && direct_q;
    end
    direct_sample_q <= feed_sample;
  end

  assign out_valid  = direct_q ? direct_valid_q : decim_valid;
  assign out_sample = direct_q ? direct_sample_q : {decim_q, decim_i};
  assign word_full  = out_valid && lane_q == '1;
  assign lane_empty = lane_q == '0;
  assign drained    = stored_q == taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      lane_q   <= '0;
      packed_q <= '0;
      stored_q <= '0;
    end else if (word_full || (state_q == STATE_FLUSH && !write_valid)) begin
      lane_q   <= '0;
      packed_q <= '0;
      stored_q <= stored_q + ACQ_LENGTH_W'(out_valid);
    end else if (out_valid) begin
      lane_q                              <= lane_q + 1'b1;
      packed_q[lane_q*SAMPLE_W+:SAMPLE_W] <= out_sample;
      stored_q                            <= stored_q + 1'b1;
    end
  end

  // One word waits for its slot. Words are at least eight cycles apart and a
  // slot comes every four, so the holding register is always free in time.
  logic flush_word;

  assign flush_word = state_q == STATE_FLUSH && !write_valid && !lane_empty;
  assign wrote_last = state_q == STATE_FLUSH && !write_valid && lane_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      write_valid <= 1'b0;
      word_q      <= '0;
    end else begin
      if (word_full || flush_word) begin
        write_valid <= 1'b1;
      end else if (write_ready) begin
        write_valid <= 1'b0;
      end
      if (write_valid && write_ready) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_full) begin
      write_data                                      <= packed_q;
      write_data[LANES_PER_WORD*SAMPLE_W-1-:SAMPLE_W] <= out_sample;
    end else if (flush_word) begin
      write_data <= packed_q;
    end
  end

  assign write_word = word_q;

  // Unused ring status field
  logic unused;
  assign unused = ^ring_status.valid;

endmodule
