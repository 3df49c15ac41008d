// ============================================================================
// kg_sched_dump_queue_order_checker.sv : dump queue order and fairness
// ============================================================================

module kg_sched_dump_queue_order_checker #(
    parameter int SOURCES = 4,
    parameter int DEPTH   = 2,
    parameter int WIDTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [SOURCES-1:0]            source_valid,
    input logic [SOURCES-1:0]            source_ready,
    input logic [SOURCES-1:0][WIDTH-1:0] source_data,

    input logic             ring_valid,
    input logic             ring_ready,
    input logic [WIDTH-1:0] ring_data
);

  localparam int INDEX_W = $clog2(DEPTH + 1);
  localparam int ORDINAL_W = INDEX_W + 1;
  localparam int WAIT_W = $clog2(SOURCES + 1);

  // ==========================================================================
  // Expected records
  // ==========================================================================

  // Records are numbered in the order of their source handshakes. The queue
  // holds at most DEPTH, so the low ordinal bits index them without overlap.
  logic [  SOURCES-1:0] taken;
  logic                 take;
  logic [    WIDTH-1:0] taken_data;
  logic                 give;
  logic [ORDINAL_W-1:0] in_q;
  logic [ORDINAL_W-1:0] out_q;
  logic [ORDINAL_W-1:0] held;
  logic [    WIDTH-1:0] expected_q   [2**INDEX_W];
  logic [    WIDTH-1:0] expected_out;

  assign taken = source_valid & source_ready;
  assign take  = taken != '0;
  assign give  = ring_valid && ring_ready;
  assign held  = in_q - out_q;

  always_comb begin
    taken_data = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (taken[source]) begin
        taken_data = source_data[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q  <= '0;
      out_q <= '0;
    end else begin
      in_q  <= in_q + ORDINAL_W'(take);
      out_q <= out_q + ORDINAL_W'(give);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && take) begin
      expected_q[in_q[INDEX_W-1:0]] <= taken_data;
    end
  end

  assign expected_out = expected_q[out_q[INDEX_W-1:0]];

  // ==========================================================================
  // Waiting sources
  // ==========================================================================

  // Grants to other sources while a source waits with its valid up
  logic [SOURCES-1:0][WAIT_W-1:0] waited_q;

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (!rst_n || !source_valid[source] || taken[source]) begin
        waited_q[source] <= '0;
      end else if (take && waited_q[source] != '1) begin
        waited_q[source] <= waited_q[source] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_one_take :
  assert property (@(posedge clk) !rst_n || (taken & (taken - 1'b1)) == '0);

  a_ready_only_valid :
  assert property (@(posedge clk) !rst_n || (source_ready & ~source_valid) == '0);

  a_held_bound :
  assert property (@(posedge clk) !rst_n || int'(held) <= DEPTH);

  a_offered_when_held :
  assert property (@(posedge clk) !rst_n || ring_valid == (held != '0));

  a_order :
  assert property (@(posedge clk) !(rst_n && give) || ring_data == expected_out);

  for (genvar source = 0; source < SOURCES; source++) begin : gen_source
    a_wait_bound :
    assert property (@(posedge clk) !rst_n || int'(waited_q[source]) < SOURCES);
  end

endmodule
