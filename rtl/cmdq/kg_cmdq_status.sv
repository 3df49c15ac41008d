// ============================================================================
// kg_cmdq_status.sv : command status records and stage answers
// ============================================================================

module kg_cmdq_status
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter  int NUM_CHANNELS   = 128,
    parameter  int SLOTS          = 256,
    localparam int RECORD_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Sources of a record
    input state_e                          state_q,
    input logic                            push_record_q,
    input entry_word_t                     command_q,
    input command_status_e                 push_status_q,
    input logic                            bad_channel_q,
    input entry_word_t                     entry_rdata,
    input command_status_e                 pop_status_q,
    input logic            [CHANNEL_W-1:0] channel_q,
    input logic            [   BAND_W-1:0] band_q,
    input logic                            entry_before_q,

    output logic                      emit_valid,
    output logic [RECORD_COUNT_W-1:0] count,

    kg_if_record.source records,

    // Stage answer, given once the records before it have been taken
    input  logic                            answer_load,
    input  logic [$clog2(NUM_CHANNELS)-1:0] answer_channel,
    input  logic                            stage_ready,
    output logic                            answer_pending_q,
    output logic                            stage_valid_q,
    output logic [$clog2(NUM_CHANNELS)-1:0] stage_channel_q
);

  status_record_t emit_record;
  status_record_t fifo_record;
  status_record_t out_record;

  // Record source
  always_comb begin
    emit_valid               = 1'b0;
    emit_record.payload_high = entry_rdata.payload_high;
    emit_record.payload_low  = entry_rdata.payload_low;
    emit_record.epoch        = entry_rdata.epoch;
    emit_record.tag          = entry_rdata.tag;
    emit_record.opcode       = entry_rdata.opcode;
    emit_record.status       = pop_status_q;
    emit_record.channel      = channel_q;
    emit_record.band         = (band_q == 2'd3) ? '0 : band_q;
    unique case (state_q)
      ST_PUSH_APPLY: begin
        emit_valid               = push_record_q;
        emit_record.payload_high = command_q.payload_high;
        emit_record.payload_low  = command_q.payload_low;
        emit_record.epoch        = command_q.epoch;
        emit_record.tag          = command_q.tag;
        emit_record.opcode       = command_q.opcode;
        emit_record.status       = push_status_q;
        if (bad_channel_q) begin
          emit_record.channel = '0;
          emit_record.band    = '0;
        end
      end
      ST_POP_EMIT: emit_valid = 1'b1;
      ST_WALK_EVAL: begin
        emit_valid         = entry_before_q;
        emit_record.status = STATUS_LATE;
      end
      default:     ;
    endcase
  end

  // Every waiting record counts in the queue level, which the full test
  // holds at SLOTS, so the FIFO always has room for an emitted record.
  kg_cmdq_record_fifo #(
      .WIDTH($bits(status_record_t)),
      .DEPTH(SLOTS)
  ) record_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(emit_valid),
      .wr_data (emit_record),
      .rd_valid(records.valid),
      .rd_ready(records.ready),
      .rd_data (fifo_record),
      .count   (count)
  );

  // The storage is not reset, so an empty FIFO reads as zero
  assign out_record = records.valid ? fifo_record : '0;

  // ==========================================================================
  // Stage answer
  // ==========================================================================

  // The answer waits for the records emitted before it, so a command's
  // APPLIED or STOPPED record leaves ahead of anything the scheduler does
  // after the answer. Records emitted after it do not hold it.
  logic                      taken;
  logic [RECORD_COUNT_W-1:0] ahead_q;
  logic [RECORD_COUNT_W-1:0] ahead_at_load;

  assign taken         = records.valid && records.ready;
  assign ahead_at_load = count - RECORD_COUNT_W'(taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_pending_q <= 1'b0;
      stage_valid_q    <= 1'b0;
      stage_channel_q  <= '0;
      ahead_q          <= '0;
    end else if (answer_load) begin
      answer_pending_q <= 1'b1;
      stage_valid_q    <= ahead_at_load == '0;
      stage_channel_q  <= answer_channel;
      ahead_q          <= ahead_at_load;
    end else if (stage_valid_q) begin
      if (stage_ready) begin
        answer_pending_q <= 1'b0;
        stage_valid_q    <= 1'b0;
      end
    end else if (answer_pending_q && taken) begin
      ahead_q       <= ahead_q - 1'b1;
      stage_valid_q <= ahead_q == RECORD_COUNT_W'(1);
    end
  end

  command_record_t status_record;

  always_comb begin
    status_record                = '0;
    status_record.header.kind    = REC_COMMAND;
    status_record.header.band    = out_record.band;
    status_record.header.channel = out_record.channel;
    status_record.status         = 8'(out_record.status);
    status_record.opcode         = command_e'(out_record.opcode);
    status_record.tag            = out_record.tag;
    status_record.epoch          = out_record.epoch;
    status_record.payload_low    = out_record.payload_low;
    status_record.payload_high   = out_record.payload_high;
  end

  assign records.data = status_record;

  // The argument is not reported
  logic unused_fields;
  assign unused_fields = ^{command_q.argument, entry_rdata.argument};

endmodule
