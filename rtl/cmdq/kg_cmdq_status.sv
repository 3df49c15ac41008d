// ============================================================================
// kg_cmdq_status.sv : command status records
// ============================================================================

module kg_cmdq_status
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter int SLOTS = 2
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

    output logic                       emit_valid,
    output logic [$clog2(SLOTS+1)-1:0] count,

    kg_if_record.source records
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

  // The queue checks the count before it emits, so the write side never
  // sees a full FIFO.
  /* verilator lint_off UNUSEDSIGNAL */
  logic emit_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_fifo #(
      .WIDTH($bits(status_record_t)),
      .DEPTH(SLOTS)
  ) record_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(emit_valid),
      .wr_ready(emit_ready),
      .wr_data (emit_record),
      .rd_valid(records.valid),
      .rd_ready(records.ready),
      .rd_data (fifo_record),
      .count   (count)
  );

  // The storage is not reset, so an empty FIFO reads as zero
  assign out_record = (count != '0) ? fifo_record : '0;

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
