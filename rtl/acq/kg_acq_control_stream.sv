// ============================================================================
// kg_acq_control_stream.sv : search frames from the snapshot
// ============================================================================

module kg_acq_control_stream
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORDS = 4 * FFT_MAX_POINTS / LANES_PER_WORD,
    localparam int WORD_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                              start,
    input  logic                              stop,
    input  logic [      ACQ_SIZE_W-1:0]       size_log2,
    input  logic [                 3:0]       blocks,
    input  logic [                 5:0]       bin_count,
    input  logic [DOPPLER_BINS_MAX-1:0][31:0] doppler_list,
    output logic                              done,
    output logic                              idle,

    // Bin credit
    input  logic bin_hold,
    output logic bin_start,
    output logic bin_final,

    // Snapshot reads
    output logic                   read_valid,
    input  logic                   read_ready,
    output logic [WORD_ADDR_W-1:0] read_word,
    input  logic                   rsp_valid,
    input  logic [     WORD_W-1:0] rsp_data,

    // Frames toward the Doppler mixer, with the bin's frequency word
    kg_if_acq_frame.source frames,
    output logic [31:0] doppler
);

  localparam int FRAME_WORD_W = ACQ_LOG2_MAX - $clog2(LANES_PER_WORD);
  localparam int PAIRS = LANES_PER_WORD / 2;
  localparam int PAIR_W = 2 * 2 * CODE_W;
  localparam int LEFT_W = $clog2(PAIRS) + 1;
  localparam int BIN_W = 6;
  localparam int BLOCK_W = 4;

  // Word tag: bin in [5:0], first block of the bin in [6], last in [7]
  typedef struct packed {
    logic                       frame_first;
    logic                       frame_last;
    logic                       train;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
  } word_meta_t;

  // ==========================================================================
  // Read sequence
  // ==========================================================================

  logic                    reading_q;
  logic                    training_q;
  logic [FRAME_WORD_W-1:0] word_q;
  logic [FRAME_WORD_W-1:0] word_last_q;
  logic [ WORD_ADDR_W-1:0] address_q;
  logic [     BLOCK_W-1:0] block_q;
  logic [     BLOCK_W-1:0] block_last_q;
  logic [       BIN_W-1:0] bin_q;
  logic [       BIN_W-1:0] bin_last_q;
  logic [  ACQ_SIZE_W-1:0] size_log2_q;
  logic                    accept;
  logic                    frame_end;

  logic                    bin_first_word;

  assign bin_first_word = !training_q && block_q == '0 && word_q == '0;
  assign read_valid     = reading_q && !(bin_first_word && bin_hold);
  assign read_word      = address_q;
  assign accept         = read_valid && read_ready;
  assign frame_end      = word_q == word_last_q;
  assign bin_start      = accept && bin_first_word;
  assign bin_final      = bin_q == bin_last_q;

  // A stop ends the stream after the frame being read, because the units
  // downstream take whole frames only. The stop is kept off the read request
  // and the snapshot address path, so a first word read in the cycle of the
  // stop commits its whole frame.
  logic stopping_q;
  logic stop_pending;
  logic frame_open;
  logic stop_between;
  logic last_read;

  assign stop_pending = stop || stopping_q;
  assign frame_open = word_q != '0;
  assign stop_between = stop_pending && !frame_open && !accept;
  assign last_read = accept && frame_end &&
      ((!training_q && block_q == block_last_q && bin_q == bin_last_q) || stop_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q  <= 1'b0;
      stopping_q <= 1'b0;
    end else if (start) begin
      reading_q  <= 1'b1;
      stopping_q <= 1'b0;
    end else if (stop_between || last_read) begin
      reading_q  <= 1'b0;
      stopping_q <= 1'b0;
    end else if (stop) begin
      stopping_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      training_q   <= 1'b1;
      word_q       <= '0;
      word_last_q  <= FRAME_WORD_W'((1 << (size_log2 - ACQ_SIZE_W'(3))) - 1);
      address_q    <= '0;
      block_q      <= '0;
      block_last_q <= blocks - 1'b1;
      bin_q        <= '0;
      bin_last_q   <= bin_count - 1'b1;
      size_log2_q  <= size_log2;
    end else if (accept) begin
      word_q    <= frame_end ? '0 : word_q + 1'b1;
      address_q <= address_q + 1'b1;
      if (frame_end) begin
        if (training_q) begin
          training_q <= 1'b0;
          address_q  <= '0;
        end else if (block_q == block_last_q) begin
          block_q   <= '0;
          bin_q     <= bin_q + 1'b1;
          address_q <= '0;
        end else begin
          block_q <= block_q + 1'b1;
        end
      end
    end
  end

  word_meta_t read_meta;
  word_meta_t pending_meta_q;

  assign read_meta.frame_first = word_q == '0;
  assign read_meta.frame_last  = frame_end;
  assign read_meta.train       = training_q;
  assign read_meta.tag         = training_q ? '0 : {block_q == block_last_q, block_q == '0, bin_q};

  // A read returns three cycles after it is taken and the next is four cycles
  // later, so one register carries the word's tag across.
  always_ff @(posedge clk) begin
    if (accept) begin
      pending_meta_q <= read_meta;
    end
  end

  // ==========================================================================
  // Pair output
  // ==========================================================================

  logic       [WORD_W-1:0] pairs_q;
  logic       [LEFT_W-1:0] left_q;
  word_meta_t              meta_q;
  logic                    active_q;

  always_ff @(posedge clk) begin
    if (!rst_n || done) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (rsp_valid && active_q) begin
      left_q <= LEFT_W'(PAIRS);
    end else if (left_q != '0) begin
      left_q <= left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      pairs_q <= rsp_data;
      meta_q  <= pending_meta_q;
    end else if (left_q != '0) begin
      pairs_q <= pairs_q >> PAIR_W;
    end
  end

  function automatic acq_cplx_t widen(input logic [2*CODE_W-1:0] sample);
    widen.i = ACQ_DATA_W'($signed(sample[CODE_W-1:0]));
    widen.q = ACQ_DATA_W'($signed(sample[2*CODE_W-1:CODE_W]));
  endfunction

  logic                            out_valid_q;
  logic                            out_first_q;
  logic                            out_last_q;
  logic                            out_train_q;
  logic      [ACQ_FRAME_TAG_W-1:0] out_tag_q;
  acq_pair_t                       out_sample_q;
  logic      [               31:0] doppler_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= left_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (left_q != '0) begin
      out_first_q     <= meta_q.frame_first && left_q == LEFT_W'(PAIRS);
      out_last_q      <= meta_q.frame_last && left_q == LEFT_W'(1);
      out_train_q     <= meta_q.train;
      out_tag_q       <= meta_q.tag;
      out_sample_q[0] <= widen(pairs_q[2*CODE_W-1:0]);
      out_sample_q[1] <= widen(pairs_q[PAIR_W-1:2*CODE_W]);
      doppler_q       <= doppler_list[meta_q.tag[BIN_W-1:0]];
    end
  end

  assign frames.valid     = out_valid_q;
  assign frames.first     = out_first_q;
  assign frames.last      = out_last_q;
  assign frames.train     = out_train_q;
  assign frames.size_log2 = size_log2_q;
  assign frames.tag       = out_tag_q;
  assign frames.exponent  = '0;
  assign frames.saturated = 1'b0;
  assign frames.sample    = out_sample_q;
  assign doppler          = doppler_q;

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic ending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ending_q <= 1'b0;
    end else if (start) begin
      ending_q <= 1'b0;
    end else if (stop_between || last_read) begin
      ending_q <= 1'b1;
    end else if (done) begin
      ending_q <= 1'b0;
    end
  end

  assign done = ending_q && !reading_q && !rsp_valid && left_q == '0 && !out_valid_q;
  assign idle = !active_q;

endmodule
