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

  // The ring view is registered here, because every channel's lag follows
  // the completion pulses. The scheduler then sees each completion a cycle
  // later, still ahead of the time unit's view.
  logic [BANDS-1:0]                    complete_q;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] newest_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else begin
      complete_q <= ring_status.complete;
    end
  end

  always_ff @(posedge clk) begin
    newest_q <= ring_status.newest;
  end

  // First complete block of each band in this timebase
  logic [BANDS-1:0]                    band_valid_q;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] first_block_q;
  logic [BANDS-1:0]                    band_first;

  for (genvar band = 0; band < BANDS; band++) begin : gen_band_first
    assign band_first[band] = complete_q[band] && !band_valid_q[band];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        band_valid_q[band] <= 1'b0;
      end else if (complete_q[band]) begin
        band_valid_q[band] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (band_first[band]) begin
        first_block_q[band] <= newest_q[band];
      end
    end
  end

  // Band-indexed views padded to every band code, so that the unused code
  // reads zero rather than past the end of an array
  assign complete_any   = BAND_SLOTS'(complete_q);
  assign band_valid_any = BAND_SLOTS'(band_valid_q);
  assign band_first_any = BAND_SLOTS'(band_first);
  assign newest_any     = (BAND_SLOTS * BLOCK_INDEX_W)'(newest_q);
  assign first_any      = (BAND_SLOTS * BLOCK_INDEX_W)'(first_block_q);

endmodule
