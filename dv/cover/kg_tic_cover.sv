// ============================================================================
// kg_tic_cover.sv : cover points of the TIC requests
// ============================================================================

module kg_tic_cover
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic set_valid,
    input logic set_from_arm,
    input logic periodic,
    input logic refuse,
    input logic full,

    input logic                           records_valid,
    input logic                           records_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] records_data
);

  typedef enum logic [2:0] {
    TIC_ONE_SHOT     = 3'd0,
    TIC_PERIODIC     = 3'd1,
    TIC_NOW          = 3'd2,
    TIC_REFUSED_FULL = 3'd3,
    TIC_NOT_LATCHED  = 3'd4
  } tic_request_e;

  covergroup cg_tic_request with function sample (tic_request_e request);
    cp_request: coverpoint request {
      bins one_shot = {TIC_ONE_SHOT};
      bins periodic = {TIC_PERIODIC};
      bins now = {TIC_NOW};
      bins refused_full = {TIC_REFUSED_FULL};
      bins not_latched = {TIC_NOT_LATCHED};
    }
  endgroup

  cg_tic_request requests = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (set_valid) begin
        requests.sample(!set_from_arm ? TIC_NOW : periodic ? TIC_PERIODIC : TIC_ONE_SHOT);
      end
      if (refuse && full) begin
        requests.sample(TIC_REFUSED_FULL);
      end
      if (records_valid && records_ready && records_data[3:0] == REC_TIC_LATCH && records_data[24]) begin
        requests.sample(TIC_NOT_LATCHED);
      end
    end
  end

endmodule
