// ============================================================================
// kg_sched_contexts.sv : context store, start sequencer and channel window
// ============================================================================

module kg_sched_contexts
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Stage B pick, read in stage C
    input  logic                            pick_valid,
    input  logic [$clog2(NUM_CHANNELS)-1:0] pick_channel,
    output logic                            side_request,

    output cfg_words_t     cfg_rdata,
    output chan_state_t    state_rdata,
    output chan_update_t   command_rdata,
    output chan_update_t   loop_rdata,
    output slew_position_t slew_command_rdata,
    output slew_position_t slew_loop_rdata,

    // Context writes
    input logic                                    state_write_enable,
    input logic         [$clog2(NUM_CHANNELS)-1:0] state_write_address,
    input chan_state_t                             state_write_data,
    input logic                                    answer_valid,
    input logic         [$clog2(NUM_CHANNELS)-1:0] answer_index,
    input chan_update_t                            answer_update,
    input logic                                    loop_valid,
    input logic         [$clog2(NUM_CHANNELS)-1:0] loop_index,
    input chan_update_t                            loop_update,

    output logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band,

    // Start from the command queue
    input  logic                    start_valid,
    output logic                    start_ready,
    input  logic [   CHANNEL_W-1:0] start_channel,
    input  logic [     INDEX_W-1:0] start_sample,
    input  logic [     EPOCH_W-1:0] start_epoch,
    output logic                    start_done,
    output logic                    start_ok,
    input  logic [NUM_CHANNELS-1:0] start_blocked,

    // Stops and slews
    input logic  [NUM_CHANNELS-1:0] stop_eligible,
    input halt_e [NUM_CHANNELS-1:0] stop_kind,
    input logic  [NUM_CHANNELS-1:0] slew_command_pending,
    input logic  [NUM_CHANNELS-1:0] slew_loop_pending,
    input logic  [NUM_CHANNELS-1:0] request_outstanding,

    // Resume points of blocks cut by a restart
    input logic [NUM_CHANNELS-1:0]                resume_cut,
    input logic [NUM_CHANNELS-1:0][BLOCK_SHIFT:0] resume_offset,

    // Sequencer state writes and stage requests
    output logic                           control_state_write,
    output logic           [CHANNEL_W-1:0] control_state_channel,
    output chan_state_t                    control_state_data,
    output logic                           request_valid,
    input  logic                           request_grant,
    output stage_request_e                 request_kind,
    output logic           [CHANNEL_W-1:0] request_channel,
    output logic           [  EPOCH_W-1:0] request_epoch,

    // Stop records
    output logic                record_valid,
    input  logic                record_ready,
    output logic [RECORD_W-1:0] record_data,

    // Sequencer events
    output logic                           started,
    output logic       [    CHANNEL_W-1:0] started_channel,
    output logic       [       BAND_W-1:0] started_band,
    output logic       [BLOCK_INDEX_W-1:0] started_block,
    output loop_mode_e                     started_mode,
    output logic                           stopped,
    output logic       [    CHANNEL_W-1:0] stopped_channel,
    output logic       [              7:0] stopped_reason,
    output logic                           slewed,
    output logic                           slewed_loop,
    output logic       [    CHANNEL_W-1:0] slewed_channel,

    // Channel window
    kg_if_window.unit channel_window,

    output logic       [CHANNEL_W-1:0] status_channel,
    output logic                       cfg_write_valid,
    output logic       [CHANNEL_W-1:0] cfg_write_channel,
    output cfg_words_t                 cfg_write_data,

    input logic         [NUM_CHANNELS-1:0]      window_active,
    input logic         [NUM_CHANNELS-1:0]      channel_active,
    input logic         [NUM_CHANNELS-1:0][2:0] last_reason,
    input logic         [NUM_CHANNELS-1:0][7:0] overrun_stops,
    input loop_status_t                         loop_status
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Context RAMs
  // ==========================================================================

  logic                           control_read_valid;
  logic                           window_read_valid;
  logic                           control_read_grant;
  logic                           window_read_grant;
  logic                           slew_write_valid;
  logic                           slew_write_loop;
  slew_position_t                 slew_write_data;

  // Channel numbers are seven bits in every build, and a build of fewer
  // channels addresses its context RAMs with the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CHANNEL_W-1:0] control_read_channel;
  logic           [CHANNEL_W-1:0] window_read_channel;
  logic           [CHANNEL_W-1:0] slew_write_channel;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_sched_context #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) context_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .restart             (restart),
      .pick_valid          (pick_valid),
      .pick_channel        (pick_channel),
      .control_read_valid  (control_read_valid),
      .control_read_channel(CH_W'(control_read_channel)),
      .window_read_valid   (window_read_valid),
      .window_read_channel (CH_W'(window_read_channel)),
      .control_read_grant  (control_read_grant),
      .window_read_grant   (window_read_grant),
      .side_request        (side_request),
      .cfg_rdata           (cfg_rdata),
      .state_rdata         (state_rdata),
      .command_rdata       (command_rdata),
      .loop_rdata          (loop_rdata),
      .slew_command_rdata  (slew_command_rdata),
      .slew_loop_rdata     (slew_loop_rdata),
      .cfg_write_valid     (cfg_write_valid),
      .cfg_write_channel   (cfg_write_channel),
      .cfg_write_data      (cfg_write_data),
      .state_write_enable  (state_write_enable),
      .state_write_address (state_write_address),
      .state_write_data    (state_write_data),
      .answer_valid        (answer_valid),
      .answer_index        (answer_index),
      .answer_update       (answer_update),
      .loop_valid          (loop_valid),
      .loop_index          (loop_index),
      .loop_update         (loop_update),
      .slew_write_valid    (slew_write_valid),
      .slew_write_loop     (slew_write_loop),
      .slew_write_channel  (CH_W'(slew_write_channel)),
      .slew_write_data     (slew_write_data),
      .channel_band        (channel_band)
  );

  // ==========================================================================
  // Start, stop and slew sequencer
  // ==========================================================================

  kg_sched_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) control_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (start_valid),
      .start_ready         (start_ready),
      .start_channel       (start_channel),
      .start_sample        (start_sample),
      .start_epoch         (start_epoch),
      .start_done          (start_done),
      .start_ok            (start_ok),
      .start_blocked       (start_blocked),
      .stop_eligible       (stop_eligible),
      .stop_kind           (stop_kind),
      .resume_cut          (resume_cut),
      .resume_offset       (resume_offset),
      .slew_command_pending(slew_command_pending),
      .slew_loop_pending   (slew_loop_pending),
      .request_outstanding (request_outstanding),
      .read_valid          (control_read_valid),
      .read_grant          (control_read_grant),
      .read_channel        (control_read_channel),
      .read_cfg            (cfg_rdata),
      .read_epoch          (state_rdata.epoch),
      .read_started        (state_rdata.started),
      .read_next_sample    (state_rdata.next_sample),
      .read_sample_count   (state_rdata.sample_count),
      .read_command_slew   (command_rdata.slew_value),
      .read_loop_slew      (loop_rdata.slew_value),
      .state_write_valid   (control_state_write),
      .state_write_grant   (control_state_write),
      .state_write_channel (control_state_channel),
      .state_write_data    (control_state_data),
      .slew_write_valid    (slew_write_valid),
      .slew_write_loop     (slew_write_loop),
      .slew_write_channel  (slew_write_channel),
      .slew_write_data     (slew_write_data),
      .request_valid       (request_valid),
      .request_grant       (request_grant),
      .request_kind        (request_kind),
      .request_channel     (request_channel),
      .request_epoch       (request_epoch),
      .record_valid        (record_valid),
      .record_ready        (record_ready),
      .record_data         (record_data),
      .started             (started),
      .started_channel     (started_channel),
      .started_band        (started_band),
      .started_block       (started_block),
      .started_mode        (started_mode),
      .stopped             (stopped),
      .stopped_channel     (stopped_channel),
      .stopped_reason      (stopped_reason),
      .slewed              (slewed),
      .slewed_loop         (slewed_loop),
      .slewed_channel      (slewed_channel)
  );

  // ==========================================================================
  // Channel window
  // ==========================================================================

  kg_sched_window #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) window_inst (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (channel_window.req_valid),
      .req_ready        (channel_window.req_ready),
      .req_write        (channel_window.req_write),
      .req_select       (CHANNEL_W'(channel_window.req_select)),
      .req_word         (6'(channel_window.req_word)),
      .req_wdata        (channel_window.req_wdata),
      .rsp_valid        (channel_window.rsp_valid),
      .rsp_rdata        (channel_window.rsp_rdata),
      .rsp_error        (channel_window.rsp_error),
      .read_valid       (window_read_valid),
      .read_grant       (window_read_grant),
      .read_channel     (window_read_channel),
      .status_channel   (status_channel),
      .read_cfg         (cfg_rdata),
      .read_epoch       (state_rdata.epoch),
      .read_code_rate   (state_rdata.code_rate),
      .read_carrier_rate(state_rdata.carrier_rate),
      .cfg_write_valid  (cfg_write_valid),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_data   (cfg_write_data),
      .window_active    (window_active),
      .channel_active   (channel_active),
      .last_reason      (last_reason),
      .overrun_stops    (overrun_stops),
      .loop_status      (loop_status)
  );

endmodule
