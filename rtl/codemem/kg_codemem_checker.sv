// ============================================================================
// kg_codemem_checker.sv : assertions on the code memory ports
// ============================================================================

module kg_codemem_checker
  import kg_pkg::*;
#(
    parameter int NUM_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLIENTS:0] request_valid,
    input logic [NUM_CLIENTS:0] request_ready,
    input logic [NUM_CLIENTS:0] request_write,
    input logic [NUM_CLIENTS:0] response_valid
);

  localparam int PORTS = NUM_CLIENTS + 1;
  localparam int PORT_LOAD = NUM_CLIENTS;
  localparam int LATENCY = 3;

  logic [PORTS-1:0] taken;
  logic [PORTS-1:0] read_taken;

  assign taken      = request_valid & request_ready;
  assign read_taken = taken & ~request_write;

  // ==========================================================================
  // Grants
  // ==========================================================================

  // One access a cycle, and a load always goes first
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_ready));

  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid[PORT_LOAD] |-> request_ready[PORT_LOAD]);

  assert property (@(posedge clk) disable iff (!rst_n)
      (request_ready[NUM_CLIENTS-1:0] & request_write[NUM_CLIENTS-1:0]
       & request_valid[NUM_CLIENTS-1:0]) == '0);

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Every read is answered exactly LATENCY cycles later on its own port, so
  // the responses of a port come in request order and none is lost.
  logic [LATENCY-1:0][PORTS-1:0] read_pipe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[LATENCY-2:0], read_taken};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) response_valid == read_pipe_q[LATENCY-1]);

  // No request is taken in reset
  assert property (@(posedge clk) !rst_n |-> (request_ready == '0));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_read_behind_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken[PORT_LOAD] && (request_valid[NUM_CLIENTS-1:0] & ~request_write[NUM_CLIENTS-1:0]) != '0);

endmodule
