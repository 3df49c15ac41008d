// ============================================================================
// kg_sched_dump_queue_formal.sv : proof harness for kg_sched_dump_queue
// ============================================================================

module kg_sched_dump_queue_formal #(
    parameter int SOURCES = 3,
    parameter int DEPTH   = 2,
    parameter int WIDTH   = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [SOURCES-1:0]            source_valid,
    input logic [SOURCES-1:0][WIDTH-1:0] source_data,
    input logic                          ring_ready
);

  // ==========================================================================
  // Start in reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Queue and its properties
  // ==========================================================================

  // Sources and the ring are free: a source may drop its valid or change its
  // data before it is taken.
  logic [SOURCES-1:0] source_ready;
  logic               ring_valid;
  logic [  WIDTH-1:0] ring_data;

  kg_sched_dump_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_data (source_data),
      .ring_valid  (ring_valid),
      .ring_ready  (ring_ready),
      .ring_data   (ring_data)
  );

  kg_sched_dump_queue_order_checker #(
      .SOURCES(SOURCES),
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH)
  ) checker_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_data (source_data),
      .ring_valid  (ring_valid),
      .ring_ready  (ring_ready),
      .ring_data   (ring_data)
  );

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (checker_inst.held == 2'(DEPTH) && ring_ready && source_valid == '1);
      cover (int'(checker_inst.waited_q[0]) == SOURCES - 1);
    end
  end

endmodule
