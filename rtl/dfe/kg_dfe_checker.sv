// ============================================================================
// kg_dfe_checker.sv : front-end input and output assertions
// ============================================================================

module kg_dfe_checker
  import kg_pkg::*;
#(
    parameter int MIN_SPACING = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          restart,
    input logic                          raw_valid,
    input logic                          raw_first,
    input logic [BANDS-1:0]              band_valid,
    input logic [BANDS-1:0]              band_first,
    input logic [BANDS-1:0]              band_blanked,
    input logic [BANDS-1:0][INDEX_W-1:0] band_index
);

  // ==========================================================================
  // Input stream
  // ==========================================================================

  logic awaiting_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting_first_q <= 1'b0;
    end else if (restart) begin
      awaiting_first_q <= !raw_valid;
    end else if (raw_valid) begin
      awaiting_first_q <= 1'b0;
    end
  end

  // The chains share the NCO carry and the mixer slots across this gap
  a_raw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid |=> !raw_valid [* MIN_SPACING - 1])
  else $error("kg_dfe_checker: raw samples closer than %0d cycles", MIN_SPACING);

  a_raw_first_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_valid && (restart || awaiting_first_q) |-> raw_first)
  else $error("kg_dfe_checker: first sample after a restart not marked first");

  a_raw_first_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_valid && raw_first |-> restart || awaiting_first_q)
  else $error("kg_dfe_checker: sample marked first without a restart");

  // ==========================================================================
  // Sub-band outputs
  // ==========================================================================

  for (genvar b = 0; b < BANDS; b++) begin : gen_band
    logic               seen_q;
    logic [INDEX_W-1:0] last_index_q;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        seen_q <= 1'b0;
      end else if (band_valid[b]) begin
        seen_q       <= 1'b1;
        last_index_q <= band_index[b];
      end
    end

    a_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        band_valid[b] && seen_q |-> band_index[b] == last_index_q + 1'b1)
    else
      $error(
          "kg_dfe_checker: band %0d index %0d after %0d",
          b,
          $sampled(
              band_index[b]
          ),
          $sampled(
              last_index_q
          )
      );

    a_first_flag :
    assert property (@(posedge clk) disable iff (!rst_n) band_valid[b] |-> band_first[b] == !seen_q)
    else $error("kg_dfe_checker: band %0d first flag %0b wrong", b, $sampled(band_first[b]));

    a_first_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) band_first[b] |-> band_valid[b])
    else $error("kg_dfe_checker: band %0d first without valid", b);

    a_not_blanked :
    assert property (@(posedge clk) disable iff (!rst_n) band_valid[b] |-> !band_blanked[b])
    else $error("kg_dfe_checker: band %0d blanked set", b);

    a_quiet_in_reset :
    assert property (@(posedge clk) !rst_n |=> !band_valid[b])
    else $error("kg_dfe_checker: band %0d valid in reset", b);

    c_first_output :
    cover property (@(posedge clk) disable iff (!rst_n) band_valid[b] && band_first[b]);
  end

  c_restart_with_sample :
  cover property (@(posedge clk) disable iff (!rst_n) restart && raw_valid);

endmodule
