// ============================================================================
// kg_corr_read.sv : block word reads and end-of-block slot check
// ============================================================================

module kg_corr_read
  import kg_pkg::*;
  import kg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Jobs in dispatch order, one slot after the other
    input logic [SLOTS-1:0]                     job_valid,
    input logic [SLOTS-1:0][        BAND_W-1:0] job_band,
    input logic [SLOTS-1:0][ BLOCK_INDEX_W-1:0] job_block,
    input logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_first,
    input logic [SLOTS-1:0][BLOCK_OFFSET_W-1:0] job_end,

    kg_if_ring_read.reader ring,
    kg_if_ring_status.sink ring_status,

    output logic              word_valid,
    input  logic              word_ready,
    output logic [WORD_W-1:0] word_data,

    // First word of each job returned after the slot could have been reused
    output logic [SLOTS-1:0]                            slot_bad,
    output logic [SLOTS-1:0][BLOCK_SHIFT-LANE_BITS-1:0] slot_bad_word
);

  localparam int BUFFER = 8;
  localparam int FILL_W = $clog2(BUFFER + 1);
  localparam int BLOCK_WORD_W = BLOCK_SHIFT - LANE_BITS;

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                  read_slot_q;
  logic                  reading_q;
  logic [BLOCK_WORD_W:0] word_q;
  logic [BLOCK_WORD_W:0] last_word;
  logic [BLOCK_WORD_W:0] first_word;
  logic [    FILL_W-1:0] in_flight_q;
  logic [    FILL_W-1:0] fifo_count;
  logic                  request;
  logic                  response_kept;
  logic [    FILL_W-1:0] discard_q;

  assign first_word = job_first[read_slot_q][BLOCK_OFFSET_W-1:LANE_BITS];
  assign last_word = (BLOCK_WORD_W + 1)'((job_end[read_slot_q] - 1'b1) >> LANE_BITS);

  assign ring.req_valid = rst_n && reading_q && !clear &&
      ((in_flight_q + fifo_count) < FILL_W'(BUFFER));
  assign ring.req_band = job_band[read_slot_q];
  assign ring.req_word = {job_block[read_slot_q][2:0], word_q[BLOCK_WORD_W-1:0]};
  assign request = ring.req_valid && ring.req_ready;

  // A job with nothing to read is passed over. A slot is read once per job.
  logic [SLOTS-1:0] read_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_slot_q <= 1'b0;
      reading_q   <= 1'b0;
      word_q      <= '0;
      read_done_q <= '0;
    end else begin
      read_done_q <= read_done_q & job_valid;
      if (!reading_q) begin
        if (job_valid[read_slot_q] && !read_done_q[read_slot_q]) begin
          if (job_end[read_slot_q] > job_first[read_slot_q]) begin
            reading_q <= 1'b1;
            word_q    <= first_word;
          end else begin
            read_slot_q              <= !read_slot_q;
            read_done_q[read_slot_q] <= 1'b1;
          end
        end
      end else if (request) begin
        if (word_q == last_word) begin
          reading_q                <= 1'b0;
          read_slot_q              <= !read_slot_q;
          read_done_q[read_slot_q] <= 1'b1;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Response tags
  // ==========================================================================

  logic [        BUFFER-1:0]                    tag_slot_q;
  logic [        BUFFER-1:0][ BLOCK_WORD_W-1:0] tag_word_q;
  logic [$clog2(BUFFER)-1:0]                    tag_write_q;
  logic [$clog2(BUFFER)-1:0]                    tag_read_q;
  logic                                         tag_slot;
  logic [  BLOCK_WORD_W-1:0]                    tag_word;
  logic [         SLOTS-1:0][BLOCK_INDEX_W-1:0] limit_q;

  // First block index that would overwrite each job's slot, formed ahead
  // of its reads so that the end check is a compare only. The add takes two
  // cycles in halves, which the job's preparation hides.
  localparam int LIMIT_LOW_W = BLOCK_INDEX_W / 2;

  logic [SLOTS-1:0][LIMIT_LOW_W:0] limit_low_q;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      limit_low_q[slot] <= {1'b0, job_block[slot][LIMIT_LOW_W-1:0]} + (LIMIT_LOW_W + 1)'(RING_SLOTS);
      limit_q[slot] <= {
        job_block[slot][BLOCK_INDEX_W-1:LIMIT_LOW_W] + (BLOCK_INDEX_W - LIMIT_LOW_W)'(limit_low_q[slot][LIMIT_LOW_W]),
        limit_low_q[slot][LIMIT_LOW_W-1:0]
      };
    end
  end

  // Block compare in chunks side by side, because a compare of the whole
  // index is built as one long chain.
  localparam int CHUNK_W = 14;
  localparam int CHUNKS = (BLOCK_INDEX_W + CHUNK_W - 1) / CHUNK_W;

  function automatic logic block_below(input logic [BLOCK_INDEX_W-1:0] index,
                                       input logic [BLOCK_INDEX_W-1:0] limit);
    logic [CHUNKS*CHUNK_W-1:0] index_wide;
    logic [CHUNKS*CHUNK_W-1:0] limit_wide;
    logic                      below;
    index_wide = (CHUNKS * CHUNK_W)'(index);
    limit_wide = (CHUNKS * CHUNK_W)'(limit);
    below      = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (index_wide[chunk*CHUNK_W+:CHUNK_W] < limit_wide[chunk*CHUNK_W+:CHUNK_W]) begin
        below = 1'b1;
      end else if (index_wide[chunk*CHUNK_W+:CHUNK_W] != limit_wide[chunk*CHUNK_W+:CHUNK_W]) begin
        below = 1'b0;
      end
    end
    return below;
  endfunction

  logic intact;

  assign response_kept = ring.rsp_valid && (discard_q == '0);
  assign tag_slot      = tag_slot_q[tag_read_q];
  assign tag_word      = tag_word_q[tag_read_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      discard_q   <= '0;
    end else begin
      in_flight_q <= in_flight_q + FILL_W'(request) - FILL_W'(ring.rsp_valid);
      if (clear) begin
        discard_q <= in_flight_q - FILL_W'(ring.rsp_valid);
      end else if (ring.rsp_valid && (discard_q != '0)) begin
        discard_q <= discard_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_write_q <= '0;
      tag_read_q  <= '0;
    end else begin
      if (request) begin
        tag_write_q <= tag_write_q + 1'b1;
      end
      if (response_kept) begin
        tag_read_q <= tag_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      tag_slot_q[tag_write_q] <= read_slot_q;
      tag_word_q[tag_write_q] <= word_q[BLOCK_WORD_W-1:0];
    end
  end

  // The block read is intact while the writer has not started block k + 8.
  // The writer only moves forward, so a pass now covers every earlier word.
  // Each job's check is formed every cycle from the status of the cycle
  // before. A word returns two cycles after its read was accepted, so the
  // status used is still later than the read of the word itself.
  logic [SLOTS-1:0] slot_intact_q;

  logic [SLOTS-1:0][BANDS-1:0] band_below;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int band = 0; band < BANDS; band++) begin
        band_below[slot][band] = ring_status.writing_valid[band] &&
            block_below(ring_status.writing[band], limit_q[slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_intact_q[slot] <= 1'b0;
      for (int band = 0; band < BANDS; band++) begin
        if (job_band[slot] == BAND_W'(band)) begin
          slot_intact_q[slot] <= band_below[slot][band];
        end
      end
    end
  end

  assign intact = slot_intact_q[tag_slot];

  // The result of each check is registered before it is filed. A word
  // spends at least one cycle in the buffer, so a failed check is filed
  // before the word can be correlated.
  logic                    check_valid_q;
  logic                    check_intact_q;
  logic                    check_slot_q;
  logic [BLOCK_WORD_W-1:0] check_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= response_kept;
    end
    check_intact_q <= intact;
    check_slot_q   <= tag_slot;
    check_word_q   <= tag_word;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!rst_n || clear) begin
        slot_bad[slot] <= 1'b0;
      end else if (!job_valid[slot]) begin
        slot_bad[slot] <= 1'b0;
      end else if (check_valid_q && (check_slot_q == 1'(slot)) && !check_intact_q && !slot_bad[slot]) begin
        slot_bad[slot]      <= 1'b1;
        slot_bad_word[slot] <= check_word_q;
      end
    end
  end

  // ==========================================================================
  // Word buffer
  // ==========================================================================

  // Requests are only made with room for their answers, so the buffer is
  // never full when a word returns.
  logic unused_fifo_ready;

  kg_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(BUFFER)
  ) words (
      .clk     (clk),
      .rst_n   (rst_n && !clear),
      .wr_valid(response_kept),
      .wr_ready(unused_fifo_ready),
      .wr_data (ring.rsp_data),
      .rd_valid(word_valid),
      .rd_ready(word_ready),
      .rd_data (word_data),
      .count   (fifo_count)
  );

endmodule
