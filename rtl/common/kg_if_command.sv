// ============================================================================
// kg_if_command.sv : command push from the registers
// ============================================================================

interface kg_if_command;
  import kg_pkg::*;

  logic     req_valid;
  logic     req_ready;
  command_t req_command;
  logic     rsp_valid;    // one per accepted request, in order
  logic     rsp_refused;  // queue full, nothing queued

  modport registers(output req_valid, input req_ready, output req_command, input rsp_valid, input rsp_refused);
  modport queue(input req_valid, output req_ready, input req_command, output rsp_valid, output rsp_refused);
endinterface
