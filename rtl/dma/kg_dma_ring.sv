// ============================================================================
// kg_dma_ring.sv : one ring writer, pointers and error state
// ============================================================================

module kg_dma_ring
  import kg_pkg::*;
#(
    parameter int BEATS = RECORD_BEATS
) (
    input logic clk,
    input logic rst_n,

    // Records
    input  logic                    record_valid,
    output logic                    record_ready,
    input  logic [BEATS*BEAT_W-1:0] record_data,

    // Firmware
    input ring_cfg_t cfg,
    input logic      irq_clear,

    // Write engine
    output logic [              1:0] queued,
    output logic                     issuable,
    output logic [   AXI_ADDR_W-1:0] head_address,
    input  logic [$clog2(BEATS)-1:0] beat,
    output logic [       BEAT_W-1:0] beat_data,
    input  logic                     head_busy,
    input  logic                     head_done,
    input  logic                     granted,
    input  logic                     response_valid,
    input  logic [              1:0] response,

    // Status
    output ring_status_t status,
    output logic         progress,
    output logic         error
);

  localparam int RECORD_BYTES = BEATS * BEAT_BYTES;
  localparam int RECORD_LOG2 = $clog2(RECORD_BYTES);
  localparam int ENTRY_W = BEATS * BEAT_W;
  localparam int INFLIGHT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int BUFFER_DEPTH = 2;
  localparam logic [RING_PTR_W-1:0] RECORD_STEP = RING_PTR_W'(RECORD_BYTES);

  typedef enum logic [1:0] {
    RING_RUN   = 2'd0,
    RING_ERROR = 2'd1,  // failed write seen, records dropped and counted
    RING_REARM = 2'd2   // re-enabled, waiting for dropped writes to drain
  } ring_state_e;

  typedef logic [RING_PTR_W-1:0] pointer_t;

  ring_state_e                  state_q;
  logic                         enable_q;
  pointer_t                     mask_q;
  logic                         resize_q;
  pointer_t                     alloc_q;
  pointer_t                     alloc_next_q;
  pointer_t                     issue_q;
  pointer_t                     issue_next_q;
  pointer_t                     write_q;
  pointer_t                     write_next_q;
  logic        [INFLIGHT_W-1:0] inflight_q;
  logic                         full_q;
  logic        [           1:0] error_response_q;
  logic        [          31:0] discarded_q;
  logic                         error_q;

  // ==========================================================================
  // Size and space
  // ==========================================================================

  pointer_t                     mask_d;
  pointer_t                     read_aligned;
  pointer_t                     alloc_kept;
  pointer_t                     issue_kept;
  pointer_t                     write_kept;
  pointer_t                     alloc_next;
  pointer_t                     issue_next;
  pointer_t                     write_next;
  logic                         full;
  logic                         landed_full;

  // A size above 2^24 acts as 2^24. A size below one record leaves the ring
  // full for good, so nothing is written.
  always_comb begin
    for (int bit_index = 0; bit_index < RING_PTR_W; bit_index++) begin
      mask_d[bit_index] = 5'(bit_index) < cfg.size_log2;
    end
  end

  assign read_aligned = {cfg.read_pointer[RING_PTR_W-1:RECORD_LOG2], RECORD_LOG2'(0)};
  assign alloc_next   = alloc_next_q & mask_q;
  assign issue_next   = issue_next_q & mask_q;
  assign write_next   = write_next_q & mask_q;
  assign alloc_kept   = alloc_q & mask_q;
  assign issue_kept   = issue_q & mask_q;
  assign write_kept   = write_q & mask_q;
  assign full         = ((alloc_next ^ read_aligned) & mask_q) == '0;

  // In the error state the records after the write pointer are discarded,
  // so only landed records hold a slot.
  assign landed_full  = ((write_next ^ read_aligned) & mask_q) == '0;

  // ==========================================================================
  // Record buffer
  // ==========================================================================

  logic               accept;
  logic               push;
  logic               drop_input;
  logic               fifo_ready;
  logic               fifo_space;
  logic               head_valid;
  logic [ENTRY_W-1:0] head_entry;
  logic               flush;
  logic               pop;

  always_comb begin
    case (state_q)
      RING_RUN:   record_ready = cfg.enable && !full && fifo_ready;
      RING_ERROR: record_ready = rst_n;
      default:    record_ready = 1'b0;
    endcase
  end

  // The push is formed from the buffer's count, without the reset that
  // closes record_ready, so the buffer's storage enable never sees the
  // reset. A push in reset lands in storage whose pointers are held at zero.
  assign fifo_space = queued != 2'(BUFFER_DEPTH);
  assign accept     = record_valid && record_ready;
  assign push       = record_valid && cfg.enable && !full && fifo_space && (state_q == RING_RUN);
  assign drop_input = accept && (state_q != RING_RUN);
  assign flush      = head_valid && !head_busy && (state_q != RING_RUN);
  assign pop        = head_done || flush;

  kg_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUFFER_DEPTH)
  ) buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push),
      .wr_ready(fifo_ready),
      .wr_data (record_data),
      .rd_valid(head_valid),
      .rd_ready(pop),
      .rd_data (head_entry),
      .count   (queued)
  );

  // Head toward the write engine
  logic [BEATS-1:0][BEAT_W-1:0] head_beats;

  assign head_beats = head_entry;
  assign beat_data = head_beats[beat];
  assign issuable = state_q == RING_RUN;
  assign head_address = {
    cfg.base[AXI_ADDR_W-1:RING_PTR_W], (cfg.base[RING_PTR_W-1:0] & ~mask_q) | (issue_q & mask_q)
  };

  // ==========================================================================
  // Pointers and state
  // ==========================================================================

  logic response_ok;
  logic completed;
  logic failed;
  logic drop_response;
  logic rearm_done;

  assign response_ok   = !response[1];
  assign completed     = response_valid && response_ok && (state_q == RING_RUN);
  assign failed        = response_valid && !response_ok && (state_q == RING_RUN);
  assign drop_response = response_valid && (state_q != RING_RUN);
  assign rearm_done    = (state_q == RING_REARM) && (inflight_q == '0) && !head_valid && !head_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= RING_RUN;
      enable_q         <= 1'b0;
      alloc_q          <= '0;
      alloc_next_q     <= RECORD_STEP;
      issue_q          <= '0;
      issue_next_q     <= RECORD_STEP;
      write_q          <= '0;
      write_next_q     <= RECORD_STEP;
      inflight_q       <= '0;
      full_q           <= 1'b0;
      error_response_q <= 2'b00;
      error_q          <= 1'b0;
    end else begin
      enable_q <= cfg.enable;
      full_q   <= (state_q == RING_RUN) ? full : landed_full;
      error_q  <= failed;

      // A new size takes each pointer modulo itself a cycle after the mask
      // changes. The next offsets are formed again from the reduced
      // pointers, because one kept from a smaller size is wrong once the
      // ring grows. A pointer that moves in that cycle is already reduced.
      if (push) begin
        alloc_q      <= alloc_next;
        alloc_next_q <= alloc_next + RECORD_STEP;
      end else if (resize_q) begin
        alloc_q      <= alloc_kept;
        alloc_next_q <= alloc_kept + RECORD_STEP;
      end

      // The head sits at the issue offset and the records behind it follow
      // one slot apart, so no offset is stored with them.
      if (pop) begin
        issue_q      <= issue_next;
        issue_next_q <= issue_next + RECORD_STEP;
      end else if (resize_q) begin
        issue_q      <= issue_kept;
        issue_next_q <= issue_kept + RECORD_STEP;
      end

      if (completed) begin
        write_q      <= write_next;
        write_next_q <= write_next + RECORD_STEP;
      end else if (resize_q) begin
        write_q      <= write_kept;
        write_next_q <= write_kept + RECORD_STEP;
      end

      case ({
        granted, response_valid
      })
        2'b10:   inflight_q <= inflight_q + INFLIGHT_W'(1);
        2'b01:   inflight_q <= inflight_q - INFLIGHT_W'(1);
        default: inflight_q <= inflight_q;
      endcase

      case (state_q)
        RING_RUN: begin
          if (failed) begin
            state_q          <= RING_ERROR;
            error_response_q <= response;
          end
        end
        RING_ERROR: begin
          if (cfg.enable && !enable_q) begin
            state_q <= RING_REARM;
          end
        end
        default: begin
          // Records after the failed one were never counted in the write
          // pointer, so writing restarts where the pointer stopped.
          if (rearm_done) begin
            state_q      <= RING_RUN;
            alloc_q      <= write_q;
            alloc_next_q <= write_next_q;
            issue_q      <= write_q;
            issue_next_q <= write_next_q;
          end
        end
      endcase
    end
  end

  // The mask follows the configuration in reset too, so the space check is
  // right in the first cycle after release.
  always_ff @(posedge clk) begin
    mask_q <= mask_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resize_q <= 1'b0;
    end else begin
      resize_q <= mask_d != mask_q;
    end
  end

  // Discarded records, added a cycle late to keep the record handshake off
  // the 32-bit adder
  logic [1:0] discard_step;
  logic [1:0] discard_step_q;

  assign discard_step = 2'(failed || drop_response) + 2'(drop_input) + 2'(flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_step_q <= '0;
      discarded_q    <= '0;
    end else begin
      discard_step_q <= discard_step;
      discarded_q    <= discarded_q + 32'(discard_step_q);
    end
  end

  // ==========================================================================
  // Status and interrupts
  // ==========================================================================

  assign status.write_pointer  = write_kept;
  assign status.full           = full_q;
  assign status.error_response = error_response_q;
  assign status.discarded      = discarded_q;
  assign error                 = error_q;

  kg_dma_coalesce coalesce (
      .clk        (clk),
      .rst_n      (rst_n),
      .completed  (completed),
      .clear      (irq_clear),
      .irq_count  (cfg.irq_count),
      .irq_timeout(cfg.irq_timeout),
      .progress   (progress)
  );

endmodule
