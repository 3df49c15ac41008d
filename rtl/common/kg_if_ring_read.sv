// ============================================================================
// kg_if_ring_read.sv : block read port of one ring copy
// ============================================================================

interface kg_if_ring_read;
  import kg_pkg::*;

  // Request one word
  logic                         req_valid;
  logic                         req_ready;
  logic [BAND_W-1:0]            req_band;
  logic [RING_WORD_ADDR_W-1:0]  req_word;

  // Word returns in request order, no backpressure
  logic                         rsp_valid;
  logic [WORD_W-1:0]            rsp_data;

  modport reader(
      output req_valid,
      input req_ready,
      output req_band,
      output req_word,
      input rsp_valid,
      input rsp_data
  );
  modport ring(
      input req_valid,
      output req_ready,
      input req_band,
      input req_word,
      output rsp_valid,
      output rsp_data
  );
endinterface
