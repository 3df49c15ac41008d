// ============================================================================
// kg_sched_status.sv : scheduler counters and status word
// ============================================================================

module kg_sched_status
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                   engine_clear,
    input logic [NUM_ENGINES-1:0] engine_busy,
    input logic                   started,
    input logic                   stop_counts,
    input logic [            7:0] stopped_reason,

    output sched_status_t status,
    output logic          overrun_event
);

  logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] busy_count;
  logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] total_count;
  logic [           31:0]                  overrun_count_q;
  logic [            7:0]                  active_count_q;
  logic                                    overrun_event_q;

  kg_sched_occupancy #(
      .NUM_ENGINES(NUM_ENGINES)
  ) occupancy_inst (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (engine_clear),
      .engine_busy(engine_busy),
      .busy_count (busy_count),
      .total_count(total_count)
  );

  // The counters follow the channel events a cycle late, which keeps the
  // record handshake behind a stop off their adders.
  logic started_q;
  logic stop_q;
  logic overrun_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q      <= 1'b0;
      stop_q         <= 1'b0;
      overrun_stop_q <= 1'b0;
    end else begin
      started_q      <= started;
      stop_q         <= stop_counts;
      overrun_stop_q <= stop_counts && stopped_reason == REASON_OVERRUN;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_q <= '0;
      active_count_q  <= '0;
      overrun_event_q <= 1'b0;
    end else begin
      overrun_event_q <= overrun_stop_q;
      if (overrun_stop_q) begin
        overrun_count_q <= overrun_count_q + 1'b1;
      end
      if (started_q && !stop_q) begin
        active_count_q <= active_count_q + 1'b1;
      end else if (stop_q && !started_q) begin
        active_count_q <= active_count_q - 1'b1;
      end
    end
  end

  always_comb begin
    status                 = '0;
    status.busy            = busy_count;
    status.total           = total_count;
    status.overrun_count   = overrun_count_q;
    status.active_channels = active_count_q;
  end

  assign overrun_event = overrun_event_q;

endmodule
