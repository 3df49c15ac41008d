// ============================================================================
// kg_sched_status.sv : scheduler counters and status word
// ============================================================================

module kg_sched_status
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                    engine_clear,
    input logic [ NUM_ENGINES-1:0] engine_busy,
    input logic [NUM_CHANNELS-1:0] window_active,
    input logic                    stop_counts,
    input logic [             7:0] stopped_reason,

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

  // The overrun counter follows the stop a cycle late, which keeps the
  // record handshake behind a stop off its adder.
  logic overrun_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_stop_q  <= 1'b0;
      overrun_count_q <= '0;
      overrun_event_q <= 1'b0;
    end else begin
      overrun_stop_q  <= stop_counts && stopped_reason == REASON_OVERRUN;
      overrun_event_q <= overrun_stop_q;
      if (overrun_stop_q) begin
        overrun_count_q <= overrun_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Active channel count
  // ==========================================================================

  // A channel counts from the acceptance of its START, which the window's
  // active flags follow, so the count is the number of flags set. It is
  // summed in two registered steps of eight channels and then the groups.
  localparam int GROUP = 8;
  localparam int GROUPS = (NUM_CHANNELS + GROUP - 1) / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);

  logic [GROUPS*GROUP-1:0]                    active_padded;
  logic [      GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic [             7:0]                    active_sum;

  assign active_padded = (GROUPS * GROUP)'(window_active);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_count_q[group] <= GROUP_COUNT_W'($countones(active_padded[group*GROUP+:GROUP]));
      end
    end
  end

  always_comb begin
    active_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      active_sum = active_sum + 8'(group_count_q[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_count_q <= '0;
    end else begin
      active_count_q <= active_sum;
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
