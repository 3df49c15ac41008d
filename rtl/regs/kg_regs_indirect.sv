// ============================================================================
// kg_regs_indirect.sv : command push and channel window accesses
// ============================================================================

module kg_regs_indirect
  import kg_pkg::*;
  import kg_regs_pkg::merge_bytes;
#(
    parameter int WINDOW_SELECT_W = CHANNEL_W,
    parameter int WINDOW_WORD_W   = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                           command_start,
    input command_t                       command_value,
    input logic                           window_start,
    input logic                           window_write,
    input logic     [WINDOW_SELECT_W-1:0] window_select,
    input logic     [  WINDOW_WORD_W-1:0] window_word,
    input logic     [               31:0] window_wdata,
    input logic     [                3:0] window_strobe,

    kg_if_command.registers command,
    kg_if_window.registers  channel_window,

    output logic        done,
    output logic        error,
    output logic [31:0] rdata,
    output logic        window_advance,
    output logic        command_refused
);

  typedef enum logic [2:0] {
    STATE_IDLE            = 3'd0,
    STATE_COMMAND_REQUEST = 3'd1,
    STATE_COMMAND_WAIT    = 3'd2,
    STATE_WINDOW_REQUEST  = 3'd3,
    STATE_WINDOW_WAIT     = 3'd4
  } state_e;

  state_e                         state_q;
  logic                           command_valid_q;
  command_t                       command_q;
  logic                           window_valid_q;
  logic                           window_write_q;
  logic                           merge_pending_q;
  logic     [WINDOW_SELECT_W-1:0] select_q;
  logic     [  WINDOW_WORD_W-1:0] word_q;
  logic     [               31:0] wdata_q;
  logic     [               31:0] request_wdata_q;
  logic     [                3:0] strobe_q;
  logic                           done_q;
  logic                           error_q;
  logic     [               31:0] rdata_q;
  logic                           advance_q;
  logic                           refused_q;

  logic                           command_response;
  logic                           window_response;

  // A response can come in the cycle of the request handshake
  assign command_response = command.rsp_valid &&
      ((state_q == STATE_COMMAND_WAIT) ||
       (state_q == STATE_COMMAND_REQUEST && command.req_ready));
  assign window_response = channel_window.rsp_valid &&
      ((state_q == STATE_WINDOW_WAIT) ||
       (state_q == STATE_WINDOW_REQUEST && channel_window.req_ready));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A window write with a strobe clear is done as a read, a merge and a
  // write, because the channel window carries whole words only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      command_valid_q <= 1'b0;
      window_valid_q  <= 1'b0;
      window_write_q  <= 1'b0;
      merge_pending_q <= 1'b0;
      done_q          <= 1'b0;
      error_q         <= 1'b0;
      rdata_q         <= '0;
      advance_q       <= 1'b0;
      refused_q       <= 1'b0;
    end else begin
      done_q    <= 1'b0;
      advance_q <= 1'b0;
      refused_q <= 1'b0;

      unique case (state_q)
        STATE_IDLE: begin
          if (command_start) begin
            state_q         <= STATE_COMMAND_REQUEST;
            command_valid_q <= 1'b1;
          end else if (window_start) begin
            state_q         <= STATE_WINDOW_REQUEST;
            window_valid_q  <= 1'b1;
            window_write_q  <= window_write && (window_strobe == 4'hF);
            merge_pending_q <= window_write && (window_strobe != 4'hF);
          end
        end

        STATE_COMMAND_REQUEST: begin
          if (command.req_ready) begin
            command_valid_q <= 1'b0;
            state_q         <= STATE_COMMAND_WAIT;
          end
        end

        STATE_WINDOW_REQUEST: begin
          if (channel_window.req_ready) begin
            window_valid_q <= 1'b0;
            state_q        <= STATE_WINDOW_WAIT;
          end
        end

        default: ;
      endcase

      // Responses override the request steps above
      if (command_response) begin
        state_q   <= STATE_IDLE;
        done_q    <= 1'b1;
        error_q   <= command.rsp_refused;
        rdata_q   <= '0;
        refused_q <= command.rsp_refused;
      end

      if (window_response) begin
        if (merge_pending_q && !channel_window.rsp_error) begin
          state_q         <= STATE_WINDOW_REQUEST;
          window_valid_q  <= 1'b1;
          window_write_q  <= 1'b1;
          merge_pending_q <= 1'b0;
        end else begin
          state_q <= STATE_IDLE;
          merge_pending_q <= 1'b0;
          done_q <= 1'b1;
          advance_q <= 1'b1;
          error_q <= channel_window.rsp_error;
          rdata_q <= (window_write_q || channel_window.rsp_error) ? '0 : channel_window.rsp_rdata;
        end
      end
    end
  end

  // ==========================================================================
  // Request payload
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (state_q == STATE_IDLE && command_start) begin
      command_q <= command_value;
    end
    if (state_q == STATE_IDLE && window_start) begin
      select_q        <= window_select;
      word_q          <= window_word;
      wdata_q         <= window_wdata;
      strobe_q        <= window_strobe;
      request_wdata_q <= window_wdata;
    end else if (window_response && merge_pending_q) begin
      request_wdata_q <= merge_bytes(channel_window.rsp_rdata, wdata_q, strobe_q);
    end
  end

  assign command.req_valid         = command_valid_q;
  assign command.req_command       = command_q;

  assign channel_window.req_valid  = window_valid_q;
  assign channel_window.req_write  = window_write_q;
  assign channel_window.req_select = select_q;
  assign channel_window.req_word   = word_q;
  assign channel_window.req_wdata  = request_wdata_q;

  assign done                      = done_q;
  assign error                     = error_q;
  assign rdata                     = rdata_q;
  assign window_advance            = advance_q;
  assign command_refused           = refused_q;

endmodule
