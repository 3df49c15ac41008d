// ============================================================================
// kg_sched_control.sv : channel start, stop and slew sequencing
// ============================================================================

module kg_sched_control
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Start from the command queue
    input  logic                    start_valid,
    output logic                    start_ready,
    input  logic [   CHANNEL_W-1:0] start_channel,
    input  logic [     INDEX_W-1:0] start_sample,
    input  logic [     EPOCH_W-1:0] start_epoch,
    output logic                    start_done,
    output logic                    start_ok,
    input  logic [NUM_CHANNELS-1:0] start_blocked,

    // Work from the channel flags
    input logic  [NUM_CHANNELS-1:0] stop_eligible,
    input halt_e [NUM_CHANNELS-1:0] stop_kind,
    input logic  [NUM_CHANNELS-1:0] slew_command_pending,
    input logic  [NUM_CHANNELS-1:0] slew_loop_pending,
    input logic  [NUM_CHANNELS-1:0] request_outstanding,

    // Resume points of blocks cut by a restart
    input logic [NUM_CHANNELS-1:0]                resume_cut,
    input logic [NUM_CHANNELS-1:0][BLOCK_SHIFT:0] resume_offset,

    // Context read
    output logic                       read_valid,
    input  logic                       read_grant,
    output logic       [CHANNEL_W-1:0] read_channel,
    // A start or slew reads only some words of the configuration row
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_words_t                 read_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  EPOCH_W-1:0] read_epoch,
    input  logic                       read_started,
    input  logic       [  INDEX_W-1:0] read_next_sample,
    input  logic       [SAMPLE_COUNT_W-1:0] read_sample_count,
    input  logic       [         31:0] read_command_slew,
    input  logic       [         31:0] read_loop_slew,

    // Context writes
    output logic                           state_write_valid,
    input  logic                           state_write_grant,
    output logic           [CHANNEL_W-1:0] state_write_channel,
    output chan_state_t                    state_write_data,
    output logic                           slew_write_valid,
    output logic                           slew_write_loop,
    output logic           [CHANNEL_W-1:0] slew_write_channel,
    output slew_position_t                 slew_write_data,

    // Stage requests
    output logic                           request_valid,
    input  logic                           request_grant,
    output stage_request_e                 request_kind,
    output logic           [CHANNEL_W-1:0] request_channel,
    output logic           [  EPOCH_W-1:0] request_epoch,

    // Channel-stop records
    output logic                record_valid,
    input  logic                record_ready,
    output logic [RECORD_W-1:0] record_data,

    // Channel events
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
    output logic       [    CHANNEL_W-1:0] slewed_channel
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int POSITION_W = 25;
  localparam int TAP_LIMIT = TAP_OFFSET_MAX;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START_READ,
    ST_START_DATA,
    ST_START_CHECK,
    ST_START_LIMIT,
    ST_START_POSITION,
    ST_START_WAIT,
    ST_START_WRITE,
    ST_START_REQUEST,
    ST_START_DONE,
    ST_CONFIG_RECORD,
    ST_CONFIG_DONE,
    ST_STOP_READ,
    ST_STOP_DATA,
    ST_STOP_RESUME,
    ST_STOP_FINAL,
    ST_STOP_WAIT,
    ST_STOP_RECORD,
    ST_STOP_RETIRE,
    ST_SLEW_READ,
    ST_SLEW_DATA,
    ST_SLEW_POSITION,
    ST_SLEW_WAIT,
    ST_SLEW_WRITE
  } state_e;

  state_e state_q;

  // ==========================================================================
  // Work choice
  // ==========================================================================

  // Lowest set bit, by a tree of pairs to keep the depth at log2 of the
  // channel count
  function automatic logic [CH_W-1:0] lowest(input logic [NUM_CHANNELS-1:0] vector);
    logic [NUM_CHANNELS-1:0]           found;
    logic [NUM_CHANNELS-1:0][CH_W-1:0] index;
    found = vector;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      index[channel] = CH_W'(channel);
    end
    for (int span = 1; span < NUM_CHANNELS; span = span * 2) begin
      for (int channel = 0; channel + span < NUM_CHANNELS; channel = channel + 2 * span) begin
        if (!found[channel]) begin
          index[channel] = index[channel+span];
        end
        found[channel] = found[channel] || found[channel+span];
      end
    end
    return index[0];
  endfunction

  // The blocked flag of the channel at the port is looked up a cycle ahead,
  // so that ready does not wait on a channel select of the port's data. A
  // START is taken once it has been presented for a cycle with the
  // sequencer idle, because only the sequencer's own steps can block a
  // channel that is not blocked.
  logic start_take;
  logic start_wait;
  logic start_in_range;
  logic start_settled;
  logic start_presented_q;
  logic start_blocked_q;
  logic idle_q;

  always_ff @(posedge clk) begin
    start_presented_q <= start_valid && !start_ready;
    start_blocked_q   <= start_blocked[CH_W'(start_channel)];
    idle_q            <= (state_q == ST_IDLE);
  end

  // Other work waits for the lookup of a START just presented
  assign start_in_range = (32'(start_channel) < NUM_CHANNELS);
  assign start_settled = idle_q && start_presented_q;
  assign start_wait = start_valid && !start_settled;
  assign start_take     = (state_q == ST_IDLE) && start_settled && start_valid && start_in_range &&
      !start_blocked_q;
  assign start_ready = rst_n && start_take;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  logic       [    CHANNEL_W-1:0]                      channel_q;
  logic       [      INDEX_W-1:0]                      sample_q;
  logic       [      EPOCH_W-1:0]                      epoch_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_words_t                                          cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  halt_e                                               halt_q;
  logic                                                cut_q;
  logic       [    BLOCK_SHIFT:0]                      cut_offset_q;
  logic       [    BLOCK_SHIFT:0]                      held_count_q;
  logic                                                slew_loop_q;
  logic       [       BAND_W-1:0]                      band_q;
  logic       [             31:0]                      slew_value_q;
  logic                                                slew_start_q;
  logic       [       BAND_W-1:0]                      cfg_band;
  loop_mode_e                                          cfg_mode;
  logic       [CODE_LENGTH_W-1:0]                      cfg_length;
  logic       [              7:0]                      cfg_periods;
  logic       [              7:0]                      cfg_pilot_secondary;
  logic       [              7:0]                      cfg_data_secondary;
  logic       [              3:0][LFSR_STAGES_MAX-1:0] cfg_feedback;
  logic       [              3:0][LFSR_STAGES_MAX-1:0] cfg_init;

  assign cfg_band = cfg_q[WORD_CTRL][1:0];
  assign cfg_mode = loop_mode_e'(cfg_q[WORD_CTRL][8:7]);
  assign cfg_length = cfg_q[WORD_CODE][13:0];
  assign cfg_periods = cfg_q[WORD_CODE][23:16];
  assign cfg_pilot_secondary = cfg_q[WORD_SECONDARY][7:0];
  assign cfg_data_secondary = cfg_q[WORD_SECONDARY][15:8];
  assign cfg_feedback = {
    cfg_q[WORD_DATA_LFSR2][13:0],
    cfg_q[WORD_DATA_LFSR1][13:0],
    cfg_q[WORD_PILOT_LFSR2][13:0],
    cfg_q[WORD_PILOT_LFSR1][13:0]
  };
  assign cfg_init = {
    cfg_q[WORD_DATA_INIT2][13:0],
    cfg_q[WORD_DATA_INIT1][13:0],
    cfg_q[WORD_PILOT_INIT2][13:0],
    cfg_q[WORD_PILOT_INIT1][13:0]
  };

  // ==========================================================================
  // Configuration checks
  // ==========================================================================

  // The epoch length M L is formed from two registered partial products.
  // Their operands are copies of the code fields, loaded with cfg_q, to keep
  // its fan-out off the multiply.
  (* keep = "true" *)
  logic [CODE_LENGTH_W-1:0]                   multiply_length_q;
  (* keep = "true" *)
  logic [              7:0]                   multiply_periods_q;

  logic [CODE_LENGTH_W+3:0]                   partial_low_q;
  logic [CODE_LENGTH_W+3:0]                   partial_high_q;
  logic                                       fields_ok_q;
  logic [CODE_LENGTH_W+7:0]                   epoch_chips;
  logic                                       config_ok;
  logic [CODE_LENGTH_W-1:0]                   start_chip;
  logic [  SECONDARY_W-1:0]                   start_secondary;
  logic [              7:0]                   start_period;
  logic [  TAP_OFFSETS-1:0][TAP_OFFSET_W-1:0] taps;
  logic                                       fields_ok;

  assign start_chip      = cfg_q[WORD_START_CHIP][13:0];
  assign start_secondary = cfg_q[WORD_START_CHIP][22:16];
  assign start_period    = cfg_q[WORD_START_CHIP][31:24];
  assign taps            = taps_decode(cfg_q[WORD_TAPS_EARLY], cfg_q[WORD_TAPS_LATE]);

  always_comb begin
    fields_ok = 1'b1;
    if (cfg_length == '0 || cfg_periods == '0) fields_ok = 1'b0;
    if (cfg_band == 2'd3 || cfg_q[WORD_CTRL][6:5] == 2'd3) fields_ok = 1'b0;
    if (cfg_pilot_secondary == '0 || cfg_pilot_secondary > 8'(SECONDARY_MAX)) begin
      fields_ok = 1'b0;
    end
    if (cfg_data_secondary == '0 || cfg_data_secondary > 8'(SECONDARY_MAX)) begin
      fields_ok = 1'b0;
    end
    if (start_chip >= cfg_length || start_period >= cfg_periods) fields_ok = 1'b0;
    if (8'(start_secondary) >= cfg_pilot_secondary) fields_ok = 1'b0;
    if (cfg_q[WORD_START_CODE_RATE] > max_code_rate(cfg_band)) fields_ok = 1'b0;
    for (int tap = 0; tap < TAP_OFFSETS; tap++) begin
      if ($signed(
              taps[tap]
          ) > $signed(
              16'(TAP_LIMIT)
          ) || $signed(
              taps[tap]
          ) < -$signed(
              16'(TAP_LIMIT)
          )) begin
        fields_ok = 1'b0;
      end
    end
  end

  assign epoch_chips = (CODE_LENGTH_W + 8)'(partial_low_q) +
      ((CODE_LENGTH_W + 8)'(partial_high_q) << 4);
  assign config_ok = fields_ok_q && (epoch_chips >= (CODE_LENGTH_W + 8)'(min_epoch_chips(
      cfg_band
  )));

  always_ff @(posedge clk) begin
    if (state_q == ST_START_CHECK) begin
      partial_low_q  <= multiply_length_q * multiply_periods_q[3:0];
      partial_high_q <= multiply_length_q * multiply_periods_q[7:4];
      fields_ok_q    <= fields_ok;
    end
  end

  // ==========================================================================
  // Positioner
  // ==========================================================================

  logic                                 job_valid;
  logic                                 job_ready;
  logic                                 job_slew;
  logic signed      [   POSITION_W-1:0] job_position;
  logic                                 job_fraction;
  logic             [     PERIOD_W-1:0] job_period;
  logic                                 result_valid;
  logic             [CODE_LENGTH_W-1:0] result_chip;
  logic             [     PERIOD_W-1:0] result_period;
  logic                                 result_lengthened;
  component_state_t                     result_pilot;
  component_state_t                     result_data;

  assign job_valid = (state_q == ST_START_POSITION) || (state_q == ST_SLEW_POSITION);
  assign job_slew = (state_q == ST_SLEW_POSITION);

  // A slew that names the start epoch moves the code from the start
  // position m L + j, so j joins the slew here and m is handed over as the
  // period the slew counts on from.
  assign job_position = job_slew ? POSITION_W'($signed(
      slew_value_q
  ) >>> 8) + (slew_start_q ? POSITION_W'(start_chip) : '0) : POSITION_W'(start_chip);
  assign job_period = (!job_slew || slew_start_q) ? PERIOD_W'(start_period) : '0;
  assign job_fraction = (job_slew && slew_value_q[7:0] != '0) ||
      ((!job_slew || slew_start_q) && cfg_q[WORD_START_FRACTION] != '0);

  kg_sched_positioner #(
      .POSITION_W(POSITION_W)
  ) positioner_inst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job_slew            (job_slew),
      .job_position        (job_position),
      .job_fraction        (job_fraction),
      .job_length          (cfg_length),
      .job_periods         (cfg_periods),
      .job_period          (job_period),
      .job_min_chips       (min_epoch_chips(cfg_band)),
      .job_secondary       (start_secondary),
      .job_secondary_length({cfg_data_secondary, cfg_pilot_secondary}),
      .job_feedback        (cfg_feedback),
      .job_init            (cfg_init),
      .result_valid        (result_valid),
      .result_chip         (result_chip),
      .result_period       (result_period),
      .result_lengthened   (result_lengthened),
      .result_pilot        (result_pilot),
      .result_data         (result_data)
  );

  slew_position_t position_q;

  always_ff @(posedge clk) begin
    if (result_valid) begin
      position_q.chip       <= result_chip;
      position_q.period     <= result_period;
      position_q.lengthened <= result_lengthened;
      position_q.fraction   <= slew_value_q[7:0];
      position_q.pilot      <= result_pilot;
      position_q.data       <= result_data;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // The lowest waiting channel of each kind is found a cycle ahead, and
  // checked again against its flag when it is taken.
  logic [CH_W-1:0] stop_pick_q;
  logic [CH_W-1:0] command_pick_q;
  logic [CH_W-1:0] loop_pick_q;
  logic            stop_any_q;
  logic            command_any_q;
  logic            loop_any_q;
  logic            stop_wanted;
  logic            command_wanted;
  logic            loop_wanted;

  always_ff @(posedge clk) begin
    stop_pick_q    <= lowest(stop_eligible);
    command_pick_q <= lowest(slew_command_pending);
    loop_pick_q    <= lowest(slew_loop_pending);
    stop_any_q     <= stop_eligible != '0;
    command_any_q  <= slew_command_pending != '0;
    loop_any_q     <= slew_loop_pending != '0;
  end

  assign stop_wanted    = stop_any_q && stop_eligible[stop_pick_q];
  assign command_wanted = command_any_q && slew_command_pending[command_pick_q];
  assign loop_wanted    = loop_any_q && slew_loop_pending[loop_pick_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_take) begin
            state_q <= ST_START_READ;
          end else if (start_wait) begin
            state_q <= ST_IDLE;
          end else if (stop_wanted) begin
            state_q <= ST_STOP_READ;
          end else if (command_wanted || loop_wanted) begin
            state_q <= ST_SLEW_READ;
          end
        end

        ST_START_READ: if (read_grant) state_q <= ST_START_DATA;
        ST_START_DATA: state_q <= ST_START_CHECK;
        ST_START_CHECK: state_q <= ST_START_LIMIT;
        ST_START_LIMIT: state_q <= config_ok ? ST_START_POSITION : ST_CONFIG_RECORD;
        ST_START_POSITION: if (job_ready) state_q <= ST_START_WAIT;
        ST_START_WAIT: if (result_valid) state_q <= ST_START_WRITE;
        ST_START_WRITE: if (state_write_grant) state_q <= ST_START_REQUEST;
        ST_START_REQUEST: if (request_grant) state_q <= ST_START_DONE;
        ST_START_DONE: state_q <= ST_IDLE;
        ST_CONFIG_RECORD: if (record_ready) state_q <= ST_CONFIG_DONE;
        ST_CONFIG_DONE: state_q <= ST_IDLE;

        ST_STOP_READ:   if (read_grant) state_q <= ST_STOP_DATA;
        ST_STOP_DATA:   state_q <= (halt_q == HALT_COMMAND) ? ST_STOP_FINAL : ST_STOP_RESUME;
        ST_STOP_RESUME: state_q <= ST_STOP_RECORD;
        ST_STOP_FINAL:  if (request_grant) state_q <= ST_STOP_WAIT;
        ST_STOP_WAIT: begin
          if (!request_outstanding[CH_W'(channel_q)]) begin
            state_q <= ST_STOP_RECORD;
          end
        end
        ST_STOP_RECORD: if (record_ready) state_q <= ST_STOP_RETIRE;
        ST_STOP_RETIRE: if (request_grant) state_q <= ST_IDLE;

        ST_SLEW_READ: if (read_grant) state_q <= ST_SLEW_DATA;
        ST_SLEW_DATA: state_q <= ST_SLEW_POSITION;
        ST_SLEW_POSITION: if (job_ready) state_q <= ST_SLEW_WAIT;
        ST_SLEW_WAIT: if (result_valid) state_q <= ST_SLEW_WRITE;
        ST_SLEW_WRITE: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Job capture
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      if (start_take) begin
        channel_q <= start_channel;
        sample_q  <= start_sample;
        epoch_q   <= start_epoch;
      end else if (stop_wanted) begin
        channel_q <= CHANNEL_W'(stop_pick_q);
        halt_q    <= stop_kind[stop_pick_q];
      end else if (command_wanted) begin
        channel_q   <= CHANNEL_W'(command_pick_q);
        slew_loop_q <= 1'b0;
      end else begin
        channel_q   <= CHANNEL_W'(loop_pick_q);
        slew_loop_q <= 1'b1;
      end
    end

    if (state_q == ST_START_DATA || state_q == ST_STOP_DATA || state_q == ST_SLEW_DATA) begin
      cfg_q              <= read_cfg;
      band_q             <= read_cfg[WORD_CTRL][1:0];
      multiply_length_q  <= read_cfg[WORD_CODE][13:0];
      multiply_periods_q <= read_cfg[WORD_CODE][23:16];
    end

    if (state_q == ST_START_DATA) begin
      slew_value_q <= '0;
      slew_start_q <= 1'b0;
    end else if (state_q == ST_SLEW_DATA) begin
      slew_value_q <= slew_loop_q ? read_loop_slew : read_command_slew;
      slew_start_q <= !slew_loop_q && !read_started;
    end

    if (state_q == ST_STOP_DATA) begin
      epoch_q      <= read_epoch;
      sample_q     <= read_next_sample;
      cut_q        <= resume_cut[CH_W'(channel_q)];
      cut_offset_q <= resume_offset[CH_W'(channel_q)];
      held_count_q <= (read_sample_count[SAMPLE_COUNT_W-1:BLOCK_SHIFT] != '0) ?
          (BLOCK_SHIFT + 1)'(BLOCK_SAMPLES) : {1'b0, read_sample_count[BLOCK_SHIFT-1:0]};
    end

    // A block cut by a restart after one of its dumps was taken resumes at
    // the first sample of the next epoch, which is the first sample of the
    // next block when the epoch ended with the block. This is applied a
    // cycle after the context read, to keep the increments off the RAM
    // output.
    if (state_q == ST_STOP_RESUME && cut_q) begin
      epoch_q <= epoch_q + 1'b1;
      if (cut_offset_q[BLOCK_SHIFT]) begin
        sample_q <= {sample_q[INDEX_W-1:BLOCK_SHIFT] + 1'b1, BLOCK_SHIFT'(0)};
      end else begin
        sample_q[BLOCK_SHIFT-1:0] <= cut_offset_q[BLOCK_SHIFT-1:0];
      end
    end

    // A channel left inside a block with samples of its epoch correlated in
    // that block (the sample held back at an epoch end) resumes at the first
    // sample of that epoch, or at the block start if the epoch began earlier.
    // Those samples are discarded with the epoch in progress.
    if (state_q == ST_STOP_RESUME && !cut_q && (sample_q[BLOCK_SHIFT-1:0] != '0)) begin
      if ({1'b0, sample_q[BLOCK_SHIFT-1:0]} > held_count_q) begin
        sample_q[BLOCK_SHIFT-1:0] <= sample_q[BLOCK_SHIFT-1:0] - held_count_q[BLOCK_SHIFT-1:0];
      end else begin
        sample_q[BLOCK_SHIFT-1:0] <= '0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign read_valid   = (state_q == ST_START_READ) || (state_q == ST_STOP_READ) ||
      (state_q == ST_SLEW_READ);
  assign read_channel = channel_q;

  // Context of a new channel
  chan_state_t start_state;

  always_comb begin
    start_state                = '0;
    start_state.next_sample    = sample_q;
    start_state.epoch          = epoch_q;
    start_state.period         = PERIOD_W'(start_period);
    start_state.lengthened     = position_q.lengthened;
    start_state.chip           = start_chip;
    start_state.fraction       = cfg_q[WORD_START_FRACTION];
    start_state.pilot          = position_q.pilot;
    start_state.data           = position_q.data;
    start_state.carrier_phase  = cfg_q[WORD_START_CARRIER];
    start_state.carrier_cycles = cfg_q[WORD_START_CYCLES];
    start_state.code_rate      = cfg_q[WORD_START_CODE_RATE];
    start_state.carrier_rate   = cfg_q[WORD_START_CARRIER_RATE];
    start_state.tap_offsets    = taps;
    start_state.flags          = 8'(1) << FLAG_FIRST;
  end

  assign state_write_valid   = (state_q == ST_START_WRITE);
  assign state_write_channel = channel_q;
  assign state_write_data    = start_state;

  assign slew_write_valid   = (state_q == ST_SLEW_WRITE);
  assign slew_write_loop    = slew_loop_q;
  assign slew_write_channel = channel_q;
  assign slew_write_data    = position_q;

  // The request flag and kind are registers of their own, set on the way
  // into the request states, so that the stage request queue does not wait
  // on a state decode.
  logic           request_valid_q;
  stage_request_e request_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      case (state_q)
        ST_START_WRITE: request_valid_q <= state_write_grant;
        ST_STOP_DATA: request_valid_q <= (halt_q == HALT_COMMAND);
        ST_STOP_RECORD: request_valid_q <= record_ready;
        ST_START_REQUEST, ST_STOP_FINAL, ST_STOP_RETIRE: request_valid_q <= !request_grant;
        default: request_valid_q <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      ST_START_WRITE: request_kind_q <= STAGE_NEXT;
      ST_STOP_DATA:   request_kind_q <= STAGE_FINAL;
      ST_STOP_RECORD: request_kind_q <= STAGE_RETIRE;
      default:        ;
    endcase
  end

  assign request_valid   = request_valid_q;
  assign request_kind    = request_kind_q;
  assign request_epoch   = epoch_q;
  assign request_channel = channel_q;

  logic [7:0] halt_reason;

  always_comb begin
    case (halt_q)
      HALT_COMMAND: halt_reason = REASON_COMMAND;
      HALT_OVERRUN: halt_reason = REASON_OVERRUN;
      default:      halt_reason = REASON_TIMEBASE;
    endcase
  end

  assign record_valid = (state_q == ST_CONFIG_RECORD) || (state_q == ST_STOP_RECORD);
  assign record_data = stop_record(
      band_q,
      channel_q,
      (state_q == ST_CONFIG_RECORD) ? REASON_CONFIG : halt_reason,
      epoch_q,
      sample_q
  );

  assign start_done = (state_q == ST_START_DONE) || (state_q == ST_CONFIG_DONE);
  assign start_ok = (state_q == ST_START_DONE);

  assign started = (state_q == ST_START_WRITE) && state_write_grant;
  assign started_channel = channel_q;
  assign started_band = band_q;
  assign started_block = sample_q[INDEX_W-1:BLOCK_SHIFT];
  assign started_mode = cfg_mode;

  assign stopped = ((state_q == ST_STOP_RECORD) || (state_q == ST_CONFIG_RECORD)) && record_ready;
  assign stopped_channel = channel_q;
  assign stopped_reason = (state_q == ST_CONFIG_RECORD) ? REASON_CONFIG : halt_reason;

  assign slewed = (state_q == ST_SLEW_WRITE);
  assign slewed_loop = slew_loop_q;
  assign slewed_channel = channel_q;

endmodule
