// ============================================================================
// kg_if_window.sv : indirect register window into a unit
// ============================================================================

interface kg_if_window #(
    parameter int SELECT_W = 7,
    parameter int WORD_W   = 6
);
  logic                req_valid;
  logic                req_ready;
  logic                req_write;
  logic [SELECT_W-1:0] req_select;
  logic [WORD_W-1:0]   req_word;
  logic [31:0]         req_wdata;
  logic                rsp_valid;   // one per accepted request, in order
  logic [31:0]         rsp_rdata;
  logic                rsp_error;   // SLVERR

  modport registers(
      output req_valid, input req_ready, output req_write, output req_select, output req_word,
      output req_wdata, input rsp_valid, input rsp_rdata, input rsp_error
  );
  modport unit(
      input req_valid, output req_ready, input req_write, input req_select, input req_word,
      input req_wdata, output rsp_valid, output rsp_rdata, output rsp_error
  );
endinterface
