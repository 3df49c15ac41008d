// ============================================================================
// kg_sched_bands.sv : ring state by band code
// ============================================================================

module kg_sched_bands
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,

    kg_if_ring_status.sink ring_status,

    output logic [(1<<BAND_W)-1:0]                    complete_any,
    output logic [(1<<BAND_W)-1:0]                    band_valid_any,
    output logic [(1<<BAND_W)-1:0]                    band_first_any,
    output logic [(1<<BAND_W)-1:0][BLOCK_INDEX_W-1:0] newest_any,
    output logic [(1<<BAND_W)-1:0][BLOCK_INDEX_W-1:0] first_any
);

  localparam int BAND_SLOTS = 1 << BAND_W;

  // First complete block of each band in this timebase
  logic [BANDS-1:0]                    band_valid_q;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] first_block_q;
  logic [BANDS-1:0]                    band_first;

  for (genvar band = 0; band < BANDS; band++) begin : gen_band_first
    assign band_first[band] = ring_status.complete[band] && !band_valid_q[band];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        band_valid_q[band] <= 1'b0;
      end else if (ring_status.complete[band]) begin
        band_valid_q[band] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (band_first[band]) begin
        first_block_q[band] <= ring_status.newest[band];
      end
    end
  end

  // Band-indexed views padded to every band code, so that the unused code
  // reads zero rather than past the end of an array
  assign complete_any   = BAND_SLOTS'(ring_status.complete);
  assign band_valid_any = BAND_SLOTS'(band_valid_q);
  assign band_first_any = BAND_SLOTS'(band_first);
  assign newest_any     = (BAND_SLOTS * BLOCK_INDEX_W)'(ring_status.newest);
  assign first_any      = (BAND_SLOTS * BLOCK_INDEX_W)'(first_block_q);

endmodule
