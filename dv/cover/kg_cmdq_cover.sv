// ============================================================================
// kg_cmdq_cover.sv : cover points of the command queue
// ============================================================================

module kg_cmdq_cover
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           records_valid,
    input logic                           records_ready,
    input logic [RECORD_BEATS*BEAT_W-1:0] records_data
);

  // Status against opcode, as {status, opcode}. START is applied on entry,
  // so it is never late, stopped or out of order, and only a START can find
  // its channel busy.
  covergroup cg_status with function sample (logic [7:0] outcome);
    cp_outcome: coverpoint outcome {
      bins applied[] = {[8'h01 : 8'h08]};
      bins bad_channel[] = {[8'h11 : 8'h18]};
      bins bad_field[] = {[8'h21 : 8'h28]};
      bins out_of_order[] = {[8'h32 : 8'h38]};
      bins late[] = {[8'h42 : 8'h48]};
      bins stopped[] = {[8'h52 : 8'h58]};
      bins not_idle = {8'h61};
    }
  endgroup

  cg_status statuses = new();

  always_ff @(posedge clk) begin
    if (rst_n && records_valid && records_ready && records_data[3:0] == REC_COMMAND) begin
      statuses.sample({records_data[19:16], records_data[27:24]});
    end
  end

endmodule
