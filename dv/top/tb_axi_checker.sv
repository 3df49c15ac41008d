// ============================================================================
// tb_axi_checker.sv : AXI4 manager port protocol assertions
// ============================================================================

module tb_axi_checker
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic [           3:0] awqos,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [          15:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arlock,
    input logic [           3:0] arcache,
    input logic [           2:0] arprot,
    input logic [           3:0] arqos,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast
);

  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_VALUE = 4'b0011;

  // ==========================================================================
  // Outstanding counts
  // ==========================================================================

  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  logic        reset_seen = 1'b0;

  // Responses owed at a reset can still arrive during it, so the counts
  // restart when the reset ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + int'(arvalid && arready)
          - int'(rvalid && rready && rlast && reads_outstanding != 0);
      writes_outstanding <= writes_outstanding + int'(awvalid && awready)
          - int'(bvalid && bready && writes_outstanding != 0);
    end
    reset_seen <= !rst_n;
  end

  function automatic bit inside_page(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len);
    logic [AXI_ADDR_W-1:0] first = {addr[AXI_ADDR_W-1:4], 4'h0};
    logic [AXI_ADDR_W-1:0] last = first + AXI_ADDR_W'((int'(len) + 1) * AXI_BEAT_BYTES - 1);

    return first[AXI_ADDR_W-1:12] == last[AXI_ADDR_W-1:12];
  endfunction

  // ==========================================================================
  // Handshake stability
  // ==========================================================================

  logic [AXI_ID_W+AXI_ADDR_W+12:0] aw_payload;
  logic [AXI_DATA_W+16:0] w_payload;
  logic [AXI_ID_W+AXI_ADDR_W+12:0] ar_payload;

  assign aw_payload = {awid, awaddr, awlen, awsize, awburst};
  assign w_payload  = {wdata, wstrb, wlast};
  assign ar_payload = {arid, araddr, arlen, arsize, arburst};

  logic                            aw_waiting;
  logic                            w_waiting;
  logic                            ar_waiting;
  logic [AXI_ID_W+AXI_ADDR_W+12:0] aw_held;
  logic [         AXI_DATA_W+16:0] w_held;
  logic [AXI_ID_W+AXI_ADDR_W+12:0] ar_held;

  // A reset abandons a transfer that waits, so none is carried across it
  always_ff @(posedge clk) begin
    aw_waiting <= rst_n && awvalid && !awready;
    w_waiting  <= rst_n && wvalid && !wready;
    ar_waiting <= rst_n && arvalid && !arready;
    aw_held    <= aw_payload;
    w_held     <= w_payload;
    ar_held    <= ar_payload;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    aw_waiting |-> awvalid && aw_payload == aw_held)
  else $error("axi: write address changed or dropped before awready");

  assert property (@(posedge clk) disable iff (!rst_n) w_waiting |-> wvalid && w_payload == w_held)
  else $error("axi: write data changed or dropped before wready");

  assert property (@(posedge clk) disable iff (!rst_n)
    ar_waiting |-> arvalid && ar_payload == ar_held)
  else $error("axi: read address changed or dropped before arready");

  // ==========================================================================
  // Fixed fields
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awsize == SIZE_16_BYTES && awburst == BURST_INCR && !awlock &&
        awcache == CACHE_VALUE && awprot == 3'b000 && awqos == 4'b0000)
  else $error("axi: write address attributes are not the specified constants");

  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == SIZE_16_BYTES && arburst == BURST_INCR && !arlock &&
        arcache == CACHE_VALUE && arprot == 3'b000 && arqos == 4'b0000)
  else $error("axi: read address attributes are not the specified constants");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF)
  else $error("axi: write strobes are not all ones");

  // ==========================================================================
  // Bursts and limits
  // ==========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> inside_page(awaddr, awlen))
  else $error("axi: write burst at 0x%010h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> inside_page(araddr, arlen))
  else $error("axi: read burst at 0x%010h of %0d beats crosses 4 KB", araddr, arlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && arready |-> reads_outstanding < AXI_READS_MAX)
  else $error("axi: a ninth read was accepted while %0d were outstanding", reads_outstanding);

  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && awready |-> writes_outstanding < AXI_WRITES_MAX)
  else $error("axi: a ninth write was accepted while %0d were outstanding", writes_outstanding);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // From the second edge of a reset, when the manager flops have been reset
  assert property (@(posedge clk) !rst_n && reset_seen |->
    !awvalid && !wvalid && !arvalid && bready && rready)
  else $error("axi: manager drives a request or holds a response back during reset");

endmodule
