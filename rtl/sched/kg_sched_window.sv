// ============================================================================
// kg_sched_window.sv : channel window access to the context store
// ============================================================================

module kg_sched_window
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic                 req_valid,
    output logic                 req_ready,
    input  logic                 req_write,
    input  logic [CHANNEL_W-1:0] req_select,
    input  logic [          5:0] req_word,
    input  logic [         31:0] req_wdata,
    output logic                 rsp_valid,
    output logic [         31:0] rsp_rdata,
    output logic                 rsp_error,

    output logic                       read_valid,
    input  logic                       read_grant,
    output logic       [CHANNEL_W-1:0] read_channel,
    output logic       [CHANNEL_W-1:0] status_channel,
    input  cfg_words_t                 read_cfg,
    input  logic       [         31:0] read_epoch,
    input  logic       [         31:0] read_code_rate,
    input  logic       [         31:0] read_carrier_rate,

    output logic                       cfg_write_valid,
    output logic       [CHANNEL_W-1:0] cfg_write_channel,
    output cfg_words_t                 cfg_write_data,

    input logic [NUM_CHANNELS-1:0]      window_active,
    input logic [NUM_CHANNELS-1:0]      channel_active,
    input logic [NUM_CHANNELS-1:0][2:0] last_reason,
    input logic [NUM_CHANNELS-1:0][7:0] overrun_stops,

    // Loop fields of CH_STATE for the channel in read_channel
    input loop_status_t loop_status
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_READ,
    ST_DATA,
    ST_EPOCH,
    ST_STATUS,
    ST_RESPOND
  } state_e;

  state_e                             state_q;
  logic                               write_q;
  logic         [CHANNEL_W-1:0]       channel_q;
  logic         [          5:0]       word_q;
  logic         [         31:0]       wdata_q;
  logic         [         31:0]       rdata_q;
  logic                               epoch_low_zero_q;
  loop_status_t                       loop_status_q;
  logic                               error_q;
  logic                               in_range;
  logic                               cfg_word;
  logic                               state_word;
  logic                               status_read;
  logic         [     CH_W-1:0]       index;

  // Copies of the channel for the flag selects and for the loop engine's
  // status select, each with a large fan-out of its own
  (* keep = "true" *)
  logic         [     CH_W-1:0]       select_q;
  (* keep = "true" *)
  logic         [CHANNEL_W-1:0]       status_channel_q;

  // Row padded to 32 words, so that the word index never reads past it
  logic         [         31:0][31:0] cfg_padded;

  assign cfg_padded  = (32 * 32)'(read_cfg);
  assign index       = select_q;
  assign in_range    = (32'(channel_q) < NUM_CHANNELS);
  assign cfg_word    = (32'(word_q) < CFG_WORDS);
  assign state_word  = (word_q >= 6'(WORD_EPOCH)) && (word_q <= 6'(WORD_CARRIER_RATE));
  assign status_read = in_range && !write_q && word_q == 6'(WORD_STATE);

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: if (req_valid) state_q <= ST_DECIDE;

        ST_DECIDE: begin
          if (!in_range) begin
            state_q <= ST_RESPOND;
          end else if (status_read) begin
            state_q <= ST_STATUS;
          end else if (write_q) begin
            state_q <= (!window_active[index] && cfg_word) ? ST_READ : ST_RESPOND;
          end else begin
            state_q <= (cfg_word || state_word) ? ST_READ : ST_RESPOND;
          end
        end

        ST_READ:   if (read_grant) state_q <= ST_DATA;
        ST_DATA:   state_q <= (!write_q && word_q == 6'(WORD_EPOCH)) ? ST_EPOCH : ST_RESPOND;
        ST_EPOCH:  state_q <= ST_RESPOND;
        ST_STATUS: state_q <= ST_RESPOND;
        default:   state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && req_valid) begin
      write_q          <= req_write;
      channel_q        <= req_select;
      select_q         <= CH_W'(req_select);
      status_channel_q <= req_select;
      word_q           <= req_word;
      wdata_q          <= req_wdata;
    end

    if (state_q == ST_DECIDE) begin
      rdata_q <= '0;
      error_q <= in_range && write_q && window_active[index];
      if (status_read) begin
        rdata_q[0]    <= channel_active[index];
        rdata_q[3:1]  <= last_reason[index];
        rdata_q[15:8] <= overrun_stops[index];
      end
    end

    // The loop fields come from the loop engine's lookup on status_channel.
    // They are registered bare and merged a cycle later, to keep logic off
    // that path between the units.
    if (state_q == ST_STATUS) begin
      rdata_q[29:16] <= loop_status_q;
    end

    // A channel can be started between the read and the write, so the write
    // is checked again against the active flag.
    if (state_q == ST_DATA) begin
      if (write_q) begin
        error_q <= window_active[index];
      end else if (cfg_word) begin
        rdata_q <= cfg_padded[5'(word_q)];
      end else begin
        epoch_low_zero_q <= (read_epoch[15:0] == '0);
        case (word_q)
          6'(WORD_EPOCH):     rdata_q <= read_epoch;
          6'(WORD_CODE_RATE): rdata_q <= read_code_rate;
          default:            rdata_q <= read_carrier_rate;
        endcase
      end
    end

    // The epoch in progress is one below the stored one. It is taken a
    // cycle after the read, off the RAM outputs, with the borrow into the
    // upper half found at the read to keep each half's chain to 16 bits.
    if (state_q == ST_EPOCH) begin
      rdata_q[15:0]  <= rdata_q[15:0] - 1'b1;
      rdata_q[31:16] <= rdata_q[31:16] - 16'(epoch_low_zero_q);
    end
  end

  always_ff @(posedge clk) begin
    loop_status_q <= loop_status;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign req_ready    = rst_n && (state_q == ST_IDLE);
  assign read_valid   = (state_q == ST_READ);
  assign read_channel   = channel_q;
  assign status_channel = status_channel_q;

  always_comb begin
    cfg_write_data = read_cfg;
    for (int word = 0; word < CFG_WORDS; word++) begin
      if (word_q == 6'(word)) begin
        cfg_write_data[word] = wdata_q & cfg_mask(word);
      end
    end
  end

  assign cfg_write_valid = (state_q == ST_DATA) && write_q && !window_active[index];
  assign cfg_write_channel = channel_q;

  assign rsp_valid = (state_q == ST_RESPOND);
  assign rsp_rdata = rdata_q;
  assign rsp_error = error_q;

endmodule
