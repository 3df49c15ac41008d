// ============================================================================
// kg_dma_write.sv : ring arbitration, AW and W channels
// ============================================================================

module kg_dma_write
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic [RINGS-1:0][           1:0] queued,
    input  logic [RINGS-1:0]                 issuable,
    input  logic [RINGS-1:0][AXI_ADDR_W-1:0] head_address,
    output logic [      3:0]                 beat,
    input  logic [RINGS-1:0][    BEAT_W-1:0] beat_data,
    output logic [RINGS-1:0]                 head_busy,
    output logic [RINGS-1:0]                 head_done,
    output logic [RINGS-1:0]                 granted,

    // Write address
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [           1:0] aw_ring,
    output logic [AXI_ADDR_W-1:0] aw_address,
    output logic [           3:0] aw_length,

    // Write data
    output logic              w_valid,
    input  logic              w_ready,
    output logic [BEAT_W-1:0] w_data,
    output logic              w_last,

    // Responses
    input logic response_valid
);

  localparam int RING_W = $clog2(RINGS);
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int AW_W = RING_W + AXI_ADDR_W + 4;
  localparam int W_W = BEAT_W + 1;

  function automatic logic [3:0] last_beat(input logic [RING_W-1:0] ring);
    return (ring == RING_SNAPSHOT) ? 4'(SNAPSHOT_BEATS - 1) : 4'(RECORD_BEATS - 1);
  endfunction

  logic                     active_q;
  logic [       RING_W-1:0] ring_q;
  logic [              3:0] beat_q;
  logic [              3:0] last_q;
  logic [       RING_W-1:0] priority_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  logic                     aw_pending_q;
  logic                     aw_in_ready;
  logic                     w_in_ready;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic [        RINGS-1:0] request;
  logic                     beat_send;
  logic                     record_done;
  logic                     slot_free;
  logic                     grant;
  logic [       RING_W-1:0] grant_ring;
  logic                     found;

  assign beat_send   = active_q && w_in_ready;
  assign record_done = beat_send && (beat_q == last_q);
  assign slot_free   = !active_q || record_done;

  // The ring being sent keeps its head until its last beat, so it asks again
  // only with a second record behind it.
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      if (active_q && ring_q == RING_W'(ring)) begin
        request[ring] = issuable[ring] && (queued[ring] > 2'd1);
      end else begin
        request[ring] = issuable[ring] && (queued[ring] != 2'd0);
      end
    end
  end

  // Round robin from the ring after the last grant
  logic [RING_W-1:0] candidate;

  always_comb begin
    found      = 1'b0;
    grant_ring = priority_q;
    candidate  = priority_q;
    for (int step = 1; step <= RINGS; step++) begin
      candidate = priority_q + RING_W'(step);
      if (!found && request[candidate]) begin
        found      = 1'b1;
        grant_ring = candidate;
      end
    end
  end

  assign grant = found && slot_free && aw_in_ready && !aw_pending_q
      && (outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      granted[ring]   = grant && (grant_ring == RING_W'(ring));
      head_busy[ring] = active_q && (ring_q == RING_W'(ring));
      head_done[ring] = record_done && (ring_q == RING_W'(ring));
    end
  end

  // ==========================================================================
  // Beat sequencing
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      ring_q        <= '0;
      beat_q        <= '0;
      last_q        <= '0;
      priority_q    <= RING_W'(RINGS - 1);
      outstanding_q <= '0;
    end else begin
      if (slot_free) begin
        active_q <= grant;
      end
      if (grant) begin
        ring_q     <= grant_ring;
        beat_q     <= '0;
        last_q     <= last_beat(grant_ring);
        priority_q <= grant_ring;
      end else if (beat_send && !record_done) begin
        beat_q <= beat_q + 4'd1;
      end

      case ({
        grant, response_valid
      })
        2'b10:   outstanding_q <= outstanding_q + OUTSTANDING_W'(1);
        2'b01:   outstanding_q <= outstanding_q - OUTSTANDING_W'(1);
        default: outstanding_q <= outstanding_q;
      endcase
    end
  end

  assign beat = beat_q;

  // ==========================================================================
  // Channel registers
  // ==========================================================================

  logic [AW_W-1:0] aw_in;
  logic [AW_W-1:0] aw_out;
  logic [ W_W-1:0] w_in;
  logic [ W_W-1:0] w_out;

  // The AW leaves the cycle after its grant, when a record chained behind one
  // of the same ring has become the head.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
    end else begin
      aw_pending_q <= grant;
    end
  end

  assign aw_in = {ring_q, head_address[ring_q], last_q};
  assign w_in  = {beat_data[ring_q], beat_q == last_q};

  kg_dma_skid #(
      .WIDTH(AW_W)
  ) aw_register (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_pending_q),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data (aw_out)
  );

  kg_dma_skid #(
      .WIDTH(W_W)
  ) w_register (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_send),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_out)
  );

  assign {aw_ring, aw_address, aw_length} = aw_out;
  assign {w_data, w_last} = w_out;

endmodule
