// ============================================================================
// kg_if_codemem.sv : code-memory word port
// ============================================================================

interface kg_if_codemem;
  import kg_pkg::*;

  logic                         req_valid;
  logic                         req_ready;
  logic                         req_write;  // loads only
  logic [CODEMEM_ADDR_W-1:0]    req_addr;
  logic [CODEMEM_W-1:0]         req_wdata;
  logic                         rsp_valid;  // reads only, in order
  logic [CODEMEM_W-1:0]         rsp_rdata;

  modport client(
      output req_valid, input req_ready, output req_write, output req_addr, output req_wdata,
      input rsp_valid, input rsp_rdata
  );
  modport memory(
      input req_valid, output req_ready, input req_write, input req_addr, input req_wdata,
      output rsp_valid, output rsp_rdata
  );
endinterface
