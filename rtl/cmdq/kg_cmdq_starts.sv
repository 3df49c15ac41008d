// ============================================================================
// kg_cmdq_starts.sv : queued and presented STARTs
// ============================================================================

module kg_cmdq_starts #(
    parameter int NUM_CHANNELS = 128,
    parameter int OUTSTANDING  = 4
) (
    input logic clk,
    input logic rst_n,

    // STARTs in push order, each with whether its channel was still active
    input  logic                              push,
    input  logic [  $clog2(NUM_CHANNELS)-1:0] push_channel,
    input  logic                              push_retiring,
    input  logic                              pop,
    output logic [  $clog2(NUM_CHANNELS)-1:0] pending_channel,
    output logic                              pending_retiring,
    output logic [$clog2(NUM_CHANNELS+1)-1:0] pending_count,
    output logic                              push_ready,

    // Presented STARTs awaiting start_done, and their results
    input  logic                             present,
    input  logic [ $clog2(NUM_CHANNELS)-1:0] present_channel,
    input  logic                             done,
    input  logic                             done_ok,
    input  logic                             result_pop,
    output logic [ $clog2(NUM_CHANNELS)-1:0] presented_channel,
    output logic [$clog2(OUTSTANDING+1)-1:0] presented_count,
    output logic                             result_ok,
    output logic [$clog2(OUTSTANDING+1)-1:0] result_count,
    output logic                             result_ready
);

  // The queue decides on the registered counts, because the FIFO flags carry
  // the reset, which reaches the whole block late. The start and result FIFOs
  // cannot fill by construction, so their full flags are left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            pending_valid;
  logic                            presented_valid;
  logic                            presented_ready;
  logic                            result_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read words, zero while their FIFO is empty because the storage is not reset
  logic [  $clog2(NUM_CHANNELS):0] pending_word;
  logic [$clog2(NUM_CHANNELS)-1:0] presented_word;
  logic                            result_word;

  // A channel holds at most one START, so this FIFO never fills
  kg_fifo #(
      .WIDTH($clog2(NUM_CHANNELS) + 1),
      .DEPTH(NUM_CHANNELS)
  ) start_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push),
      .wr_ready(push_ready),
      .wr_data ({push_retiring, push_channel}),
      .rd_valid(pending_valid),
      .rd_ready(pop),
      .rd_data (pending_word),
      .count   (pending_count)
  );

  kg_fifo #(
      .WIDTH($clog2(NUM_CHANNELS)),
      .DEPTH(OUTSTANDING)
  ) presented_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(present),
      .wr_ready(presented_ready),
      .wr_data (present_channel),
      .rd_valid(presented_valid),
      .rd_ready(result_pop),
      .rd_data (presented_word),
      .count   (presented_count)
  );

  kg_fifo #(
      .WIDTH(1),
      .DEPTH(OUTSTANDING)
  ) result_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(done),
      .wr_ready(result_ready),
      .wr_data (done_ok),
      .rd_valid(result_valid),
      .rd_ready(result_pop),
      .rd_data (result_word),
      .count   (result_count)
  );

  assign pending_channel   = (pending_count != '0) ? pending_word[$clog2(NUM_CHANNELS)-1:0] : '0;
  assign pending_retiring  = (pending_count != '0) && pending_word[$clog2(NUM_CHANNELS)];
  assign presented_channel = (presented_count != '0) ? presented_word : '0;
  assign result_ok         = (result_count != '0) && result_word;

endmodule
