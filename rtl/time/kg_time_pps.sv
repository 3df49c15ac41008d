// ============================================================================
// kg_time_pps.sv : PPS generator on the ADC clock
// ============================================================================

module kg_time_pps
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Receiver count of the newest sample
    input logic [COUNT_W-1:0] count,
    input logic               count_valid,

    // Commands from the core
    input  logic         command_valid,
    input  pps_command_t command,
    output logic         config_wanted,

    // Ports
    output logic                  pps_out,
    output logic [FRACTION_W-1:0] pps_qerr,
    output logic                  pps_qerr_valid,

    // Record FIFO write side
    output logic                  record_valid,
    input  logic                  record_ready,
    output pps_tag_t              record_data,
    output logic     [DROP_W-1:0] dropped
);

  // The ADC clock period is 12.2 ns, so the full-width sums and compares
  // below each take one cycle.

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic                        is_config;
  logic                        is_arm;
  logic                        is_step;
  logic                        is_disarm;
  pps_settings_t               command_settings;
  logic          [COUNT_W-1:0] command_start;
  logic signed   [COUNT_W-1:0] command_step;

  assign is_config        = command_valid && command.config_valid;
  assign is_arm           = command_valid && command.arm;
  assign is_step          = command_valid && command.step;
  assign is_disarm        = command_valid && command.disarm;
  assign command_settings = command.settings;
  assign command_start    = command.start;
  assign command_step     = COUNT_W'($signed(command.step_value));

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // The ideal time t_k is kept as whole counts and a fraction. Its edge is
  // at the first count at or after it.
  pps_settings_t                  settings_q;
  logic                           config_wanted_q;
  logic                           armed_q;
  logic                           settle_q;
  logic          [   COUNT_W-1:0] whole_q;
  logic          [FRACTION_W-1:0] fraction_q;
  logic signed   [   COUNT_W-1:0] deferred_q;

  logic          [   COUNT_W-1:0] edge_count;
  logic signed   [   COUNT_W-1:0] distance;
  logic                           close;
  logic          [          31:0] period_whole;
  logic          [  FRACTION_W:0] fraction_sum;
  logic          [   COUNT_W-1:0] advanced_whole;
  logic                           at_edge;
  logic                           producing;
  logic signed   [   COUNT_W-1:0] edge_step;

  assign edge_count = whole_q + COUNT_W'(fraction_q != '0);
  assign distance = $signed(edge_count - count);
  assign close = (distance < $signed(COUNT_W'(PPS_MARGIN)));
  assign period_whole   = (settings_q.period < 32'(PPS_PERIOD_MIN)) ? 32'(PPS_PERIOD_MIN) :
      settings_q.period;
  assign fraction_sum = {1'b0, fraction_q} + {1'b0, settings_q.fraction};
  assign at_edge = armed_q && !settle_q && count_valid && count_follows(edge_count, count);
  assign producing = at_edge && settings_q.enable && !is_arm && !is_disarm;

  // A step that arrives with its edge close waits for that edge, and joins
  // any step already waiting.
  assign edge_step = deferred_q + (is_step ? command_step : '0);
  assign advanced_whole = whole_q + COUNT_W'(period_whole) + COUNT_W'(fraction_sum[FRACTION_W]) +
      (at_edge ? edge_step : '0);

  logic                         armed_next;
  logic                         settle_next;
  logic        [   COUNT_W-1:0] whole_next;
  logic        [FRACTION_W-1:0] fraction_next;
  logic signed [   COUNT_W-1:0] deferred_next;
  logic                         recheck;

  // An edge moved by an arm or a step is skipped only when it has come
  // closer than the margin, as seen from the next count
  function automatic logic close_next(input logic [COUNT_W-1:0] whole,
                                      input logic [FRACTION_W-1:0] fraction,
                                      input logic [COUNT_W-1:0] newest);
    logic signed [COUNT_W-1:0] lead;
    lead = $signed(whole + COUNT_W'(fraction != '0) - newest - 1'b1);
    return lead < $signed(COUNT_W'(PPS_MARGIN));
  endfunction

  always_comb begin
    recheck       = 1'b0;
    armed_next    = armed_q;
    settle_next   = settle_q;
    whole_next    = whole_q;
    fraction_next = fraction_q;
    deferred_next = deferred_q;

    // A transfer applies its disarm, arm and step in that order, so an arm
    // outranks a disarm and a step moves the schedule that the arm sets.
    if (is_arm) begin
      armed_next    = 1'b1;
      whole_next    = command_start + (is_step ? command_step : '0);
      fraction_next = '0;
      deferred_next = '0;
      recheck       = 1'b1;
    end else if (is_disarm) begin
      armed_next    = 1'b0;
      settle_next   = 1'b0;
      deferred_next = '0;
    end else if (at_edge) begin
      whole_next    = advanced_whole;
      fraction_next = fraction_sum[FRACTION_W-1:0];
      deferred_next = '0;
      recheck       = (edge_step != '0);
    end else if (armed_q && settle_q) begin
      // Skip edges that are too close, one period per cycle
      if (is_step) begin
        whole_next = whole_q + command_step;
      end else if (close) begin
        whole_next    = advanced_whole;
        fraction_next = fraction_sum[FRACTION_W-1:0];
      end else begin
        settle_next = 1'b0;
      end
    end else if (armed_q && is_step) begin
      if (close) begin
        deferred_next = deferred_q + command_step;
      end else begin
        whole_next = whole_q + command_step;
        recheck    = 1'b1;
      end
    end
    if (recheck) begin
      settle_next = close_next(whole_next, fraction_next, count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_q      <= '0;
      config_wanted_q <= 1'b1;
      armed_q         <= 1'b0;
      settle_q        <= 1'b0;
      whole_q         <= '0;
      fraction_q      <= '0;
      deferred_q      <= '0;
    end else begin
      if (is_config) begin
        settings_q      <= command_settings;
        config_wanted_q <= 1'b0;
      end
      armed_q    <= armed_next;
      settle_q   <= settle_next;
      whole_q    <= whole_next;
      fraction_q <= fraction_next;
      deferred_q <= deferred_next;
    end
  end

  assign config_wanted = config_wanted_q;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic [31:0] width_left_q;
  logic        enable_next;

  assign enable_next = is_config ? command_settings.enable : settings_q.enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_out        <= 1'b0;
      width_left_q   <= '0;
      pps_qerr       <= '0;
      pps_qerr_valid <= 1'b0;
    end else begin
      if (!armed_next || !enable_next) begin
        pps_out <= 1'b0;
      end else if (producing) begin
        pps_out      <= 1'b1;
        width_left_q <= (settings_q.width == '0) ? '0 : settings_q.width - 1'b1;
      end else if (pps_out && (width_left_q == '0)) begin
        pps_out <= 1'b0;
      end else if (pps_out) begin
        width_left_q <= width_left_q - 1'b1;
      end
      pps_qerr       <= -fraction_next;
      pps_qerr_valid <= armed_next && enable_next && !settle_next;
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  logic     [EVENT_NUMBER_W-1:0] number_q;
  logic                          record_q;
  pps_tag_t                      record_data_q;
  logic     [        DROP_W-1:0] dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      number_q  <= '0;
      record_q  <= 1'b0;
      dropped_q <= '0;
    end else begin
      record_q <= producing;
      if (producing) begin
        number_q <= number_q + 1'b1;
      end
      if (record_q && !record_ready && (dropped_q != '1)) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (producing) begin
      record_data_q.number <= number_q + 1'b1;
      record_data_q.count  <= edge_count;
      record_data_q.qerr   <= -fraction_q;
    end
  end

  assign record_valid = record_q && record_ready;
  assign record_data  = record_data_q;
  assign dropped      = dropped_q;

endmodule
