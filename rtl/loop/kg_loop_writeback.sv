// ============================================================================
// kg_loop_writeback.sv : new loop state, status and stage update
// ============================================================================

module kg_loop_writeback
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input loop_job_t                 job,
    input logic signed [PHASE_W-1:0] phase,

    input logic [ACC_W48-1:0] frequency,
    input logic [ACC_W48-1:0] frequency_rate,
    input logic [ACC_W48-1:0] code,
    input logic [       31:0] carrier_rate,
    input logic [       31:0] code_rate,

    input logic [      15:0] lock_metric,
    input logic              phase_lock,
    input logic [       5:0] window_count,
    input logic [       4:0] window_shift,
    input logic [SUM2_W-1:0] sum2,
    input logic [SUM4_W-1:0] sum4,
    input logic              close,

    input logic [        7:0] tong_count,
    input logic               detected,
    input logic [        7:0] early_count,
    input logic [        7:0] late_count,
    input logic [EPOCH_W-1:0] hold_epoch,
    input logic               hold_valid,
    input logic               slew_valid,
    input logic [       31:0] slew_value,
    input logic               switch_tracking,

    output logic          state_write,
    output loop_state_t   state,
    output loop_status_t  status,
    output logic          stage_write,
    output chan_update_t  update,
    output logic          window_close,
    output window_close_t window
);

  logic tracking;
  logic dump;

  assign dump     = job.op == OP_DUMP;
  assign tracking = dump && job.mode == LOOP_TRACKING;

  // ==========================================================================
  // State and status
  // ==========================================================================

  always_comb begin
    state                = job.state;
    status               = job.status;
    state_write          = 1'b1;

    state.frequency      = frequency;
    state.frequency_rate = frequency_rate;
    state.code           = code;

    case (job.op)
      OP_DUMP: begin
        state.phase        = phase;
        state.phase_valid  = 1'b1;
        state.lock_metric  = lock_metric;
        state.mode_valid   = 1'b1;
        state.last_mode    = job.mode;
        state.tong_count   = tong_count;
        state.detected     = detected;
        state.early_count  = early_count;
        state.late_count   = late_count;
        state.hold_epoch   = hold_epoch;
        state.hold_valid   = hold_valid;
        state.window_shift = window_shift;
        if (close) begin
          state.window_count = '0;
          state.sum2         = '0;
          state.sum4         = '0;
        end else begin
          state.window_count = window_count;
          state.sum2         = sum2;
          state.sum4         = sum4;
        end
        status.phase_lock = phase_lock;
      end
      OP_START: begin
        state.phase_valid    = 1'b0;
        state.phase          = '0;
        state.lock_metric    = LOCK_METRIC_START;
        state.mode_valid     = 1'b0;
        state.last_mode      = LOOP_OPEN;
        state.tong_count     = job.cfg.tong[7:0];
        state.detected       = 1'b0;
        state.early_count    = '0;
        state.late_count     = '0;
        state.hold_epoch     = '0;
        state.hold_valid     = 1'b0;
        state.very_early     = job.cfg.very_early;
        state.very_late      = job.cfg.very_late;
        state.window_count   = '0;
        state.window_shift   = '0;
        state.sum2           = '0;
        state.sum4           = '0;
        state.data_enable    = job.cfg.data_enable;
        state.aiding         = job.cfg.aiding;
        state.tong           = job.cfg.tong;
        state.tong_threshold = job.cfg.tong_threshold;
        state.bump_limit     = job.cfg.bump_limit;
        status               = '0;
        status.bandwidth     = job.cfg.bandwidth;
      end
      OP_TAPS: begin
        state.very_early = job.payload_low[15:0];
        state.very_late  = job.payload_high[31:16];
      end
      OP_BANDWIDTH: begin
        status.bandwidth = job.payload_low[3:0];
      end
      OP_STOP: begin
        status.phase_lock = 1'b0;
        status.cn0_lock   = 1'b0;
      end
      OP_CARRIER, OP_CODE: begin
      end
      default: begin
        state_write = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // Stage update
  // ==========================================================================

  always_comb begin
    stage_write = dump && (job.mode == LOOP_TRACKING || job.mode == LOOP_TONG);
    update      = '0;
    if (tracking || slew_valid || switch_tracking) begin
      update.valid = 1'b1;
      update.epoch = job.epoch + EPOCH_W'(2);
    end
    if (tracking) begin
      update.carrier_rate_valid = 1'b1;
      update.carrier_rate       = carrier_rate;
      update.code_rate_valid    = 1'b1;
      update.code_rate          = code_rate;
    end
    if (slew_valid) begin
      update.slew_valid = 1'b1;
      update.slew_value = slew_value;
    end
    if (switch_tracking) begin
      update.loop_mode_valid = 1'b1;
      update.loop_mode       = LOOP_TRACKING;
    end
  end

  // ==========================================================================
  // Window close
  // ==========================================================================

  assign window_close        = dump && close;
  assign window.channel      = job.channel;
  assign window.band         = job.band;
  assign window.sample_count = job.sample_count;
  assign window.sum2         = sum2;
  assign window.sum4         = sum4;
  assign window.thresholds   = job.coef[COEF_THRESHOLDS];
  assign window.bandwidth    = job.status.bandwidth;

endmodule
