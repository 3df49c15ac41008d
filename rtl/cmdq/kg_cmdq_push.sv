// ============================================================================
// kg_cmdq_push.sv : entry checks of a pushed command
// ============================================================================

module kg_cmdq_push
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Steps of the queue sequencer
    input logic accept,
    input logic lookup,
    input logic compare,
    input logic decide,
    input logic apply,

    input command_t                     request,
    input logic            [ ENTRY_W:0] level,
    input logic            [BAND_W-1:0] band,
    input channel_record_t              channel_record,
    input logic                         channel_busy,
    input logic                         channel_known,

    output entry_word_t            command_q,
    output logic                   bad_channel_q,
    output logic                   push_is_start_q,
    output logic                   push_record_q,
    output logic                   push_queue_q,
    output logic                   push_accept_q,
    output command_status_e        push_status_q,
    output logic                   rsp_valid_q,
    output logic                   rsp_refused_q,
    output logic            [31:0] refused
);

  localparam int COUNT_HALF_W = 16;
  localparam logic [ENTRY_W:0] FULL_LEVEL = (ENTRY_W + 1)'(CMD_QUEUE_DEPTH);
  localparam logic [CHANNEL_W:0] CHANNEL_LIMIT = (CHANNEL_W + 1)'(NUM_CHANNELS);

  logic                               full_q;
  logic            [   CHANNEL_W-1:0] command_channel_q;
  logic                               bad_field_q;
  logic                               below_last_q;
  logic                               not_after_staged_q;
  logic            [COUNT_HALF_W-1:0] refused_low_q;
  logic            [COUNT_HALF_W-1:0] refused_high_q;

  logic                               outcome_record;
  logic                               outcome_queue;
  logic                               outcome_accept;
  command_status_e                    outcome_status;

  // ==========================================================================
  // Check pipeline
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q          <= '0;
      command_channel_q  <= '0;
      full_q             <= 1'b0;
      bad_channel_q      <= 1'b0;
      push_is_start_q    <= 1'b0;
      bad_field_q        <= 1'b0;
      below_last_q       <= 1'b0;
      not_after_staged_q <= 1'b0;
      push_record_q      <= 1'b0;
      push_queue_q       <= 1'b0;
      push_accept_q      <= 1'b0;
      push_status_q      <= STATUS_APPLIED;
    end else begin
      // The full test takes the level in the cycle the push is accepted,
      // because status records can leave the queue at any time after it.
      if (accept) begin
        full_q <= level == FULL_LEVEL;
        command_q <= '{
            payload_high: request.payload_high,
            payload_low: request.payload_low,
            epoch: request.epoch,
            tag: request.tag,
            argument: request.argument,
            opcode: request.opcode
        };
        command_channel_q <= request.channel;
      end

      if (lookup) begin
        bad_channel_q <= {1'b0, command_channel_q} >= CHANNEL_LIMIT;
        push_is_start_q <= command_q.opcode == CMD_START;
        bad_field_q <= field_error(
            command_q.opcode,
            command_q.argument,
            command_q.payload_high,
            command_q.payload_low,
            band
        );
      end

      if (compare) begin
        below_last_q       <= epoch_before(command_q.epoch, channel_record.last_epoch);
        not_after_staged_q <= !epoch_before(channel_record.staged_epoch, command_q.epoch);
      end

      if (decide) begin
        push_record_q <= outcome_record;
        push_queue_q  <= outcome_queue;
        push_accept_q <= outcome_accept;
        push_status_q <= outcome_status;
      end
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  // Checked in the order of the entry-check table, after the full test
  always_comb begin
    outcome_record = 1'b0;
    outcome_queue  = 1'b0;
    outcome_accept = 1'b0;
    outcome_status = STATUS_APPLIED;
    if (full_q) begin
      outcome_status = STATUS_QUEUE_FULL;
    end else if (bad_channel_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_BAD_CHANNEL;
    end else if (bad_field_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_BAD_FIELD;
    end else if (push_is_start_q) begin
      if (channel_busy) begin
        outcome_record = 1'b1;
        outcome_status = STATUS_NOT_IDLE;
      end else begin
        outcome_queue  = 1'b1;
        outcome_accept = 1'b1;
      end
    end else if (!channel_busy || below_last_q) begin
      outcome_record = 1'b1;
      outcome_status = STATUS_OUT_OF_ORDER;
    end else if (channel_known && not_after_staged_q) begin
      outcome_record = 1'b1;
      outcome_accept = 1'b1;
      outcome_status = STATUS_LATE;
    end else begin
      outcome_queue  = 1'b1;
      outcome_accept = 1'b1;
    end
  end

  // ==========================================================================
  // Response and refused count
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q    <= 1'b0;
      rsp_refused_q  <= 1'b0;
      refused_low_q  <= '0;
      refused_high_q <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (apply) begin
        rsp_valid_q   <= 1'b1;
        rsp_refused_q <= full_q;
        if (full_q) begin
          refused_low_q <= refused_low_q + 1'b1;
          if (&refused_low_q) begin
            refused_high_q <= refused_high_q + 1'b1;
          end
        end
      end
    end
  end

  assign refused = {refused_high_q, refused_low_q};

  // Fields that other steps of the queue read
  logic unused_fields;
  assign unused_fields = ^{request, channel_record};

endmodule
