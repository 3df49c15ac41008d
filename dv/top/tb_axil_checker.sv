// ============================================================================
// tb_axil_checker.sv : AXI4-Lite subordinate port protocol assertions
// ============================================================================

module tb_axil_checker
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp
);

  logic reset_seen;

  always_ff @(posedge clk) reset_seen <= !rst_n;

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic [AXIL_DATA_W+1:0] r_payload;

  assign r_payload = {rdata, rresp};

  logic                   b_waiting;
  logic                   r_waiting;
  logic [            1:0] b_held;
  logic [AXIL_DATA_W+1:0] r_held;

  always_ff @(posedge clk) begin
    b_waiting <= bvalid && !bready;
    r_waiting <= rvalid && !rready;
    b_held    <= bresp;
    r_held    <= r_payload;
  end

  assert property (@(posedge clk) disable iff (!rst_n) b_waiting |-> bvalid && bresp == b_held)
  else $error("axil: write response changed or dropped before bready");

  assert property (@(posedge clk) disable iff (!rst_n) r_waiting |-> rvalid && r_payload == r_held)
  else $error("axil: read data changed or dropped before rready");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp != RESP_EXOKAY)
  else $error("axil: EXOKAY write response");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp != RESP_EXOKAY)
  else $error("axil: EXOKAY read response");

  // ==========================================================================
  // Reset
  // ==========================================================================

  assert property (@(posedge clk) !rst_n && reset_seen |->
    !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("axil: subordinate accepts or responds during reset");

  // ==========================================================================
  // Requests and responses
  // ==========================================================================

  int unsigned writes_pending;
  int unsigned reads_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_pending <= 0;
      reads_pending  <= 0;
    end else begin
      writes_pending <= writes_pending + int'(awvalid && awready) - int'(bvalid && bready);
      reads_pending  <= reads_pending + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  // Responses follow requests
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> writes_pending != 0 || (awvalid && awready))
  else $error("axil: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> reads_pending != 0 || (arvalid && arready))
  else $error("axil: read response without a read");

endmodule
