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
  stage_t              stage5_q;
  stage_t              stage6_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last stage no longer needs the accumulate flag
  stage_t              stage7_q;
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
      stage5_q.valid || stage6_q.valid || stage7_q.valid);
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
  // seven frame cycles, an odd distance, so in every advance the read and the
  // write fall in different banks and each bank needs only one port.
  logic        [1:0]                bank_read;
  logic        [1:0]                bank_write;
  logic        [1:0]                bank_enable;
  bank_addr_t  [1:0]                bank_addr;
  logic        [1:0][2*POWER_W-1:0] bank_rdata;
  power_pair_t                      value7_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_read[bank] = advance && entry.valid && (entry.accumulate || entry.scan) &&
          (entry.pair[0] == 1'(bank));
      bank_write[bank] = advance && stage7_q.valid && stage7_q.write &&
          (stage7_q.pair[0] == 1'(bank));
      bank_enable[bank] = bank_read[bank] || bank_write[bank];
      bank_addr[bank] = bank_write[bank] ? stage7_q.pair[BANK_ADDR_W:1] : entry.pair[BANK_ADDR_W:1];
    end
  end

  // Each bank is split into groups of at most 2,048 words (eight macros).
  // Each group registers the access in copies of its own, which carry
  // dont_touch so that synthesis keeps them apart, because one flop would
  // otherwise drive the pins of every macro. The register adds a cycle, so a
  // read made in one advance is taken two advances later.
  localparam int GROUP_DEPTH_MAX = 2048;
  localparam int GROUP_DEPTH = (BANK_DEPTH > GROUP_DEPTH_MAX) ? GROUP_DEPTH_MAX : BANK_DEPTH;
  localparam int GROUP_ADDR_W = $clog2(GROUP_DEPTH);
  localparam int GROUPS = BANK_DEPTH / GROUP_DEPTH;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic [  GROUP_W-1:0] group;
    logic [2*POWER_W-1:0] group_rdata[GROUPS];

    if (GROUPS > 1) begin : gen_group_decode
      assign group = bank_addr[bank][BANK_ADDR_W-1:GROUP_ADDR_W];
    end else begin : gen_single_group
      assign group = '0;
    end

    for (genvar index = 0; index < GROUPS; index++) begin : gen_group
      (* dont_touch = "true" *) logic enable_q;
      (* dont_touch = "true" *) logic write_q;
      (* dont_touch = "true" *) logic [GROUP_ADDR_W-1:0] address_q;
      (* dont_touch = "true" *) logic [2*POWER_W-1:0] wdata_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          enable_q <= 1'b0;
        end else begin
          enable_q <= bank_enable[bank] && (group == GROUP_W'(index));
        end
      end

      always_ff @(posedge clk) begin
        if (bank_enable[bank]) begin
          write_q   <= bank_write[bank];
          address_q <= bank_addr[bank][GROUP_ADDR_W-1:0];
        end
        if (bank_write[bank]) begin
          wdata_q <= value7_q;
        end
      end

      kg_ram_sp #(
          .DEPTH(GROUP_DEPTH),
          .WIDTH(2 * POWER_W)
      ) u_ram (
          .clk  (clk),
          .en   (enable_q),
          .we   (write_q),
          .addr (address_q),
          .wdata(wdata_q),
          .rdata(group_rdata[index])
      );
    end

    // Group select, following the last read
    if (GROUPS > 1) begin : gen_read_select
      logic               read_issued_q;
      logic [GROUP_W-1:0] request_group_q;
      logic [GROUP_W-1:0] read_group_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_issued_q <= 1'b0;
        end else begin
          read_issued_q <= bank_read[bank];
        end
      end

      always_ff @(posedge clk) begin
        if (bank_read[bank]) begin
          request_group_q <= group;
        end
        if (read_issued_q) begin
          read_group_q <= request_group_q;
        end
      end

      assign bank_rdata[bank] = group_rdata[read_group_q];
    end else begin : gen_single_read
      assign bank_rdata[bank] = group_rdata[0];
    end
  end

  // ==========================================================================
  // Stage 1 to 2: frame alignment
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
      stage6_q <= '0;
      stage7_q <= '0;
    end else if (advance) begin
      stage1_q <= entry;
      stage2_q <= stage1_aligned;
      stage3_q <= stage2_q;
      stage4_q <= stage3_q;
      stage5_q <= stage4_q;
      stage6_q <= stage5_q;
      stage7_q <= stage6_q;
    end
  end

  // ==========================================================================
  // Stage 3 to 7: align, add, saturate, compare
  // ==========================================================================

  // The add is carry-split over stages 4 and 5. The peak unit takes the
  // larger cell of a pair, so the compare of the saturated sums is made here
  // in halves over stages 6 and 7.
  localparam int LOW_W = POWER_W / 2;
  localparam int HIGH_W = POWER_W - LOW_W;

  function automatic power_t shift_down(input power_t value, input shift_t amount);
    return (amount >= SHIFT_ZERO) ? '0 : value >> amount[SHIFT_W-2:0];
  endfunction

  power_pair_t                   old2;
  power_pair_t                   old_aligned3_q;
  power_pair_t                   new_aligned3_q;
  power_pair_t                   old3_q;
  logic        [1:0][   LOW_W:0] sum_low4_q;
  logic        [1:0][HIGH_W-1:0] old_high4_q;
  logic        [1:0][HIGH_W-1:0] new_high4_q;
  power_pair_t                   old4_q;
  logic        [1:0][ POWER_W:0] sum5_q;
  power_pair_t                   old5_q;
  power_pair_t                   value5;
  power_pair_t                   value6_q;
  logic        [1:0]             clipped6_q;
  logic                          high_greater6_q;
  logic                          high_equal6_q;
  logic                          low_greater6_q;
  power_pair_t                   old6_q;
  logic        [1:0]             clipped7_q;
  logic                          odd_larger7_q;
  power_pair_t                   old7_q;

  assign old2 = bank_rdata[stage2_q.pair[0]];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      value5[lane] = sum5_q[lane][POWER_W] ? '1 : sum5_q[lane][POWER_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < 2; lane++) begin
        old_aligned3_q[lane] <= stage2_q.accumulate ? shift_down(old2[lane], shift_old2_q) : '0;
        new_aligned3_q[lane] <= shift_down(power2_q[lane], shift_new2_q);
        sum_low4_q[lane] <= {1'b0, old_aligned3_q[lane][LOW_W-1:0]} +
            {1'b0, new_aligned3_q[lane][LOW_W-1:0]};
        old_high4_q[lane] <= old_aligned3_q[lane][POWER_W-1:LOW_W];
        new_high4_q[lane] <= new_aligned3_q[lane][POWER_W-1:LOW_W];
        sum5_q[lane] <= {
          ({1'b0, old_high4_q[lane]} + {1'b0, new_high4_q[lane]} + (HIGH_W + 1)'(sum_low4_q[lane][LOW_W])),
          sum_low4_q[lane][LOW_W-1:0]
        };
        value6_q[lane] <= value5[lane];
        clipped6_q[lane] <= sum5_q[lane][POWER_W];
        value7_q[lane] <= value6_q[lane];
        clipped7_q[lane] <= clipped6_q[lane];
      end
      high_greater6_q <= value5[1][POWER_W-1:LOW_W] > value5[0][POWER_W-1:LOW_W];
      high_equal6_q <= value5[1][POWER_W-1:LOW_W] == value5[0][POWER_W-1:LOW_W];
      low_greater6_q <= value5[1][LOW_W-1:0] > value5[0][LOW_W-1:0];
      odd_larger7_q <= high_greater6_q || (high_equal6_q && low_greater6_q);
      old3_q <= old2;
      old4_q <= old3_q;
      old5_q <= old4_q;
      old6_q <= old5_q;
      old7_q <= old6_q;
    end
  end

  // ==========================================================================
  // Bin saturation and output
  // ==========================================================================

  logic bin_saturated_q;
  logic bin_saturated_next;

  assign bin_saturated_next = ((stage7_q.pass_first && stage7_q.bin_first) ? 1'b0 :
      bin_saturated_q) || (|clipped7_q) || stage7_q.frame_saturated;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_saturated_q <= 1'b0;
    end else if (advance && stage7_q.valid && stage7_q.write) begin
      bin_saturated_q <= bin_saturated_next;
    end
  end

  assign item_valid = advance && stage7_q.valid;

  always_comb begin
    item                = '0;
    item.peak           = stage7_q.peak;
    item.scan           = stage7_q.scan;
    item.final_scan     = stage7_q.final_scan;
    item.pass_first     = stage7_q.pass_first;
    item.pass_last      = stage7_q.pass_last;
    item.bin            = stage7_q.bin;
    item.pair           = stage7_q.pair;
    item.new_value      = value7_q;
    item.new_odd_larger = odd_larger7_q;
    item.old_value      = old7_q;
    item.exponent       = stage7_q.exponent;
    item.saturated      = bin_saturated_next;
  end

endmodule
