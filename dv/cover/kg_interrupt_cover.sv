// ============================================================================
// kg_interrupt_cover.sv : cover points of the interrupt sources
// ============================================================================

module kg_interrupt_cover
  import kg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [INT_SOURCES-1:0] status,
    input logic [INT_SOURCES-1:0] clear,
    input logic [INT_SOURCES-1:0] mask,
    input logic [            3:0] outputs
);

  typedef enum logic [1:0] {
    SEEN_ON_OUTPUT = 2'd0,
    SEEN_MASKED    = 2'd1,
    SEEN_CLEARED   = 2'd2
  } interrupt_seen_e;

  // Output of each source, in the bit order of section 9
  function automatic int unsigned group_of(input int unsigned source);
    if (source < 4) return 0;
    if (source == 4) return 1;
    if (source < 9) return 2;
    return 3;
  endfunction

  covergroup cg_interrupt with function sample (logic [3:0] source, interrupt_seen_e seen);
    cp_source: coverpoint source {bins number[] = {[0 : INT_SOURCES - 1]};}
    cp_seen: coverpoint seen {
      bins on_output = {SEEN_ON_OUTPUT}; bins masked = {SEEN_MASKED}; bins cleared = {SEEN_CLEARED};
    }
    cx_source_seen: cross cp_source, cp_seen;
  endgroup

  cg_interrupt interrupts = new();

  // The outputs follow the enabled status by one cycle
  logic [INT_SOURCES-1:0] enabled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else begin
      enabled_q <= status & mask;
      for (int source = 0; source < INT_SOURCES; source++) begin
        if (enabled_q[source] && outputs[group_of(source)]) begin
          interrupts.sample(4'(source), SEEN_ON_OUTPUT);
        end
        if (status[source] && !mask[source]) begin
          interrupts.sample(4'(source), SEEN_MASKED);
        end
        if (status[source] && clear[source]) begin
          interrupts.sample(4'(source), SEEN_CLEARED);
        end
      end
    end
  end

endmodule
