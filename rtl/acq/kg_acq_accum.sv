// ============================================================================
// kg_acq_accum.sv : noncoherent accumulator with exponent alignment
// ============================================================================

module kg_acq_accum
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                    start,
    input logic   [ACQ_SIZE_W-1:0] size_log2,
    input block_t                  block_count,
    input logic   [     BIN_W-1:0] bin_count,

    input logic                        in_valid,
    input logic                        in_first,
    input logic                        in_last,
    input logic                        in_train,
    input logic        [ACQ_EXP_W-1:0] in_exponent,
    input logic                        in_saturated,
    input power_pair_t                 in_power,

    output logic      item_valid,
    output acq_item_t item,
    output logic      busy
);

  localparam int BANK_DEPTH = FFT_MAX_POINTS / 4;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int SHIFT_W = 6;
  localparam logic [SHIFT_W-1:0] SHIFT_ZERO = SHIFT_W'(POWER_W);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  typedef enum logic [1:0] {
    STATE_IDLE  = 2'd0,
    STATE_RUN   = 2'd1,
    STATE_SCAN  = 2'd2,
    STATE_FLUSH = 2'd3
  } state_e;

  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic                 accumulate;
    logic                 peak;
    logic                 scan;
    logic                 final_scan;
    logic                 pass_first;
    logic                 pass_last;
    logic                 bin_first;
    logic                 frame_saturated;
    logic [BIN_W-1:0]     bin;
    logic [PAIR_W-1:0]    pair;
    logic [ACQ_EXP_W-1:0] exponent;
  } stage_t;

  // ==========================================================================
  // Job settings and frame count
  // ==========================================================================

  state_e              state_q;
  logic   [PAIR_W-1:0] pair_last_q;
  block_t              block_last_q;
  logic   [ BIN_W-1:0] bin_last_q;
  block_t              block_q;
  logic   [ BIN_W-1:0] bin_q;
  logic   [PAIR_W-1:0] pair_q;
  logic   [PAIR_W-1:0] scan_pair_q;
  logic                take;
  logic                advance;
  logic                pipe_empty;
  stage_t              entry;
  stage_t              stage1_q;
  stage_t              stage2_q;
  stage_t              stage3_q;
  stage_t              stage4_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last stage no longer needs the accumulate flag
  stage_t              stage5_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (start) begin
      pair_last_q  <= PAIR_W'((1 << (size_log2 - 1'b1)) - 1);
      block_last_q <= block_count - 1'b1;
      bin_last_q   <= bin_count - 1'b1;
    end
  end

  assign take = (state_q == STATE_RUN) && in_valid && !in_train;
  assign pipe_empty = !(stage1_q.valid || stage2_q.valid || stage3_q.valid || stage4_q.valid ||
      stage5_q.valid);
  assign advance = take || (state_q == STATE_SCAN) || (state_q == STATE_FLUSH);
  assign busy = (state_q != STATE_IDLE);

  // The pair count restarts with every frame so that a frame cycle always
  // lands on its own cells.
  logic [PAIR_W-1:0] pair_now;
  logic              frame_end;

  assign pair_now  = in_first ? '0 : pair_q;
  assign frame_end = take && in_last;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q     <= STATE_IDLE;
      block_q     <= '0;
      bin_q       <= '0;
      pair_q      <= '0;
      scan_pair_q <= '0;
    end else begin
      if (take) begin
        pair_q <= pair_now + 1'b1;
      end

      case (state_q)
        STATE_IDLE: begin
          if (start) begin
            state_q <= STATE_RUN;
            block_q <= '0;
            bin_q   <= '0;
            pair_q  <= '0;
          end
        end
        STATE_RUN: begin
          if (frame_end) begin
            if (block_q != block_last_q) begin
              block_q <= block_q + 1'b1;
            end else if (bin_q != bin_last_q) begin
              block_q <= '0;
              bin_q   <= bin_q + 1'b1;
            end else begin
              state_q     <= STATE_SCAN;
              scan_pair_q <= '0;
            end
          end
        end
        STATE_SCAN: begin
          scan_pair_q <= scan_pair_q + 1'b1;
          if (scan_pair_q == pair_last_q) begin
            state_q <= STATE_FLUSH;
          end
        end
        default: begin
          if (pipe_empty) begin
            state_q <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Entry of the next frame cycle
  always_comb begin
    entry = '0;
    if (take) begin
      entry.valid           = 1'b1;
      entry.write           = 1'b1;
      entry.accumulate      = (block_q != '0);
      entry.peak            = (block_q == block_last_q);
      entry.scan            = (block_q == '0) && (bin_q != '0);
      entry.pass_first      = in_first;
      entry.pass_last       = in_last;
      entry.bin_first       = (block_q == '0);
      entry.frame_saturated = in_last && in_saturated;
      entry.bin             = bin_q;
      entry.pair            = pair_now;
      entry.exponent        = in_exponent;
    end else if (state_q == STATE_SCAN) begin
      entry.valid      = 1'b1;
      entry.scan       = 1'b1;
      entry.final_scan = 1'b1;
      entry.pass_first = (scan_pair_q == '0);
      entry.pass_last  = (scan_pair_q == pair_last_q);
      entry.bin        = bin_last_q;
      entry.pair       = scan_pair_q;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Pair t sits in bank t[0] at word t >> 1. The write trails the read by
  // five frame cycles, an odd distance, so in every advance the read and the
  // write fall in different banks and each bank needs only one port.
  logic        [1:0]                bank_read;
  logic        [1:0]                bank_write;
  logic        [1:0]                bank_enable;
  bank_addr_t  [1:0]                bank_addr;
  logic        [1:0][2*POWER_W-1:0] bank_rdata;
  power_pair_t                      value5_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_read[bank] = advance && entry.valid && (entry.accumulate || entry.scan) &&
          (entry.pair[0] == 1'(bank));
      bank_write[bank] = advance && stage5_q.valid && stage5_q.write &&
          (stage5_q.pair[0] == 1'(bank));
      bank_enable[bank] = bank_read[bank] || bank_write[bank];
      bank_addr[bank] = bank_write[bank] ? stage5_q.pair[BANK_ADDR_W:1] : entry.pair[BANK_ADDR_W:1];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    kg_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(2 * POWER_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_enable[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(value5_q),
        .rdata(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // Stage 1 to 2: frame alignment and read data
  // ==========================================================================

  stage_t                      stage1_aligned;
  logic        [ACQ_EXP_W-1:0] bin_exponent_q;
  logic        [ACQ_EXP_W-1:0] exponent_next;
  shift_t                      shift_old_next;
  shift_t                      shift_new_next;
  shift_t                      frame_shift_old_q;
  shift_t                      frame_shift_new_q;
  logic        [ACQ_EXP_W-1:0] frame_exponent_q;
  power_pair_t                 power1_q;
  power_pair_t                 power2_q;
  power_pair_t                 old2_q;
  shift_t                      shift_old2_q;
  shift_t                      shift_new2_q;

  function automatic shift_t clamp_shift(input logic [ACQ_EXP_W-1:0] amount);
    return (amount >= ACQ_EXP_W'(POWER_W)) ? SHIFT_ZERO : SHIFT_W'(amount);
  endfunction

  // The first cycle of a frame sets the common exponent of the bin. Later
  // cycles of the frame reuse its shifts.
  always_comb begin
    logic [ACQ_EXP_W-1:0] larger;
    larger = (stage1_q.exponent > bin_exponent_q) ? stage1_q.exponent : bin_exponent_q;
    if (!stage1_q.pass_first || stage1_q.final_scan) begin
      exponent_next  = frame_exponent_q;
      shift_old_next = frame_shift_old_q;
      shift_new_next = frame_shift_new_q;
    end else if (stage1_q.accumulate) begin
      exponent_next  = larger;
      shift_old_next = clamp_shift(larger - bin_exponent_q);
      shift_new_next = clamp_shift(larger - stage1_q.exponent);
    end else begin
      exponent_next  = stage1_q.exponent;
      shift_old_next = '0;
      shift_new_next = '0;
    end
  end

  always_comb begin
    stage1_aligned          = stage1_q;
    stage1_aligned.exponent = exponent_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_exponent_q <= '0;
    end else if (advance && stage1_q.valid && stage1_q.pass_first && !stage1_q.final_scan) begin
      bin_exponent_q <= exponent_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      power1_q          <= in_power;
      power2_q          <= power1_q;
      old2_q            <= bank_rdata[stage1_q.pair[0]];
      shift_old2_q      <= shift_old_next;
      shift_new2_q      <= shift_new_next;
      frame_exponent_q  <= exponent_next;
      frame_shift_old_q <= shift_old_next;
      frame_shift_new_q <= shift_new_next;
    end
  end

  // ==========================================================================
  // Pipeline valid bits
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      stage4_q <= '0;
      stage5_q <= '0;
    end else if (advance) begin
      stage1_q <= entry;
      stage2_q <= stage1_aligned;
      stage3_q <= stage2_q;
      stage4_q <= stage3_q;
      stage5_q <= stage4_q;
    end
  end

  // ==========================================================================
  // Stage 3 to 5: align, add, saturate
  // ==========================================================================

  function automatic power_t shift_down(input power_t value, input shift_t amount);
    return (amount >= SHIFT_ZERO) ? '0 : value >> amount[SHIFT_W-2:0];
  endfunction

  power_pair_t                  old_aligned3_q;
  power_pair_t                  new_aligned3_q;
  power_pair_t                  old3_q;
  logic        [1:0][POWER_W:0] sum4_q;
  power_pair_t                  old4_q;
  power_pair_t                  old5_q;
  logic        [1:0]            clipped5_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < 2; lane++) begin
        old_aligned3_q[lane] <= stage2_q.accumulate ? shift_down(old2_q[lane], shift_old2_q) : '0;
        new_aligned3_q[lane] <= shift_down(power2_q[lane], shift_new2_q);
        sum4_q[lane]         <= {1'b0, old_aligned3_q[lane]} + {1'b0, new_aligned3_q[lane]};
        value5_q[lane]       <= sum4_q[lane][POWER_W] ? '1 : sum4_q[lane][POWER_W-1:0];
        clipped5_q[lane]     <= sum4_q[lane][POWER_W];
      end
      old3_q <= old2_q;
      old4_q <= old3_q;
      old5_q <= old4_q;
    end
  end

  // ==========================================================================
  // Bin saturation and output
  // ==========================================================================

  logic bin_saturated_q;
  logic bin_saturated_next;

  assign bin_saturated_next = ((stage5_q.pass_first && stage5_q.bin_first) ? 1'b0 :
      bin_saturated_q) || (|clipped5_q) || stage5_q.frame_saturated;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_saturated_q <= 1'b0;
    end else if (advance && stage5_q.valid && stage5_q.write) begin
      bin_saturated_q <= bin_saturated_next;
    end
  end

  assign item_valid = advance && stage5_q.valid;

  always_comb begin
    item            = '0;
    item.peak       = stage5_q.peak;
    item.scan       = stage5_q.scan;
    item.final_scan = stage5_q.final_scan;
    item.pass_first = stage5_q.pass_first;
    item.pass_last  = stage5_q.pass_last;
    item.bin        = stage5_q.bin;
    item.pair       = stage5_q.pair;
    item.new_value  = value5_q;
    item.old_value  = old5_q;
    item.exponent   = stage5_q.exponent;
    item.saturated  = bin_saturated_next;
  end

endmodule
