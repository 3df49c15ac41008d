// ============================================================================
// kg_ring.sv : sub-band sample rings with per-engine copies
// ============================================================================

module kg_ring #(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    kg_if_timebase.sink timebase,

    kg_if_band_sample.sink l1_in,
    kg_if_band_sample.sink g1_in,
    kg_if_band_sample.sink l5_in,

    kg_if_ring_status.source status,

    kg_if_ring_read.ring engine_port[NUM_ENGINES],
    kg_if_ring_read.ring acq_port
);
  import kg_pkg::*;

  localparam int PORTS = NUM_ENGINES + 1;
  localparam int PORT_ACQ = NUM_ENGINES;
  localparam int LANE_W = $clog2(LANES_PER_WORD);
  localparam int SAMPLE_W = 2 * CODE_W;
  localparam int WORD_INDEX_W = INDEX_W - LANE_W;
  localparam int BLOCK_WORD_W = BLOCK_SHIFT - LANE_W;
  localparam int COPY_DEPTH = BANDS * RING_WORDS;
  localparam int COPY_ADDR_W = BAND_W + RING_WORD_ADDR_W;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES_PER_WORD - 1);
  localparam logic [BLOCK_WORD_W-1:0] LAST_WORD = BLOCK_WORD_W'(BLOCK_WORDS - 1);

  if (NUM_ENGINES < 1 || NUM_ENGINES > ENGINES_MAX) begin : gen_engine_check
    $error("kg_ring: NUM_ENGINES must be 1 to %0d", ENGINES_MAX);
  end

  if (RING_WORDS != (1 << RING_WORD_ADDR_W) || BANDS > (1 << BAND_W)) begin : gen_layout_check
    $error("kg_ring: a copy address must be the band above the ring word");
  end

  // ==========================================================================
  // Port unpacking
  // ==========================================================================

  logic                                         restart;
  logic [      BANDS-1:0]                       sample_valid;
  logic [      BANDS-1:0]                       sample_first;
  logic [      BANDS-1:0][         INDEX_W-1:0] sample_index;
  logic [      BANDS-1:0][        SAMPLE_W-1:0] sample_value;

  logic [      PORTS-1:0]                       read_valid;
  logic [      PORTS-1:0]                       read_ready;
  logic [      PORTS-1:0][          BAND_W-1:0] read_band;
  logic [      PORTS-1:0][RING_WORD_ADDR_W-1:0] read_word;
  logic [      PORTS-1:0]                       response_valid;
  logic [NUM_ENGINES-1:0][          WORD_W-1:0] response_data;

  assign restart = timebase.restart;

  assign sample_valid[BAND_L1] = l1_in.valid;
  assign sample_first[BAND_L1] = l1_in.first;
  assign sample_index[BAND_L1] = l1_in.index;
  assign sample_value[BAND_L1] = {l1_in.q, l1_in.i};

  assign sample_valid[BAND_G1] = g1_in.valid;
  assign sample_first[BAND_G1] = g1_in.first;
  assign sample_index[BAND_G1] = g1_in.index;
  assign sample_value[BAND_G1] = {g1_in.q, g1_in.i};

  assign sample_valid[BAND_L5] = l5_in.valid;
  assign sample_first[BAND_L5] = l5_in.first;
  assign sample_index[BAND_L5] = l5_in.index;
  assign sample_value[BAND_L5] = {l5_in.q, l5_in.i};

  for (genvar port = 0; port < NUM_ENGINES; port++) begin : gen_engine_port
    assign read_valid[port]            = engine_port[port].req_valid;
    assign read_band[port]             = engine_port[port].req_band;
    assign read_word[port]             = engine_port[port].req_word;
    assign engine_port[port].req_ready = read_ready[port];
    assign engine_port[port].rsp_valid = response_valid[port];
    assign engine_port[port].rsp_data  = response_data[port];
  end

  assign read_valid[PORT_ACQ] = acq_port.req_valid;
  assign read_band[PORT_ACQ]  = acq_port.req_band;
  assign read_word[PORT_ACQ]  = acq_port.req_word;
  assign acq_port.req_ready   = read_ready[PORT_ACQ];
  assign acq_port.rsp_valid   = response_valid[PORT_ACQ];
  assign acq_port.rsp_data    = response_data[0];

  // ==========================================================================
  // Word packing
  // ==========================================================================

  // A band is armed by its first sample after a restart and drops every
  // sample until then. A first sample in the restart cycle itself is kept.
  logic [BANDS-1:0]                   armed;
  logic [BANDS-1:0]                   take;
  logic [BANDS-1:0]                   block_whole;
  logic [BANDS-1:0]                   word_pending;
  logic [BANDS-1:0]                   word_closes_block;
  logic [BANDS-1:0]                   served;
  logic [BANDS-1:0][      WORD_W-1:0] packed_word;
  logic [BANDS-1:0][WORD_INDEX_W-1:0] word_index;

  for (genvar band = 0; band < BANDS; band++) begin : gen_pack
    logic [      LANE_W-1:0] lane;
    logic [BLOCK_WORD_W-1:0] block_word;
    logic                    lane_last;
    logic                    block_start;
    logic                    block_end;

    assign lane        = sample_index[band][LANE_W-1:0];
    assign block_word  = sample_index[band][BLOCK_SHIFT-1:LANE_W];
    assign lane_last   = (lane == LAST_LANE);
    assign block_start = (sample_index[band][BLOCK_SHIFT-1:0] == '0);
    assign block_end   = lane_last && (block_word == LAST_WORD);
    assign take[band]  = sample_valid[band] && (sample_first[band] || (armed[band] && !restart));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed[band]             <= 1'b0;
        block_whole[band]       <= 1'b0;
        word_pending[band]      <= 1'b0;
        word_closes_block[band] <= 1'b0;
      end else begin
        if (restart) begin
          armed[band] <= 1'b0;
        end
        if (take[band] && sample_first[band]) begin
          armed[band] <= 1'b1;
        end

        // Block started inside this timebase
        if (take[band] && (sample_first[band] || block_start)) begin
          block_whole[band] <= block_start;
        end

        if (restart || served[band]) begin
          word_pending[band] <= 1'b0;
        end
        if (take[band] && lane_last) begin
          word_pending[band]      <= 1'b1;
          word_closes_block[band] <= block_end && block_whole[band] && !sample_first[band];
        end
      end
    end

    // Lanes below the first sample of a timebase keep stale values. They lie
    // in a block that never becomes complete.
    always_ff @(posedge clk) begin
      if (take[band]) begin
        packed_word[band][lane*SAMPLE_W+:SAMPLE_W] <= sample_value[band];
      end
      if (take[band] && lane_last) begin
        word_index[band] <= sample_index[band][INDEX_W-1:LANE_W];
      end
    end
  end

  // ==========================================================================
  // Write queue
  // ==========================================================================

  // The queue is one pending word per band, three entries in all, served one
  // a cycle at fixed priority L1, G1, L5. A pending word is written within
  // three cycles, and the next sample of its band cannot come for twelve
  // cycles, so the packing register is free again before it is reused and
  // the queue cannot overflow.
  logic [  COPY_ADDR_W-1:0] write_address;
  logic [BLOCK_INDEX_W-1:0] write_block;
  logic                     write_next;

  logic [       BAND_W-1:0] pick_band;
  logic [       WORD_W-1:0] pick_data;
  logic [ WORD_INDEX_W-1:0] pick_index;

  assign served = word_pending & ~(word_pending - BANDS'(1));

  // One-hot select
  always_comb begin
    pick_band  = '0;
    pick_data  = '0;
    pick_index = '0;
    for (int band = 0; band < BANDS; band++) begin
      if (served[band]) begin
        pick_band  = pick_band | BAND_W'(band);
        pick_data  = pick_data | packed_word[band];
        pick_index = pick_index | word_index[band];
      end
    end
  end

  assign write_next = (|word_pending) && !restart;

  // The write flag is registered once per band and once per copy, because a
  // single flop would drive every status enable and both sides of every copy.
  // The write word is registered once per copy for the same reason, as each
  // copy spreads it over all of its macros. The copies are equal registers and
  // carry dont_touch so that synthesis keeps them apart.
  logic [      BANDS-1:0]             band_write;
  logic [      BANDS-1:0]             band_write_closes;
  (* dont_touch = "true" *)
  logic [NUM_ENGINES-1:0]             copy_write;
  (* dont_touch = "true" *)
  logic [NUM_ENGINES-1:0][WORD_W-1:0] copy_write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_write        <= '0;
      band_write_closes <= '0;
      copy_write        <= '0;
    end else begin
      band_write        <= restart ? '0 : served;
      band_write_closes <= restart ? '0 : served & word_closes_block;
      copy_write        <= {NUM_ENGINES{write_next}};
    end
  end

  always_ff @(posedge clk) begin
    if (|word_pending) begin
      write_address   <= {pick_band, pick_index[RING_WORD_ADDR_W-1:0]};
      write_block     <= pick_index[WORD_INDEX_W-1:BLOCK_WORD_W];
      copy_write_data <= {NUM_ENGINES{pick_data}};
    end
  end

  // ==========================================================================
  // Block status
  // ==========================================================================

  // End-of-block contract for readers. A reader may start on block k when
  // newest - 6 <= k <= newest and k completed in the current timebase. After
  // the last word of the block has returned, it must find writing_valid high
  // and writing < k + 8. Otherwise the first word of block k + 8 has been
  // written into the slot and some of the words read may belong to it.
  // writing only grows within a timebase, so one check at the end covers
  // every word. status changes on the edge that writes the word, so a read
  // that follows the write is always caught. A restart is not caught by this
  // check, because writing starts again from the new first sample.
  logic [BANDS-1:0]                    status_valid;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] status_newest;
  logic [BANDS-1:0]                    status_writing_valid;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] status_writing;
  logic [BANDS-1:0]                    status_complete;

  // The block indices take the clear one cycle late from a flop of their
  // own per band, so the reset and restart nets carry only the flags. No
  // word is written in that cycle, and each index reads as zero while its
  // flag is low, as it would after a clear.
  for (genvar band = 0; band < BANDS; band++) begin : gen_status
    (* dont_touch = "true" *)
    logic index_clear_q;

    always_ff @(posedge clk) begin
      index_clear_q <= !rst_n || restart;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        status_valid[band]         <= 1'b0;
        status_writing_valid[band] <= 1'b0;
        status_complete[band]      <= 1'b0;
      end else begin
        status_complete[band] <= band_write_closes[band];
        if (band_write[band]) begin
          status_writing_valid[band] <= 1'b1;
        end
        if (band_write_closes[band]) begin
          status_valid[band] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (index_clear_q) begin
        status_newest[band]  <= '0;
        status_writing[band] <= '0;
      end else begin
        if (band_write[band]) begin
          status_writing[band] <= write_block;
        end
        if (band_write_closes[band]) begin
          status_newest[band] <= write_block;
        end
      end
    end

    assign status.newest[band]  = status_valid[band] ? status_newest[band] : '0;
    assign status.writing[band] = status_writing_valid[band] ? status_writing[band] : '0;
  end

  assign status.valid         = status_valid;
  assign status.writing_valid = status_writing_valid;
  assign status.complete      = status_complete;

  // ==========================================================================
  // Read arbitration
  // ==========================================================================

  // Copy 0 serves the acquisition port ahead of engine 0. A write takes every
  // copy for its cycle. Nothing is accepted during reset.
  logic [PORTS-1:0] grant;

  for (genvar port = 0; port < PORTS; port++) begin : gen_ready
    if (port == 0) begin : gen_shared
      assign read_ready[port] = rst_n && !copy_write[0] && !read_valid[PORT_ACQ];
    end else if (port == PORT_ACQ) begin : gen_acq
      assign read_ready[port] = rst_n && !copy_write[0];
    end else begin : gen_own
      assign read_ready[port] = rst_n && !copy_write[port];
    end
    assign grant[port] = read_valid[port] && read_ready[port];
  end

  // ==========================================================================
  // Ring copies
  // ==========================================================================

  logic [NUM_ENGINES-1:0]                  ram_enable;
  logic [NUM_ENGINES-1:0]                  ram_write;
  logic [NUM_ENGINES-1:0][COPY_ADDR_W-1:0] ram_address;
  logic [NUM_ENGINES-1:0][     WORD_W-1:0] ram_read_data;
  logic [      PORTS-1:0]                  read_issued;

  for (genvar copy = 0; copy < NUM_ENGINES; copy++) begin : gen_copy
    logic copy_read;

    if (copy == 0) begin : gen_shared
      assign copy_read = grant[0] || grant[PORT_ACQ];
      always_comb begin
        if (copy_write[copy]) begin
          ram_address[copy] = write_address;
        end else if (read_valid[PORT_ACQ]) begin
          ram_address[copy] = {read_band[PORT_ACQ], read_word[PORT_ACQ]};
        end else begin
          ram_address[copy] = {read_band[copy], read_word[copy]};
        end
      end
    end else begin : gen_own
      assign copy_read = grant[copy];
      assign ram_address[copy] = copy_write[copy] ? write_address : {read_band[copy], read_word[copy]};
    end

    assign ram_enable[copy] = copy_write[copy] || copy_read;
    assign ram_write[copy]  = copy_write[copy];

    kg_ram_sp #(
        .DEPTH(COPY_DEPTH),
        .WIDTH(WORD_W)
    ) copy_ram (
        .clk  (clk),
        .en   (ram_enable[copy]),
        .we   (ram_write[copy]),
        .addr (ram_address[copy]),
        .wdata(copy_write_data[copy]),
        .rdata(ram_read_data[copy])
    );

    // Read data is registered once more, so a word returns two cycles after
    // its request is accepted.
    logic copy_issued;

    if (copy == 0) begin : gen_shared_issued
      assign copy_issued = read_issued[0] || read_issued[PORT_ACQ];
    end else begin : gen_own_issued
      assign copy_issued = read_issued[copy];
    end

    always_ff @(posedge clk) begin
      if (copy_issued) begin
        response_data[copy] <= ram_read_data[copy];
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued    <= '0;
      response_valid <= '0;
    end else begin
      read_issued    <= grant;
      response_valid <= read_issued;
    end
  end

endmodule
