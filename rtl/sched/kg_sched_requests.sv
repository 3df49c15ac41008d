// ============================================================================
// kg_sched_requests.sv : stage requests toward the command queue
// ============================================================================

module kg_sched_requests
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Deferred reports of dispatch stage F, which come first
    input  logic                 report_valid,
    input  logic                 report_drop,
    output logic                 report_grant,
    input  logic [CHANNEL_W-1:0] report_channel,
    input  logic [  EPOCH_W-1:0] report_epoch,

    // Sequencer requests
    input  logic                           control_valid,
    output logic                           control_grant,
    input  stage_request_e                 control_kind,
    input  logic           [CHANNEL_W-1:0] control_channel,
    input  logic           [  EPOCH_W-1:0] control_epoch,

    // Write-back requests, taken only when neither of the above is valid
    input logic                           wb_push,
    input stage_request_e                 wb_kind,
    input logic           [CHANNEL_W-1:0] wb_channel,
    input logic           [  EPOCH_W-1:0] wb_epoch,

    output logic                 queue_ready,
    output logic                 push,
    output logic [CHANNEL_W-1:0] push_channel,

    // Command queue side
    output logic                           request_valid,
    input  logic                           request_ready,
    output stage_request_e                 request_kind,
    output logic           [CHANNEL_W-1:0] request_channel,
    output logic           [  EPOCH_W-1:0] request_epoch
);

  localparam int REQUEST_W = $bits(stage_request_e) + CHANNEL_W + EPOCH_W;
  localparam int REQUEST_DEPTH = 4;
  localparam int LEVEL_W = $clog2(REQUEST_DEPTH + 1);

  logic [REQUEST_W-1:0] push_data;
  logic [REQUEST_W-1:0] pop_data;
  logic [  LEVEL_W-1:0] count;
  logic                 report_room;

  // A report leaves the last entry to the write-back, whose take waits for
  // a free entry. Reports that fill the queue would hold finished jobs in
  // their engine slots.
  assign report_room = count < LEVEL_W'(REQUEST_DEPTH - 1);
  assign report_grant = report_valid && report_room && !report_drop;
  assign control_grant = control_valid && queue_ready && !report_valid;
  assign push = report_grant || control_grant || wb_push;

  always_comb begin
    if (report_valid) begin
      push_channel = report_channel;
      push_data    = {STAGE_APPLIED, report_channel, report_epoch};
    end else if (control_valid) begin
      push_channel = control_channel;
      push_data    = {control_kind, control_channel, control_epoch};
    end else begin
      push_channel = wb_channel;
      push_data    = {wb_kind, wb_channel, wb_epoch};
    end
  end

  kg_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(REQUEST_DEPTH)
  ) request_fifo_inst (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(push),
      .wr_ready(queue_ready),
      .wr_data (push_data),
      .rd_valid(request_valid),
      .rd_ready(request_ready),
      .rd_data (pop_data),
      .count   (count)
  );

  assign request_kind    = stage_request_e'(pop_data[REQUEST_W-1-:2]);
  assign request_channel = pop_data[EPOCH_W+:CHANNEL_W];
  assign request_epoch   = pop_data[EPOCH_W-1:0];

endmodule
