// ============================================================================
// kg_regs_irq.sv : interrupt status, mask and outputs
// ============================================================================

module kg_regs_irq
  import kg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [INT_SOURCES-1:0] source,
    input  logic [INT_SOURCES-1:0] clear,
    input  logic [INT_SOURCES-1:0] mask,
    output logic [INT_SOURCES-1:0] status,
    output logic                   irq_ring,
    output logic                   irq_acq,
    output logic                   irq_time,
    output logic                   irq_error
);

  // ==========================================================================
  // Source groups
  // ==========================================================================

  localparam logic [INT_SOURCES-1:0] GROUP_RING = 15'h000F;
  localparam logic [INT_SOURCES-1:0] GROUP_ACQ = 15'h0010;
  localparam logic [INT_SOURCES-1:0] GROUP_TIME = 15'h01E0;
  localparam logic [INT_SOURCES-1:0] GROUP_ERROR = 15'h7E00;

  logic [INT_SOURCES-1:0] status_q;
  logic [INT_SOURCES-1:0] enabled;
  logic                   irq_ring_q;
  logic                   irq_acq_q;
  logic                   irq_time_q;
  logic                   irq_error_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  // An event in the cycle of its clear is kept
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~clear) | source;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign enabled = status_q & mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_ring_q  <= 1'b0;
      irq_acq_q   <= 1'b0;
      irq_time_q  <= 1'b0;
      irq_error_q <= 1'b0;
    end else begin
      irq_ring_q  <= |(enabled & GROUP_RING);
      irq_acq_q   <= |(enabled & GROUP_ACQ);
      irq_time_q  <= |(enabled & GROUP_TIME);
      irq_error_q <= |(enabled & GROUP_ERROR);
    end
  end

  // The outputs are low from the first cycle of a reset, not only after its
  // first edge
  assign status    = status_q;
  assign irq_ring  = rst_n && irq_ring_q;
  assign irq_acq   = rst_n && irq_acq_q;
  assign irq_time  = rst_n && irq_time_q;
  assign irq_error = rst_n && irq_error_q;

endmodule
