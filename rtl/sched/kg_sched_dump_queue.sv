// ============================================================================
// kg_sched_dump_queue.sv : ordered merge of records toward the dump ring
// ============================================================================

module kg_sched_dump_queue
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int SOURCES = 4,
    parameter int DEPTH   = 2,
    parameter int WIDTH   = RECORD_W
) (
    input logic clk,
    input logic rst_n,

    input  logic [SOURCES-1:0]               source_valid,
    output logic [SOURCES-1:0]               source_ready,
    input  logic [SOURCES-1:0][WIDTH-1:0] source_data,

    output logic                ring_valid,
    input  logic                ring_ready,
    output logic [WIDTH-1:0] ring_data
);

  // ==========================================================================
  // Round robin
  // ==========================================================================

  // A record has entered the queue in the cycle its source handshake
  // completes, so the queue order is the handshake order.
  logic [ SOURCES-1:0] grant;
  logic [ SOURCES-1:0] last_grant_q;
  logic                queue_ready;
  logic [   WIDTH-1:0] granted_data;

  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] mask;
    logic                 found;

    grant = '0;
    mask  = {2 * SOURCES{1'b1}};
    found = 1'b0;
    for (int index = 0; index < SOURCES; index++) begin
      if (last_grant_q[index]) begin
        mask = (2 * SOURCES)'({SOURCES{1'b1}}) << (index + 1);
      end
    end
    doubled = {source_valid, source_valid} & mask;
    for (int index = 0; index < 2 * SOURCES; index++) begin
      if (!found && doubled[index]) begin
        grant[index%SOURCES] = 1'b1;
        found = 1'b1;
      end
    end
    if (!queue_ready) begin
      grant = '0;
    end
  end

  always_comb begin
    granted_data = '0;
    for (int index = 0; index < SOURCES; index++) begin
      if (grant[index]) begin
        granted_data = source_data[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant_q <= '0;
    end else if (grant != '0) begin
      last_grant_q <= grant;
    end
  end

  assign source_ready = grant;

  // ==========================================================================
  // Queue
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) queue_inst (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(grant != '0),
      .wr_ready(queue_ready),
      .wr_data (granted_data),
      .rd_valid(ring_valid),
      .rd_ready(ring_ready),
      .rd_data (ring_data),
      .count   (queue_count)
  );

endmodule
