// ============================================================================
// kg_sched.sv : context store and block scheduler
// ============================================================================

module kg_sched
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2,
    parameter bit LOOP_PRESENT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    kg_if_timebase.sink        timebase,
    kg_if_ring_status.sink     ring_status,
    kg_if_window.unit          channel_window,
    kg_if_stage.scheduler      stage,
    kg_if_loop_stage.scheduler loop_stage,

    kg_if_dispatch.scheduler dispatch[NUM_ENGINES],
    kg_if_writeback.scheduler writeback[NUM_ENGINES],
    input logic [NUM_ENGINES-1:0] engine_busy,

    kg_if_record.sink   engine_dumps [NUM_ENGINES],
    kg_if_record.sink   queue_records,
    kg_if_record.source dump_ring,

    output logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band,

    output sched_status_t status,
    input  logic          engine_clear,
    output logic          overrun_event,

    input logic [BANDS-1:0][INDEX_W-1:0] tic_sample,
    input logic [BANDS-1:0]              tic_valid
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int ENGINE_INDEX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int STATE_W = $bits(chan_state_t);
  localparam int UPDATE_W = $bits(chan_update_t);
  localparam int SLEW_W = $bits(slew_position_t);
  localparam int REQUEST_W = $bits(stage_request_e) + CHANNEL_W + EPOCH_W;
  localparam int SOURCES = NUM_ENGINES + 2;
  localparam int SOURCE_QUEUE = NUM_ENGINES;
  localparam int SOURCE_STOP = NUM_ENGINES + 1;
  localparam int BAND_SLOTS = 1 << BAND_W;

  if (NUM_CHANNELS < 2 || NUM_CHANNELS > CHANNELS_MAX) begin : gen_channel_check
    $error("kg_sched: NUM_CHANNELS must be 2 to %0d", CHANNELS_MAX);
  end

  if (NUM_ENGINES < 1 || NUM_ENGINES > ENGINES_MAX) begin : gen_engine_check
    $error("kg_sched: NUM_ENGINES must be 1 to %0d", ENGINES_MAX);
  end

  // ==========================================================================
  // Port unpacking
  // ==========================================================================

  logic                                         restart;
  logic        [NUM_ENGINES-1:0]                dispatch_valid;
  logic        [NUM_ENGINES-1:0]                dispatch_ready;
  logic        [NUM_ENGINES-1:0]                writeback_valid;
  logic        [NUM_ENGINES-1:0]                writeback_ready;
  logic        [NUM_ENGINES-1:0][CHANNEL_W-1:0] writeback_channel;
  chan_state_t [NUM_ENGINES-1:0]                writeback_state;
  logic        [NUM_ENGINES-1:0]                writeback_boundary;
  logic        [NUM_ENGINES-1:0]                writeback_update_used;
  logic        [NUM_ENGINES-1:0]                writeback_stopped;
  logic        [NUM_ENGINES-1:0]                writeback_overrun;
  logic        [    SOURCES-1:0]                source_valid;
  logic        [    SOURCES-1:0]                source_ready;
  logic        [    SOURCES-1:0][ RECORD_W-1:0] source_data;

  assign restart = timebase.restart;

  // Dispatch payload, one set per engine
  logic         [NUM_ENGINES-1:0][    CHANNEL_W-1:0] dispatch_channel;
  logic         [NUM_ENGINES-1:0][BLOCK_INDEX_W-1:0] out_block;
  logic         [NUM_ENGINES-1:0]                    out_start;
  chan_cfg_t    [NUM_ENGINES-1:0]                    out_cfg;
  chan_state_t  [NUM_ENGINES-1:0]                    out_state;
  chan_update_t [NUM_ENGINES-1:0]                    out_update;
  logic         [NUM_ENGINES-1:0][      INDEX_W-1:0] out_tic_sample;
  logic         [NUM_ENGINES-1:0]                    out_tic_valid;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_engine_ports
    assign dispatch[engine].valid        = dispatch_valid[engine];
    assign dispatch[engine].channel      = dispatch_channel[engine];
    assign dispatch[engine].block        = out_block[engine];
    assign dispatch[engine].start        = out_start[engine];
    assign dispatch[engine].start_sample = out_state[engine].next_sample;
    assign dispatch[engine].cfg          = out_cfg[engine];
    assign dispatch[engine].state        = out_state[engine];
    assign dispatch[engine].update       = out_update[engine];
    assign dispatch[engine].tic_sample   = out_tic_sample[engine];
    assign dispatch[engine].tic_valid    = out_tic_valid[engine];
    assign dispatch_ready[engine]        = dispatch[engine].ready;

    assign writeback_valid[engine]       = writeback[engine].valid;
    assign writeback_channel[engine]     = writeback[engine].channel;
    assign writeback_state[engine]       = writeback[engine].state;
    assign writeback_boundary[engine]    = writeback[engine].boundary;
    assign writeback_update_used[engine] = writeback[engine].update_used;
    assign writeback_stopped[engine]     = writeback[engine].stopped;
    assign writeback_overrun[engine]     = writeback[engine].overrun;
    assign writeback[engine].ready       = writeback_ready[engine];

    assign source_valid[engine]          = engine_dumps[engine].valid;
    assign source_data[engine]           = engine_dumps[engine].data;
    assign engine_dumps[engine].ready    = source_ready[engine];
  end

  logic                 request_valid;
  logic                 request_ready;
  logic [CHANNEL_W-1:0] request_channel;
  logic                 answer_valid;
  logic                 answer_ready;
  logic [CHANNEL_W-1:0] answer_channel;
  logic                 ring_valid;
  logic                 ring_ready;
  logic [ RECORD_W-1:0] ring_data;

  logic [     CH_W-1:0] stage_index;

  assign request_ready              = stage.req_ready;
  assign stage_index                = CH_W'(answer_channel);
  assign answer_valid               = stage.stage_valid;
  assign answer_channel             = stage.stage_channel;
  assign ring_ready                 = dump_ring.ready;
  assign dump_ring.valid            = ring_valid;
  assign dump_ring.data             = ring_data;

  assign source_valid[SOURCE_QUEUE] = queue_records.valid;
  assign source_data[SOURCE_QUEUE]  = queue_records.data;
  assign queue_records.ready        = source_ready[SOURCE_QUEUE];

  // ==========================================================================
  // Channel flags
  // ==========================================================================

  logic       [NUM_CHANNELS-1:0]             active_q;
  logic       [NUM_CHANNELS-1:0]             starting_q;
  logic       [NUM_CHANNELS-1:0]             held_q;
  logic       [NUM_CHANNELS-1:0]             halting_q;
  halt_e      [NUM_CHANNELS-1:0]             halt_kind_q;
  logic       [NUM_CHANNELS-1:0]             outstanding_q;
  logic       [NUM_CHANNELS-1:0]             slew_command_q;
  logic       [NUM_CHANNELS-1:0]             slew_loop_q;
  logic       [NUM_CHANNELS-1:0]             loop_pending_q;
  logic       [NUM_CHANNELS-1:0]             loop_written_q;
  logic       [NUM_CHANNELS-1:0][ LAG_W-1:0] lag_q;
  logic       [NUM_CHANNELS-1:0][BAND_W-1:0] band_q;
  loop_mode_e [NUM_CHANNELS-1:0]             mode_q;
  logic       [NUM_CHANNELS-1:0][       7:0] overrun_stops_q;
  logic       [NUM_CHANNELS-1:0][       2:0] last_reason_q;

  logic       [NUM_CHANNELS-1:0]             ready;
  logic       [NUM_CHANNELS-1:0]             behind;
  logic       [NUM_CHANNELS-1:0]             window_active;
  logic       [NUM_CHANNELS-1:0]             start_blocked;
  logic       [NUM_CHANNELS-1:0]             stop_eligible;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ready[channel] = active_q[channel] && !held_q[channel] && !halting_q[channel] &&
          !outstanding_q[channel] && !slew_command_q[channel] && !slew_loop_q[channel] &&
          !(LOOP_PRESENT && loop_pending_q[channel]) && !lag_q[channel][LAG_W-1];
      behind[channel] = ready[channel] && ($signed(lag_q[channel]) >= $signed(LAG_W'(LAG_BEHIND)));
    end
  end

  assign window_active = active_q | starting_q;
  assign start_blocked = active_q | starting_q | held_q | halting_q | outstanding_q;
  assign stop_eligible = halting_q & ~outstanding_q & ~held_q;

  // ==========================================================================
  // Context read arbitration
  // ==========================================================================

  // The dispatch pipeline reads every context RAM in stage C. The sequencer
  // and the window read in a cycle that stage C leaves free, and a pending
  // side read blocks the next pick, so it waits at most one cycle.
  logic                 control_read_valid;
  logic [CHANNEL_W-1:0] control_read_channel;
  logic                 window_read_valid;
  logic [CHANNEL_W-1:0] window_read_channel;
  logic                 control_read_grant;
  logic                 window_read_grant;
  logic                 side_request;
  logic                 c_valid_q;
  logic [CHANNEL_W-1:0] c_channel_q;
  logic                 read_enable;
  logic [     CH_W-1:0] read_address;

  assign side_request       = control_read_valid || window_read_valid;
  assign control_read_grant = control_read_valid && !c_valid_q;
  assign window_read_grant  = window_read_valid && !control_read_valid && !c_valid_q;
  assign read_enable        = c_valid_q || control_read_grant || window_read_grant;

  always_comb begin
    if (c_valid_q) begin
      read_address = CH_W'(c_channel_q);
    end else if (control_read_valid) begin
      read_address = CH_W'(control_read_channel);
    end else begin
      read_address = CH_W'(window_read_channel);
    end
  end

  // ==========================================================================
  // Context RAMs
  // ==========================================================================

  cfg_words_t                     cfg_rdata;
  chan_state_t                    state_rdata;
  chan_update_t                   command_rdata;
  chan_update_t                   loop_rdata;
  slew_position_t                 slew_command_rdata;
  slew_position_t                 slew_loop_rdata;

  logic                           cfg_write_valid;
  logic           [CHANNEL_W-1:0] cfg_write_channel;
  cfg_words_t                     cfg_write_data;

  // Band of every channel, for the command queue's rate check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_band <= '0;
    end else if (cfg_write_valid && int'(cfg_write_channel) < NUM_CHANNELS) begin
      channel_band[cfg_write_channel] <= cfg_write_data[0][BAND_W-1:0];
    end
  end
  logic                           state_write_enable;
  logic           [     CH_W-1:0] state_write_address;
  chan_state_t                    state_write_data;
  logic                           slew_write_valid;
  logic                           slew_write_loop;
  logic           [CHANNEL_W-1:0] slew_write_channel;
  slew_position_t                 slew_write_data;

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) cfg_ram_inst (
      .clk    (clk),
      .wr_en  (cfg_write_valid),
      .wr_addr(CH_W'(cfg_write_channel)),
      .wr_data(cfg_write_data),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(cfg_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) state_ram_inst (
      .clk    (clk),
      .wr_en  (state_write_enable),
      .wr_addr(state_write_address),
      .wr_data(state_write_data),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(state_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) command_ram_inst (
      .clk    (clk),
      .wr_en  (answer_valid && rst_n),
      .wr_addr(stage_index),
      .wr_data(stage.stage_update),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(command_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) loop_ram_inst (
      .clk    (clk),
      .wr_en  (loop_stage.valid && rst_n),
      .wr_addr(CH_W'(loop_stage.channel)),
      .wr_data(loop_stage.update),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(loop_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SLEW_W)
  ) slew_command_ram_inst (
      .clk    (clk),
      .wr_en  (slew_write_valid && !slew_write_loop),
      .wr_addr(CH_W'(slew_write_channel)),
      .wr_data(slew_write_data),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(slew_command_rdata)
  );

  kg_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SLEW_W)
  ) slew_loop_ram_inst (
      .clk    (clk),
      .wr_en  (slew_write_valid && slew_write_loop),
      .wr_addr(CH_W'(slew_write_channel)),
      .wr_data(slew_write_data),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(slew_loop_rdata)
  );

  assign answer_ready      = rst_n;
  assign stage.stage_ready = answer_ready;
  assign loop_stage.ready  = rst_n;

  // ==========================================================================
  // Pick (stages A and B)
  // ==========================================================================

  logic [   NUM_ENGINES-1:0] reserved_q;
  logic [   NUM_ENGINES-1:0] engine_free;
  logic [ENGINE_INDEX_W-1:0] free_engine;
  logic                      pick_enable;
  logic                      pick_valid;
  logic [          CH_W-1:0] pick_channel;

  assign engine_free = dispatch_ready & ~reserved_q & ~dispatch_valid;

  always_comb begin
    free_engine = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (engine_free[engine]) begin
        free_engine = ENGINE_INDEX_W'(engine);
      end
    end
  end

  assign pick_enable = rst_n && (engine_free != '0) && !side_request && !restart;

  kg_sched_pick #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) pick_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (restart),
      .ready       (ready),
      .behind      (behind),
      .enable      (pick_enable),
      .pick_valid  (pick_valid),
      .pick_channel(pick_channel)
  );

  // ==========================================================================
  // Dispatch pipeline (stages C, D and E)
  // ==========================================================================

  logic [ENGINE_INDEX_W-1:0] c_engine_q;
  logic                      c_still_ready;
  logic                      c_cancel;
  logic [          CH_W-1:0] c_index;

  assign c_index = CH_W'(c_channel_q);
  assign c_still_ready = active_q[c_index] && !halting_q[c_index] && !outstanding_q[c_index] &&
      !slew_command_q[c_index] && !slew_loop_q[c_index];
  assign c_cancel = c_valid_q && !c_still_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      c_channel_q <= CHANNEL_W'(pick_channel);
      c_engine_q  <= free_engine;
    end
  end

  // First complete block of each band in this timebase
  logic [BANDS-1:0]                    band_valid_q;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] first_block_q;
  logic [BANDS-1:0]                    band_first;

  for (genvar band = 0; band < BANDS; band++) begin : gen_band_first
    assign band_first[band] = ring_status.complete[band] && !band_valid_q[band];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        band_valid_q[band] <= 1'b0;
      end else if (ring_status.complete[band]) begin
        band_valid_q[band] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (band_first[band]) begin
        first_block_q[band] <= ring_status.newest[band];
      end
    end
  end

  // Band-indexed views padded to every band code, so that the unused code
  // reads zero rather than past the end of an array
  logic [BAND_SLOTS-1:0]                    complete_any;
  logic [BAND_SLOTS-1:0]                    band_valid_any;
  logic [BAND_SLOTS-1:0]                    band_first_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] newest_any;
  logic [BAND_SLOTS-1:0][BLOCK_INDEX_W-1:0] first_any;
  logic [BAND_SLOTS-1:0][      INDEX_W-1:0] tic_sample_any;
  logic [BAND_SLOTS-1:0]                    tic_valid_any;

  assign complete_any   = BAND_SLOTS'(ring_status.complete);
  assign band_valid_any = BAND_SLOTS'(band_valid_q);
  assign band_first_any = BAND_SLOTS'(band_first);
  assign newest_any     = (BAND_SLOTS * BLOCK_INDEX_W)'(ring_status.newest);
  assign first_any      = (BAND_SLOTS * BLOCK_INDEX_W)'(first_block_q);
  assign tic_sample_any = (BAND_SLOTS * INDEX_W)'(tic_sample);
  assign tic_valid_any  = BAND_SLOTS'(tic_valid);

  // Stages D and E
  logic                                         e_dispatch;
  logic                                         e_cancel;
  logic                                         e_overrun;
  logic       [     CHANNEL_W-1:0]              e_channel;
  logic       [ENGINE_INDEX_W-1:0]              e_engine;
  logic       [         LAG_W-1:0]              e_lag;
  logic       [          CH_W-1:0]              e_index;
  logic       [   NUM_ENGINES-1:0][EPOCH_W-1:0] engine_epoch;
  logic       [   NUM_ENGINES-1:0][EPOCH_W-1:0] engine_next_epoch;
  logic       [   NUM_ENGINES-1:0]              engine_mode_valid;
  loop_mode_e [   NUM_ENGINES-1:0]              engine_mode;
  logic       [        BAND_W-1:0]              c_band;

  assign e_index = CH_W'(e_channel);
  assign c_band  = band_q[c_index];

  kg_sched_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) dispatch_inst (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (restart),
      .c_valid           (c_valid_q),
      .c_pass            (c_valid_q && !c_cancel),
      .c_channel         (c_channel_q),
      .c_engine          (c_engine_q),
      .c_mode            (mode_q[c_index]),
      .c_loop_written    (loop_written_q[c_index]),
      .c_band            (c_band),
      .c_newest          (newest_any[c_band]),
      .c_first           (first_any[c_band]),
      .c_ring_valid      (band_valid_any[c_band]),
      .cfg_rdata         (cfg_rdata),
      .state_rdata       (state_rdata),
      .command_rdata     (command_rdata),
      .loop_rdata        (loop_rdata),
      .slew_command_rdata(slew_command_rdata),
      .slew_loop_rdata   (slew_loop_rdata),
      .complete_any      (complete_any),
      .tic_sample_any    (tic_sample_any),
      .tic_valid_any     (tic_valid_any),
      .e_dispatch        (e_dispatch),
      .e_cancel          (e_cancel),
      .e_overrun         (e_overrun),
      .e_channel         (e_channel),
      .e_engine          (e_engine),
      .e_lag             (e_lag),
      .dispatch_ready    (dispatch_ready),
      .out_valid         (dispatch_valid),
      .out_channel       (dispatch_channel),
      .out_block         (out_block),
      .out_start         (out_start),
      .out_cfg           (out_cfg),
      .out_state         (out_state),
      .out_update        (out_update),
      .out_tic_sample    (out_tic_sample),
      .out_tic_valid     (out_tic_valid),
      .writeback_taken   (writeback_valid & writeback_ready),
      .engine_epoch      (engine_epoch),
      .engine_next_epoch (engine_next_epoch),
      .engine_mode_valid (engine_mode_valid),
      .engine_mode       (engine_mode)
  );

  // Engines with a pick in flight
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_reserved
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        reserved_q[engine] <= 1'b0;
      end else if (pick_valid && free_engine == ENGINE_INDEX_W'(engine)) begin
        reserved_q[engine] <= 1'b1;
      end else if ((c_cancel && c_engine_q == ENGINE_INDEX_W'(engine)) ||
                   ((e_dispatch || e_cancel || e_overrun) &&
                    e_engine == ENGINE_INDEX_W'(engine))) begin
        reserved_q[engine] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write-back commit
  // ==========================================================================

  logic                           control_state_write;
  logic           [CHANNEL_W-1:0] control_state_channel;
  chan_state_t                    control_state_data;
  logic                           control_request_valid;
  logic                           control_request_grant;
  stage_request_e                 control_request_kind;
  logic           [CHANNEL_W-1:0] control_request_channel;
  logic           [  EPOCH_W-1:0] control_request_epoch;
  logic                           request_queue_ready;

  logic                           wb_taken;
  logic           [CHANNEL_W-1:0] wb_channel;
  logic           [     CH_W-1:0] wb_index;
  chan_state_t                    wb_state;
  logic                           wb_boundary;
  logic                           wb_stopped;
  logic                           wb_overrun;
  loop_mode_e                     wb_mode_after;
  logic                           wb_request;
  stage_request_e                 wb_request_kind;
  logic           [  EPOCH_W-1:0] wb_request_epoch;

  kg_sched_writeback #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) writeback_inst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .take_enable          (request_queue_ready && !control_state_write && !control_request_valid),
      .writeback_valid      (writeback_valid),
      .writeback_ready      (writeback_ready),
      .writeback_channel    (writeback_channel),
      .writeback_state      (writeback_state),
      .writeback_boundary   (writeback_boundary),
      .writeback_update_used(writeback_update_used),
      .writeback_stopped    (writeback_stopped),
      .writeback_overrun    (writeback_overrun),
      .engine_epoch         (engine_epoch),
      .engine_next_epoch    (engine_next_epoch),
      .engine_mode_valid    (engine_mode_valid),
      .engine_mode          (engine_mode),
      .channel_mode         (mode_q),
      .taken                (wb_taken),
      .channel              (wb_channel),
      .state                (wb_state),
      .boundary             (wb_boundary),
      .stopped              (wb_stopped),
      .overrun              (wb_overrun),
      .mode_after           (wb_mode_after),
      .request              (wb_request),
      .request_kind         (wb_request_kind),
      .request_epoch        (wb_request_epoch)
  );

  assign wb_index = CH_W'(wb_channel);

  // A write-back in the restart cycle is taken and dropped, because the
  // restart stops every channel.
  logic wb_commit;

  assign wb_commit = wb_taken && !restart;

  assign state_write_enable  = control_state_write || wb_commit;
  assign state_write_address = control_state_write ? CH_W'(control_state_channel) : wb_index;
  assign state_write_data    = control_state_write ? control_state_data : wb_state;

  // ==========================================================================
  // Stage requests
  // ==========================================================================

  logic                 request_push;
  logic [REQUEST_W-1:0] request_push_data;
  logic [REQUEST_W-1:0] request_pop_data;
  logic [CHANNEL_W-1:0] request_push_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          2:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign control_request_grant = control_request_valid && request_queue_ready;
  assign request_push = control_request_grant || (wb_commit && wb_request);
  assign request_push_channel = control_request_valid ? control_request_channel : wb_channel;
  assign request_push_data = control_request_valid ?
      {control_request_kind, control_request_channel, control_request_epoch} :
      {wb_request_kind, wb_channel, wb_request_epoch};

  kg_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(4)
  ) request_fifo_inst (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(request_push),
      .wr_ready(request_queue_ready),
      .wr_data (request_push_data),
      .rd_valid(request_valid),
      .rd_ready(request_ready),
      .rd_data (request_pop_data),
      .count   (request_count)
  );

  assign request_channel   = request_pop_data[EPOCH_W+:CHANNEL_W];
  assign stage.req_valid   = request_valid;
  assign stage.req_kind    = stage_request_e'(request_pop_data[REQUEST_W-1-:2]);
  assign stage.req_channel = request_channel;
  assign stage.req_epoch   = request_pop_data[EPOCH_W-1:0];

  // ==========================================================================
  // Start, stop and slew sequencer
  // ==========================================================================

  logic                           started;
  logic       [    CHANNEL_W-1:0] started_channel;
  logic       [       BAND_W-1:0] started_band;
  logic       [BLOCK_INDEX_W-1:0] started_block;
  loop_mode_e                     started_mode;
  logic                           stopped;
  logic       [    CHANNEL_W-1:0] stopped_channel;
  logic       [              7:0] stopped_reason;
  logic                           slewed;
  logic                           slewed_loop;
  logic       [    CHANNEL_W-1:0] slewed_channel;
  logic                           start_handshake;

  assign start_handshake = stage.start_valid && stage.start_ready;

  kg_sched_control #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) control_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid         (stage.start_valid),
      .start_ready         (stage.start_ready),
      .start_channel       (stage.start_channel),
      .start_sample        (stage.start_sample),
      .start_epoch         (stage.start_epoch),
      .start_done          (stage.start_done),
      .start_ok            (stage.start_ok),
      .start_blocked       (start_blocked),
      .stop_eligible       (stop_eligible),
      .stop_kind           (halt_kind_q),
      .slew_command_pending(slew_command_q),
      .slew_loop_pending   (slew_loop_q),
      .request_outstanding (outstanding_q),
      .read_valid          (control_read_valid),
      .read_grant          (control_read_grant),
      .read_channel        (control_read_channel),
      .read_cfg            (cfg_rdata),
      .read_epoch          (state_rdata.epoch),
      .read_started        (state_rdata.started),
      .read_next_sample    (state_rdata.next_sample),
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
      .request_valid       (control_request_valid),
      .request_grant       (control_request_grant),
      .request_kind        (control_request_kind),
      .request_channel     (control_request_channel),
      .request_epoch       (control_request_epoch),
      .record_valid        (source_valid[SOURCE_STOP]),
      .record_ready        (source_ready[SOURCE_STOP]),
      .record_data         (source_data[SOURCE_STOP]),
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
      .read_cfg         (cfg_rdata),
      .read_epoch       (state_rdata.epoch),
      .read_code_rate   (state_rdata.code_rate),
      .read_carrier_rate(state_rdata.carrier_rate),
      .cfg_write_valid  (cfg_write_valid),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_data   (cfg_write_data),
      .window_active    (window_active),
      .channel_active   (active_q),
      .last_reason      (last_reason_q),
      .overrun_stops    (overrun_stops_q)
  );

  // ==========================================================================
  // Lag of a starting channel
  // ==========================================================================

  // Worked out continuously from the sequencer's start sample, which is
  // steady for hundreds of cycles before the channel becomes active. A block
  // completion in the two cycles behind the newest index taken is added.
  logic [BLOCK_INDEX_W-1:0] start_newest_q;
  logic [         PART_W:0] start_low_q;
  logic [      UPPER_W-1:0] start_newest_high_q;
  logic [      UPPER_W-1:0] start_block_high_q;
  logic                     start_ring_valid_q;
  logic [BLOCK_INDEX_W-1:0] start_distance;
  logic [        LAG_W-1:0] start_lag;

  logic                     start_pulse_q;

  always_ff @(posedge clk) begin
    start_newest_q <= newest_any[started_band];
    start_pulse_q  <= complete_any[started_band];
  end

  always_ff @(posedge clk) begin
    start_low_q         <= {1'b0, start_newest_q[PART_W-1:0]} - {1'b0, started_block[PART_W-1:0]};
    start_newest_high_q <= start_newest_q[BLOCK_INDEX_W-1:PART_W];
    start_block_high_q  <= started_block[BLOCK_INDEX_W-1:PART_W];
    start_ring_valid_q  <= band_valid_any[started_band];
  end

  assign start_distance = finish_distance(start_low_q, start_newest_high_q, start_block_high_q);
  logic [LAG_W-1:0] start_lag_base;

  assign start_lag_base = saturate(start_distance);
  assign start_lag = !(start_ring_valid_q && band_valid_any[started_band]) ? LAG_MIN :
      start_lag_base + LAG_W'((start_pulse_q || complete_any[started_band]) &&
                              start_lag_base != LAG_MAX);

  // ==========================================================================
  // Channel flag updates
  // ==========================================================================

  logic [CH_W-1:0] started_index;
  logic [CH_W-1:0] stopped_index;
  logic [CH_W-1:0] slewed_index;
  logic [CH_W-1:0] loop_index;
  logic [CH_W-1:0] request_index;
  logic            stop_counts;

  assign started_index = CH_W'(started_channel);
  assign stopped_index = CH_W'(stopped_channel);
  assign slewed_index  = CH_W'(slewed_channel);
  assign loop_index    = CH_W'(loop_stage.channel);
  assign request_index = CH_W'(request_push_channel);
  assign stop_counts   = stopped && (stopped_reason != REASON_CONFIG);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q        <= '0;
      starting_q      <= '0;
      held_q          <= '0;
      halting_q       <= '0;
      outstanding_q   <= '0;
      slew_command_q  <= '0;
      slew_loop_q     <= '0;
      loop_pending_q  <= '0;
      loop_written_q  <= '0;
      lag_q           <= '0;
      band_q          <= '0;
      mode_q          <= '{default: LOOP_OPEN};
      halt_kind_q     <= '{default: HALT_COMMAND};
      overrun_stops_q <= '0;
      last_reason_q   <= '0;
    end else begin

      // Lag follows block completions
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (band_first_any[band_q[channel]]) begin
          lag_q[channel] <= '0;
        end else if (complete_any[band_q[channel]] && $signed(lag_q[channel]) != LAG_MAX) begin
          lag_q[channel] <= lag_q[channel] + 1'b1;
        end
      end

      // Pick, cancel and dispatch
      if (pick_valid) begin
        held_q[pick_channel] <= 1'b1;
      end
      if (c_cancel) begin
        held_q[c_index] <= 1'b0;
      end
      if (e_cancel || e_dispatch) begin
        lag_q[e_index] <= e_lag;
      end
      if (e_cancel) begin
        held_q[e_index] <= 1'b0;
      end
      if (e_overrun) begin
        held_q[e_index]      <= 1'b0;
        halting_q[e_index]   <= 1'b1;
        halt_kind_q[e_index] <= HALT_OVERRUN;
      end

      // Write-back
      if (wb_commit) begin
        held_q[wb_index] <= 1'b0;
        if (wb_overrun) begin
          halting_q[wb_index]   <= 1'b1;
          halt_kind_q[wb_index] <= HALT_OVERRUN;
        end else if (wb_stopped) begin
          halting_q[wb_index]   <= 1'b1;
          halt_kind_q[wb_index] <= HALT_COMMAND;
        end else begin
          mode_q[wb_index] <= wb_mode_after;
          if (LOOP_PRESENT && wb_boundary &&
              (wb_mode_after == LOOP_TRACKING || wb_mode_after == LOOP_TONG)) begin
            loop_pending_q[wb_index] <= 1'b1;
          end
        end
      end

      // Stage requests and answers
      if (request_push) begin
        outstanding_q[request_index] <= 1'b1;
      end
      if (answer_valid) begin
        outstanding_q[stage_index] <= 1'b0;
        if (stage.stage_update.valid && stage.stage_update.slew_valid) begin
          slew_command_q[stage_index] <= 1'b1;
        end
      end
      if (loop_stage.valid) begin
        loop_written_q[loop_index] <= 1'b1;
        loop_pending_q[loop_index] <= 1'b0;
        if (loop_stage.update.valid && loop_stage.update.slew_valid) begin
          slew_loop_q[loop_index] <= 1'b1;
        end
      end
      if (slewed) begin
        if (slewed_loop) begin
          slew_loop_q[slewed_index] <= 1'b0;
        end else begin
          slew_command_q[slewed_index] <= 1'b0;
        end
      end

      // Start
      if (start_handshake) begin
        starting_q[CH_W'(stage.start_channel)] <= 1'b1;
      end
      if (stage.start_done) begin
        starting_q <= '0;
      end
      if (started) begin
        active_q[started_index]       <= 1'b1;
        band_q[started_index]         <= started_band;
        mode_q[started_index]         <= started_mode;
        lag_q[started_index]          <= start_lag;
        outstanding_q[started_index]  <= 1'b1;
        halting_q[started_index]      <= 1'b0;
        slew_command_q[started_index] <= 1'b0;
        slew_loop_q[started_index]    <= 1'b0;
        loop_pending_q[started_index] <= 1'b0;
        loop_written_q[started_index] <= 1'b0;
      end

      // Stop
      if (stopped) begin
        last_reason_q[stopped_index] <= stopped_reason[2:0];
      end
      if (stop_counts) begin
        active_q[stopped_index]  <= 1'b0;
        halting_q[stopped_index] <= 1'b0;
      end
      if (stop_counts && stopped_reason == REASON_OVERRUN &&
          overrun_stops_q[stopped_index] != '1) begin
        overrun_stops_q[stopped_index] <= overrun_stops_q[stopped_index] + 1'b1;
      end

      // Timebase restart stops every active channel
      if (restart) begin
        held_q <= '0;
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (active_q[channel] && !halting_q[channel]) begin
            halting_q[channel]   <= 1'b1;
            halt_kind_q[channel] <= HALT_TIMEBASE;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Records toward the dump ring
  // ==========================================================================

  kg_sched_dump_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (2)
  ) dump_queue_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_data (source_data),
      .ring_valid  (ring_valid),
      .ring_ready  (ring_ready),
      .ring_data   (ring_data)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] busy_count;
  logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] total_count;
  logic [           31:0]                  overrun_count_q;
  logic [            7:0]                  active_count_q;
  logic                                    overrun_event_q;

  kg_sched_occupancy #(
      .NUM_ENGINES(NUM_ENGINES)
  ) occupancy_inst (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (engine_clear),
      .engine_busy(engine_busy),
      .busy_count (busy_count),
      .total_count(total_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_q <= '0;
      active_count_q  <= '0;
      overrun_event_q <= 1'b0;
    end else begin
      overrun_event_q <= stop_counts && stopped_reason == REASON_OVERRUN;
      if (stop_counts && stopped_reason == REASON_OVERRUN) begin
        overrun_count_q <= overrun_count_q + 1'b1;
      end
      if (started && !stop_counts) begin
        active_count_q <= active_count_q + 1'b1;
      end else if (stop_counts && !started) begin
        active_count_q <= active_count_q - 1'b1;
      end
    end
  end

  always_comb begin
    status                 = '0;
    status.busy            = busy_count;
    status.total           = total_count;
    status.overrun_count   = overrun_count_q;
    status.active_channels = active_count_q;
  end

  assign overrun_event = overrun_event_q;

endmodule
