// ============================================================================
// kg_dma_skid.sv : two-entry channel register with registered ready
// ============================================================================

module kg_dma_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_q;
  logic             ready_q;
  logic             main_free;
  logic             spare_take;

  assign in_ready   = ready_q;
  assign out_valid  = main_valid_q;
  assign out_data   = main_q;
  assign main_free  = !main_valid_q || out_ready;
  assign spare_take = !main_free && in_valid && ready_q;

  // Ready resets high because the R channel relies on it to drain responses
  // owed from before a reset. Nothing is captured while rst_n is low.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b1;
    end else if (main_free) begin
      main_valid_q  <= spare_valid_q || in_valid;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b1;
    end else if (spare_take) begin
      spare_valid_q <= 1'b1;
      ready_q       <= 1'b0;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (main_free) begin
      main_q <= spare_valid_q ? spare_q : in_data;
    end
    if (spare_take) begin
      spare_q <= in_data;
    end
  end

endmodule
