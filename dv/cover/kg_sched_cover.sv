// ============================================================================
// kg_sched_cover.sv : cover points of the scheduler
// ============================================================================

module kg_sched_cover
  import kg_pkg::*;
#(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENGINES-1:0] dispatch_valid,
    input logic [NUM_ENGINES-1:0] dispatch_ready,

    input logic window_edge,

    input logic                           ring_valid,
    input logic                           ring_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] ring_data
);

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic [NUM_ENGINES-1:0] taken;
  logic [NUM_ENGINES-1:0] taken_q;

  assign taken = dispatch_valid & dispatch_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken;
    end
  end

  c_consecutive_picks :
  cover property (@(posedge clk) disable iff (!rst_n) taken_q != '0 && taken != '0 && !($onehot(
      taken_q
  ) && taken == taken_q));

  c_window_edge :
  cover property (@(posedge clk) disable iff (!rst_n) window_edge);

  // ==========================================================================
  // Stop records
  // ==========================================================================

  covergroup cg_stop_reason with function sample (logic [2:0] reason);
    cp_reason: coverpoint reason {
      bins command = {STOP_COMMAND};
      bins overrun = {STOP_OVERRUN};
      bins timebase = {STOP_TIMEBASE};
      bins configuration = {STOP_CONFIG};
    }
  endgroup

  cg_stop_reason stops = new();

  always_ff @(posedge clk) begin
    if (rst_n && ring_valid && ring_ready && ring_data[3:0] == REC_CHANNEL_STOP) begin
      stops.sample(ring_data[18:16]);
    end
  end

endmodule
