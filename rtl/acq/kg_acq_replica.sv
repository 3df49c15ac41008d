// ============================================================================
// kg_acq_replica.sv : code replica of a spectrum build
// ============================================================================

module kg_acq_replica
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic [           6:0][31:0] code,
    input  logic [ACQ_SIZE_W-1:0]       size_log2,
    output logic                        code_fits,

    input  logic start,
    output logic busy,

    kg_if_acq_frame.source replica,
    kg_if_codemem.client   codemem
);

  localparam int RESIDUE_W = ACQ_LOG2_MAX + 1;
  localparam int SPAN_W = 8 + CODE_LENGTH_W;
  localparam int PAIR_W = ACQ_LOG2_MAX - 1;
  localparam int BUFFER_WORDS = 4;
  localparam int BUFFER_W = $clog2(BUFFER_WORDS);
  localparam int WORD_BIT_W = $clog2(CODEMEM_W);

  typedef logic [RESIDUE_W-1:0] residue_t;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_FILL   = 3'd1,
    STATE_LOAD   = 3'd2,
    STATE_STREAM = 3'd3,
    STATE_DRAIN  = 3'd4
  } state_e;

  // ==========================================================================
  // Channel words
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // The build reads the pilot fields only
  logic      [                   6:0][31:0] code_word;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                     memory;
  logic      [                   1:0]       modulation;
  logic      [     CODE_LENGTH_W-1:0]       length;
  logic      [                   7:0]       periods;
  lfsr_cfg_t                                lfsr1;
  lfsr_cfg_t                                lfsr2;
  logic      [CODEMEM_BIT_ADDR_W-1:0]       base;

  assign code_word         = code;
  assign memory            = code_word[0][2];
  assign modulation        = code_word[0][6:5];
  assign length            = code_word[1][13:0];
  assign periods           = code_word[1][23:16];
  assign lfsr1.feedback    = code_word[2][13:0];
  assign lfsr1.output_mask = code_word[2][29:16];
  assign lfsr1.init        = code_word[3][13:0];
  assign lfsr2.feedback    = code_word[4][13:0];
  assign lfsr2.output_mask = code_word[4][29:16];
  assign lfsr2.init        = code_word[5][13:0];
  assign base              = code_word[6][18:0];

  // ==========================================================================
  // Chips per frame, M L, two stages
  // ==========================================================================

  // The product follows the registers three cycles late, long before a
  // register write can be followed by a start.
  logic [SPAN_W-1:0] span_high_q;
  logic [SPAN_W-1:0] span_low_q;
  logic [SPAN_W-1:0] span_q;
  logic              fits_q;

  always_ff @(posedge clk) begin
    span_high_q <= SPAN_W'(periods) * SPAN_W'(length[CODE_LENGTH_W-1:8]);
    span_low_q  <= SPAN_W'(periods) * SPAN_W'(length[7:0]);
    span_q      <= (span_high_q << 8) + span_low_q;
    fits_q      <= (span_q <= SPAN_W'(1 << (size_log2 - 1'b1))) && (modulation != 2'd3);
  end

  assign code_fits = fits_q;

  // ==========================================================================
  // Job state
  // ==========================================================================

  state_e                             state_q;
  residue_t                           step_q;
  residue_t                           mask_q;
  residue_t                           threshold_q;
  logic      [        ACQ_SIZE_W-1:0] size_log2_q;
  logic      [            PAIR_W-1:0] pair_q;
  logic      [            PAIR_W-1:0] pair_last_q;
  logic                               second_frame_q;
  logic                               memory_q;
  logic      [                   1:0] modulation_q;
  logic      [     CODE_LENGTH_W-1:0] length_last_q;
  lfsr_cfg_t                          lfsr1_q;
  lfsr_cfg_t                          lfsr2_q;
  logic      [CODEMEM_BIT_ADDR_W-1:0] base_q;
  logic                               buffer_full;
  logic                               stream;

  always_ff @(posedge clk) begin
    if (start) begin
      step_q        <= RESIDUE_W'(span_q);
      mask_q        <= residue_t'((1 << size_log2) - 1);
      threshold_q   <= residue_t'(1 << size_log2) - (RESIDUE_W'(span_q) << 1);
      size_log2_q   <= size_log2;
      pair_last_q   <= PAIR_W'((1 << (size_log2 - 1'b1)) - 1);
      memory_q      <= memory;
      modulation_q  <= modulation;
      length_last_q <= length - 1'b1;
      lfsr1_q       <= lfsr1;
      lfsr2_q       <= lfsr2;
      base_q        <= base;
    end
  end

  assign stream = (state_q == STATE_STREAM);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q        <= STATE_IDLE;
      pair_q         <= '0;
      second_frame_q <= 1'b0;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q <= STATE_FILL;
          end
        end
        STATE_FILL: begin
          if (!memory_q || buffer_full) begin
            state_q <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          state_q        <= STATE_STREAM;
          pair_q         <= '0;
          second_frame_q <= 1'b0;
        end
        STATE_STREAM: begin
          pair_q <= pair_q + 1'b1;
          if (pair_q == pair_last_q) begin
            pair_q         <= '0;
            second_frame_q <= 1'b1;
            if (second_frame_q) begin
              state_q <= STATE_DRAIN;
            end
          end
        end
        default: begin
          state_q <= STATE_IDLE;
        end
      endcase
    end
  end

  assign busy = (state_q != STATE_IDLE);

  // ==========================================================================
  // Code phase
  // ==========================================================================

  // Sample n sits at n M L / N chips. The residue r = n M L mod N gives the
  // chip fraction r / N, and a carry past N moves to the next chip. Two
  // samples a cycle and M L <= N / 2 move at most one chip a cycle. The
  // carry of a cycle is found by a compare with N - 2 M L, which keeps the
  // adder off the step enable.
  residue_t residue_q;
  residue_t odd_sum;
  residue_t next_sum;
  logic     odd_carry;
  logic     advance;

  assign odd_sum   = residue_q + step_q;
  assign next_sum  = residue_q + (step_q << 1);
  assign odd_carry = odd_sum[size_log2_q];
  assign advance   = stream && (residue_q >= threshold_q);

  always_ff @(posedge clk) begin
    if (state_q == STATE_LOAD) begin
      residue_q <= '0;
    end else if (stream) begin
      residue_q <= next_sum & mask_q;
    end
  end

  // ==========================================================================
  // Chip source
  // ==========================================================================

  // The source sits one chip ahead of the chip in use, so both chips of a
  // cycle are at hand.
  logic [                  13:0] register1_q;
  logic [                  13:0] register2_q;
  logic [     CODE_LENGTH_W-1:0] chip_q;
  logic [CODEMEM_BIT_ADDR_W-1:0] bit_address_q;
  logic                          ahead_value;
  logic                          current_q;
  logic                          step;
  logic                          wrap;
  logic [CODEMEM_BIT_ADDR_W-1:0] next_bit_address;
  logic                          word_change;
  logic [         CODEMEM_W-1:0] head_word;

  assign step = (state_q == STATE_LOAD) || advance;
  assign wrap = (chip_q == length_last_q);
  assign next_bit_address = wrap ? base_q : bit_address_q + 1'b1;
  assign word_change      = step && memory_q &&
      (next_bit_address[CODEMEM_BIT_ADDR_W-1:WORD_BIT_W] !=
       bit_address_q[CODEMEM_BIT_ADDR_W-1:WORD_BIT_W]);
  assign ahead_value      = memory_q ? head_word[bit_address_q[WORD_BIT_W-1:0]] :
      (^(register1_q & lfsr1_q.output_mask)) ^ (^(register2_q & lfsr2_q.output_mask));

  always_ff @(posedge clk) begin
    if (state_q == STATE_FILL) begin
      register1_q   <= lfsr1_q.init;
      register2_q   <= lfsr2_q.init;
      chip_q        <= '0;
      bit_address_q <= base_q;
    end else if (step) begin
      register1_q   <= wrap ? lfsr1_q.init : {register1_q[12:0], ^(register1_q & lfsr1_q.feedback)};
      register2_q   <= wrap ? lfsr2_q.init : {register2_q[12:0], ^(register2_q & lfsr2_q.feedback)};
      chip_q        <= wrap ? '0 : chip_q + 1'b1;
      bit_address_q <= next_bit_address;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      current_q <= ahead_value;
    end
  end

  // ==========================================================================
  // Code-memory words
  // ==========================================================================

  // Words are fetched in the order the chips use them, wrapping from the
  // word of chip L - 1 back to the word of chip 0. Streaming starts with a
  // full buffer, which covers at least 384 cycles of code-memory latency.
  localparam int WORD_ADDR_W = CODEMEM_ADDR_W;

  logic [  CODEMEM_W-1:0] buffer_q     [BUFFER_WORDS];
  logic [   BUFFER_W-1:0] read_q;
  logic [   BUFFER_W-1:0] write_q;
  logic [     BUFFER_W:0] held_q;
  logic [     BUFFER_W:0] open_q;
  logic [WORD_ADDR_W-1:0] fetch_word_q;
  logic [WORD_ADDR_W-1:0] first_word;
  logic [WORD_ADDR_W-1:0] last_word;
  localparam int FILL_W = BUFFER_W + 2;

  logic                   request;
  logic [WORD_ADDR_W-1:0] request_address_q;
  logic [     FILL_W-1:0] occupancy;
  logic                   raise;
  logic                   accepted;
  logic                   fetching;
  logic [     BUFFER_W:0] stale_q;

  assign first_word = base_q[CODEMEM_BIT_ADDR_W-1:WORD_BIT_W];
  assign last_word = WORD_ADDR_W'((base_q + CODEMEM_BIT_ADDR_W'(length_last_q)) >> WORD_BIT_W);
  assign fetching = memory_q && (state_q != STATE_IDLE) && (state_q != STATE_DRAIN);
  assign occupancy = FILL_W'(held_q) + FILL_W'(open_q) + FILL_W'(request) - FILL_W'(stale_q);
  assign raise      = (!request || codemem.req_ready) && fetching && !clear && !start &&
      (occupancy < FILL_W'(BUFFER_WORDS));
  assign accepted = request && codemem.req_ready;

  // A request stays up until it is taken, even past the end of its job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= 1'b0;
    end else if (!request || codemem.req_ready) begin
      request <= raise;
    end
  end

  always_ff @(posedge clk) begin
    if (raise) begin
      request_address_q <= fetch_word_q;
    end
  end

  assign codemem.req_valid = request;
  assign codemem.req_write = 1'b0;
  assign codemem.req_addr  = request_address_q;
  assign codemem.req_wdata = '0;

  // Reads still open at a start or an abort belong to the job before, so
  // their words are dropped when they return.
  logic              response;
  logic              kept;
  logic [BUFFER_W:0] open_next;

  assign response  = codemem.rsp_valid;
  assign kept      = response && (stale_q == '0);
  assign open_next = open_q + (BUFFER_W + 1)'(accepted) - (BUFFER_W + 1)'(response);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= '0;
      stale_q <= '0;
    end else begin
      open_q <= open_next;
      if (clear || start) begin
        stale_q <= open_next + (BUFFER_W + 1)'(request && !codemem.req_ready);
      end else if (response && (stale_q != '0)) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      read_q  <= '0;
      write_q <= '0;
      held_q  <= '0;
    end else begin
      if (kept) begin
        write_q <= write_q + 1'b1;
      end
      if (word_change) begin
        read_q <= read_q + 1'b1;
      end
      held_q <= held_q + (BUFFER_W + 1)'(kept) - (BUFFER_W + 1)'(word_change);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fetch_word_q <= base[CODEMEM_BIT_ADDR_W-1:WORD_BIT_W];
    end else if (raise) begin
      fetch_word_q <= (fetch_word_q == last_word) ? first_word : fetch_word_q + 1'b1;
    end
    if (kept) begin
      buffer_q[write_q] <= codemem.rsp_rdata;
    end
  end

  assign buffer_full = (held_q == (BUFFER_W + 1)'(BUFFER_WORDS));
  assign head_word   = buffer_q[read_q];

  // ==========================================================================
  // Samples
  // ==========================================================================

  // Replica values: the code sign times 1 (BPSK), sc1 (BOC(1,1)) or
  // 3 sc1 - sc6 (CBOC(6,1,1/11)). sc1 is -1 in the second half of a chip,
  // and sc6 is -1 where floor(12 r / N) is odd.
  typedef struct packed {
    logic     code;
    residue_t residue;
  } phase_t;

  phase_t [1:0] phase_q;
  logic         phase_valid_q;
  logic         phase_first_q;
  logic         phase_last_q;
  logic         phase_train_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= stream;
    end
  end

  always_ff @(posedge clk) begin
    phase_q[0].code    <= current_q;
    phase_q[0].residue <= residue_q;
    phase_q[1].code    <= odd_carry ? ahead_value : current_q;
    phase_q[1].residue <= odd_sum & mask_q;
    phase_first_q      <= (pair_q == '0);
    phase_last_q       <= (pair_q == pair_last_q);
    phase_train_q      <= !second_frame_q;
  end

  logic signed [3:0] value[2];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic                        sc1_negative;
      logic                        sc6_negative;
      logic        [RESIDUE_W+3:0] twelve;
      logic signed [          3:0] shape;
      sc1_negative = phase_q[lane].residue[size_log2_q-1'b1];
      twelve       = ({phase_q[lane].residue, 3'b000}) + ({1'b0, phase_q[lane].residue, 2'b00});
      sc6_negative = twelve[{1'b0, size_log2_q}];
      case (modulation_q)
        2'd0: shape = 4'sd1;
        2'd1: shape = sc1_negative ? -4'sd1 : 4'sd1;
        default: begin
          if (!sc1_negative) begin
            shape = sc6_negative ? 4'sd4 : 4'sd2;
          end else begin
            shape = sc6_negative ? -4'sd2 : -4'sd4;
          end
        end
      endcase
      value[lane] = phase_q[lane].code ? -shape : shape;
    end
  end

  // ==========================================================================
  // Output frame
  // ==========================================================================

  acq_pair_t sample_q;
  logic      out_valid_q;
  logic      out_first_q;
  logic      out_last_q;
  logic      out_train_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= phase_valid_q;
    end
  end

  // The scale keeps values of 1 from rounding to zero in the first pair of
  // the training frame.
  always_ff @(posedge clk) begin
    out_first_q <= phase_first_q;
    out_last_q  <= phase_last_q;
    out_train_q <= phase_train_q;
    for (int lane = 0; lane < 2; lane++) begin
      sample_q[lane].i <= ACQ_DATA_W'(value[lane]) <<< ACQ_REPLICA_SCALE;
      sample_q[lane].q <= '0;
    end
  end

  assign replica.valid     = out_valid_q;
  assign replica.first     = out_first_q;
  assign replica.last      = out_last_q;
  assign replica.train     = out_train_q;
  assign replica.size_log2 = size_log2_q;
  assign replica.tag       = '0;
  assign replica.exponent  = '0;
  assign replica.saturated = 1'b0;
  assign replica.sample    = sample_q;

endmodule
