// ============================================================================
// kg_cmdq_sequencer.sv : command queue operation sequencer
// ============================================================================

module kg_cmdq_sequencer
  import kg_pkg::*;
  import kg_cmdq_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Choice
    input logic                             result_waiting,
    input logic                             result_pending,
    input logic  [$clog2(NUM_CHANNELS)-1:0] presented_channel,
    input logic                             result_ok,
    input logic                             grant_valid,
    input turn_e                            grant,
    input logic  [$clog2(NUM_CHANNELS)-1:0] start_pending_channel,
    input logic                             start_accepted,

    // Requests
    input logic           [$clog2(NUM_CHANNELS)-1:0] push_channel,
    input stage_request_e                            request_kind,
    input logic           [           CHANNEL_W-1:0] request_channel,
    input logic           [             EPOCH_W-1:0] request_epoch,

    // Channel flags, records and list entries
    input logic            [NUM_CHANNELS-1:0]             busy_q,
    input logic            [NUM_CHANNELS-1:0]             active_q,
    input logic            [NUM_CHANNELS-1:0]             staged_known_q,
    input logic            [NUM_CHANNELS-1:0]             nonempty_q,
    input logic            [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band,
    input channel_record_t                                channel_record,
    // The tag is read by the status records alone
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_word_t                                    entry_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input entry_t                                         head_next,
    input entry_t                                         walk_next,

    // Step conditions
    input logic pop_more,

    // Operation state
    output state_e                                     state_q,
    output operation_e                                 operation_q,
    output pop_mode_e                                  pop_mode_q,
    output command_status_e                            pop_status_q,
    output turn_e                                      turn_q,
    output logic            [$clog2(NUM_CHANNELS)-1:0] channel_q,
    output logic            [              BAND_W-1:0] band_q,
    output stage_request_e                             request_q,
    output logic            [             EPOCH_W-1:0] request_epoch_q,
    output logic            [             EPOCH_W-1:0] target_q,
    output logic                                       start_ok_q,
    output logic                                       request_in_range_q,
    output channel_record_t                            list_q,
    output logic                                       list_nonempty_q,
    output logic                                       channel_busy_q,
    output logic                                       channel_active_q,
    output logic                                       channel_known_q,
    output entry_t                                     walk_q,
    output logic                                       walk_end_q,
    output logic                                       entry_before_q,
    output logic                                       entry_at_q,
    output chan_update_t                               update_q,

    // Port registers
    output logic                            push_ready_q,
    output logic                            request_ready_q,
    output logic                            start_valid_q,
    output logic [$clog2(NUM_CHANNELS)-1:0] start_channel_q,
    output logic [             INDEX_W-1:0] start_sample_q,
    output logic [             EPOCH_W-1:0] start_epoch_q
);

  localparam int CHANNEL_ADDR_W = $clog2(NUM_CHANNELS);

  localparam logic [CHANNEL_W:0] CHANNEL_LIMIT = (CHANNEL_W + 1)'(NUM_CHANNELS);

  typedef logic [CHANNEL_ADDR_W-1:0] channel_index_t;

  // Operations run one at a time and never wait for the record sink. A push
  // is answered six cycles after its grant. A stage operation ends at most
  // six cycles after its grant, plus two for each command reported APPLIED
  // or STOPPED and three for each command the walk visits, and its answer
  // then waits outside the sequencer for the records before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q            <= ST_IDLE;
      operation_q        <= OP_STAGE;
      pop_mode_q         <= POP_ONE;
      pop_status_q       <= STATUS_APPLIED;
      turn_q             <= TURN_STAGE;
      channel_q          <= '0;
      band_q             <= '0;
      request_q          <= STAGE_NEXT;
      request_epoch_q    <= '0;
      target_q           <= '0;
      start_ok_q         <= 1'b0;
      request_in_range_q <= 1'b0;
      list_q             <= '0;
      list_nonempty_q    <= 1'b0;
      channel_busy_q     <= 1'b0;
      channel_active_q   <= 1'b0;
      channel_known_q    <= 1'b0;
      walk_q             <= '0;
      walk_end_q         <= 1'b0;
      entry_before_q     <= 1'b0;
      entry_at_q         <= 1'b0;
      update_q           <= '0;
      push_ready_q       <= 1'b0;
      request_ready_q    <= 1'b0;
      start_valid_q      <= 1'b0;
      start_channel_q    <= '0;
      start_sample_q     <= '0;
      start_epoch_q      <= '0;
    end else begin
      if (start_accepted) begin
        start_valid_q <= 1'b0;
      end

      unique case (state_q)

        // Choice
        ST_IDLE: begin
          if (result_waiting) begin
            if (result_pending) begin
              operation_q <= OP_RESULT;
              channel_q   <= presented_channel;
              start_ok_q  <= result_ok;
              state_q     <= ST_CHANNEL_READ;
            end
          end else if (grant_valid) begin
            turn_q <= (grant == TURN_PRESENT) ? TURN_STAGE : turn_e'(grant + 2'd1);
            unique case (grant)
              TURN_STAGE: begin
                request_ready_q <= 1'b1;
                state_q         <= ST_STAGE_ACCEPT;
              end
              TURN_PUSH: begin
                push_ready_q <= 1'b1;
                state_q      <= ST_PUSH_ACCEPT;
              end
              default: begin
                operation_q <= OP_PRESENT;
                channel_q   <= start_pending_channel;
                state_q     <= ST_CHANNEL_READ;
              end
            endcase
          end
        end

        // Push
        ST_PUSH_ACCEPT: begin
          push_ready_q <= 1'b0;
          channel_q <= channel_index_t'(push_channel);
          state_q <= ST_PUSH_LOOKUP;
        end

        ST_PUSH_LOOKUP: begin
          channel_busy_q <= busy_q[channel_q];
          channel_active_q <= active_q[channel_q];
          channel_known_q <= staged_known_q[channel_q];
          list_nonempty_q <= nonempty_q[channel_q];
          band_q <= channel_band[channel_q];
          state_q <= ST_PUSH_COMPARE;
        end

        ST_PUSH_COMPARE: begin
          list_q  <= channel_record;
          state_q <= ST_PUSH_DECIDE;
        end

        ST_PUSH_DECIDE: begin
          state_q <= ST_PUSH_APPLY;
        end

        ST_PUSH_APPLY: begin
          state_q <= ST_IDLE;
        end

        // Stage request
        ST_STAGE_ACCEPT: begin
          request_ready_q    <= 1'b0;
          operation_q        <= OP_STAGE;
          request_q          <= request_kind;
          request_epoch_q    <= request_epoch;
          channel_q          <= channel_index_t'(request_channel);
          request_in_range_q <= {1'b0, request_channel} < CHANNEL_LIMIT;
          state_q            <= ST_CHANNEL_READ;
        end

        // Channel record for a stage request, a presentation or a result
        ST_CHANNEL_READ: begin
          channel_busy_q <= busy_q[channel_q];
          channel_active_q <= active_q[channel_q] &&
              (operation_q != OP_STAGE || request_in_range_q);
          list_nonempty_q <= nonempty_q[channel_q];
          band_q <= channel_band[channel_q];
          target_q <= (request_q == STAGE_APPLIED) ? request_epoch_q + 1'b1 : request_epoch_q;
          // The update of the last stage operation is held until its answer is taken
          if (operation_q == OP_STAGE) begin
            update_q <= '0;
          end
          state_q <= ST_CHANNEL_LOAD;
        end

        ST_CHANNEL_LOAD: begin
          list_q     <= channel_record;
          walk_q     <= channel_record.head;
          walk_end_q <= 1'b0;
          unique case (operation_q)
            OP_PRESENT: state_q <= ST_PRESENT_READ;
            OP_RESULT: begin
              pop_mode_q   <= POP_ONE;
              pop_status_q <= start_ok_q ? STATUS_APPLIED : STATUS_BAD_FIELD;
              state_q      <= ST_POP_READ;
            end
            default: begin
              if (channel_active_q && (request_q == STAGE_NEXT || request_q == STAGE_APPLIED)) begin
                update_q.valid <= 1'b1;
                update_q.epoch <= target_q;
              end
              if (!channel_active_q) begin
                state_q <= ST_FINISH;
              end else begin
                unique case (request_q)
                  STAGE_NEXT: state_q <= ST_WALK_READ;
                  STAGE_RETIRE: begin
                    pop_mode_q   <= POP_ALL;
                    pop_status_q <= STATUS_STOPPED;
                    state_q      <= ST_POP_READ;
                  end
                  default: begin
                    pop_mode_q   <= POP_STAGED;
                    pop_status_q <= STATUS_APPLIED;
                    state_q      <= ST_POP_READ;
                  end
                endcase
              end
            end
          endcase
        end

        // Release from the head with a status record
        ST_POP_READ: begin
          if (pop_more) begin
            state_q <= ST_POP_EMIT;
          end else if (operation_q == OP_STAGE && request_q == STAGE_APPLIED) begin
            walk_q  <= list_q.head;
            state_q <= ST_WALK_READ;
          end else begin
            state_q <= ST_FINISH;
          end
        end

        ST_POP_EMIT: begin
          if (list_q.head == list_q.tail) begin
            list_nonempty_q <= 1'b0;
          end else begin
            list_q.head <= head_next;
          end
          state_q <= ST_POP_READ;
          if (pop_mode_q == POP_ONE) begin
            if (start_ok_q) begin
              state_q <= ST_FINISH;
            end else begin
              pop_mode_q   <= POP_ALL;
              pop_status_q <= STATUS_STOPPED;
            end
          end
        end

        // Stage walk: LATE commands lead the list, then those of the target
        ST_WALK_READ: begin
          if (!list_nonempty_q || walk_end_q) begin
            state_q <= ST_FINISH;
          end else begin
            state_q <= ST_WALK_COMPARE;
          end
        end

        ST_WALK_COMPARE: begin
          entry_before_q <= epoch_before(entry_rdata.epoch, target_q);
          entry_at_q     <= entry_rdata.epoch == target_q;
          state_q        <= ST_WALK_EVAL;
        end

        ST_WALK_EVAL: begin
          if (entry_before_q) begin
            if (list_q.head == list_q.tail) begin
              list_nonempty_q <= 1'b0;
            end else begin
              list_q.head <= head_next;
              walk_q      <= head_next;
            end
            state_q <= ST_WALK_READ;
          end else if (entry_at_q) begin
            update_q <= merge_command(
                update_q,
                entry_rdata.opcode,
                entry_rdata.argument[1:0],
                entry_rdata.payload_high,
                entry_rdata.payload_low
            );
            if (walk_q == list_q.tail) begin
              walk_end_q <= 1'b1;
            end else begin
              walk_q <= walk_next;
            end
            state_q <= ST_WALK_READ;
          end else begin
            walk_end_q <= 1'b1;
            state_q    <= ST_WALK_READ;
          end
        end

        // START presentation
        ST_PRESENT_READ: begin
          state_q <= ST_PRESENT_LOAD;
        end

        ST_PRESENT_LOAD: begin
          start_valid_q   <= 1'b1;
          start_channel_q <= channel_q;
          start_sample_q  <= {entry_rdata.payload_high, entry_rdata.payload_low};
          start_epoch_q   <= entry_rdata.epoch;
          state_q         <= ST_IDLE;
        end

        // Write back, and hand a stage answer on
        ST_FINISH: begin
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
