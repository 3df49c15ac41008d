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
  // completes, so the queue order is the handshake order. The turn is
  // worked out a cycle ahead, so that no ready waits on another source. A
  // record stays valid until it is taken, and a source taken in this cycle
  // is left out of the next turn.
  logic [SOURCES-1:0] grant_q;
  logic [SOURCES-1:0] grant_next;
  logic [SOURCES-1:0] last_grant_q;
  logic [SOURCES-1:0] taken;
  logic               queue_ready;
  logic [  WIDTH-1:0] granted_data;

  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] mask;
    logic [  SOURCES-1:0] last;
    logic                 found;

    grant_next = '0;
    mask       = {2 * SOURCES{1'b1}};
    found      = 1'b0;
    last       = (taken != '0) ? taken : last_grant_q;
    for (int index = 0; index < SOURCES; index++) begin
      if (last[index]) begin
        mask = (2 * SOURCES)'({SOURCES{1'b1}}) << (index + 1);
      end
    end
    doubled = {2{source_valid & ~taken}} & mask;
    for (int index = 0; index < 2 * SOURCES; index++) begin
      if (!found && doubled[index]) begin
        grant_next[index%SOURCES] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q      <= '0;
      last_grant_q <= '0;
    end else begin
      grant_q <= grant_next;
      if (taken != '0) begin
        last_grant_q <= taken;
      end
    end
  end

  assign source_ready = queue_ready ? (grant_q & source_valid) : '0;
  assign taken        = source_ready & source_valid;

  always_comb begin
    granted_data = '0;
    for (int index = 0; index < SOURCES; index++) begin
      if (grant_q[index]) begin
        granted_data = source_data[index];
      end
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  // The granted record is written into the free entry whether or not its
  // source still offers it, and only the pointers wait for the handshake.
  // That keeps the record contents off the entries' write enables.
  localparam int ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int FILL_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] storage_q   [DEPTH];
  logic [ENTRY_W-1:0] write_index_q;
  logic [ENTRY_W-1:0] read_index_q;
  logic [FILL_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign queue_ready = rst_n && (count_q != FILL_W'(DEPTH));
  assign push        = taken != '0;
  assign pop         = ring_valid && ring_ready;

  always_ff @(posedge clk) begin
    if ((grant_q != '0) && (count_q != FILL_W'(DEPTH))) begin
      storage_q[write_index_q] <= granted_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else begin
      if (push) begin
        write_index_q <= (write_index_q == ENTRY_W'(DEPTH - 1)) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == ENTRY_W'(DEPTH - 1)) ? '0 : read_index_q + 1'b1;
      end
      count_q <= count_q + FILL_W'(push) - FILL_W'(pop);
    end
  end

  assign ring_valid = rst_n && (count_q != '0);
  assign ring_data  = storage_q[read_index_q];

endmodule
