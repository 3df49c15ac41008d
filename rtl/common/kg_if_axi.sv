// ============================================================================
// kg_if_axi.sv : AXI4, 128-bit data, 40-bit address
// ============================================================================

interface kg_if_axi #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 128
);
  logic                awvalid;
  logic                awready;
  logic [ID_W-1:0]     awid;
  logic [ADDR_W-1:0]   awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                wvalid;
  logic                wready;
  logic [DATA_W-1:0]   wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic [ID_W-1:0]     bid;
  logic [1:0]          bresp;
  logic                arvalid;
  logic                arready;
  logic [ID_W-1:0]     arid;
  logic [ADDR_W-1:0]   araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                rvalid;
  logic                rready;
  logic [ID_W-1:0]     rid;
  logic [DATA_W-1:0]   rdata;
  logic [1:0]          rresp;
  logic                rlast;

  modport manager(
      output awvalid, input awready, output awid, output awaddr, output awlen, output awsize,
      output awburst, output awlock, output awcache, output awprot, output awqos,
      output wvalid, input wready, output wdata, output wstrb, output wlast,
      input bvalid, output bready, input bid, input bresp,
      output arvalid, input arready, output arid, output araddr, output arlen, output arsize,
      output arburst, output arlock, output arcache, output arprot, output arqos,
      input rvalid, output rready, input rid, input rdata, input rresp, input rlast
  );
  modport subordinate(
      input awvalid, output awready, input awid, input awaddr, input awlen, input awsize,
      input awburst, input awlock, input awcache, input awprot, input awqos,
      input wvalid, output wready, input wdata, input wstrb, input wlast,
      output bvalid, input bready, output bid, output bresp,
      input arvalid, output arready, input arid, input araddr, input arlen, input arsize,
      input arburst, input arlock, input arcache, input arprot, input arqos,
      output rvalid, input rready, output rid, output rdata, output rresp, output rlast
  );
endinterface
