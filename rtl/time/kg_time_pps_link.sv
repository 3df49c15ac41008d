// ============================================================================
// kg_time_pps_link.sv : PPS settings and commands toward the ADC clock
// ============================================================================

module kg_time_pps_link
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input pps_settings_t               settings,
    input logic          [COUNT_W-1:0] start,
    input logic                        arm,
    input logic                        step,
    input logic          [       31:0] step_value,

    // The ADC side has lost its settings, already synchronized
    input logic config_wanted,

    // Handshake source side
    output logic         send_valid,
    input  logic         send_ready,
    output pps_command_t send_data
);

  // ==========================================================================
  // Waiting commands
  // ==========================================================================

  // Settings are sent whenever they differ from the last copy sent, so the
  // ADC side ends with the current values however the writes fall. A core
  // reset leaves a disarm waiting, so the ADC side drops the old schedule.
  pps_settings_t               sent_q;
  logic                        sent_valid_q;
  logic                        disarm_q;
  logic                        arm_q;
  logic          [COUNT_W-1:0] start_q;
  logic                        step_q;
  logic          [       31:0] step_sum_q;
  logic                        settings_due;

  // The commands are taken a cycle late, all together, and the settings
  // test is registered, so that no register-file wire reaches the step sum
  // or the offer load in the cycle it changes.
  logic                        arm_in_q;
  logic          [COUNT_W-1:0] start_in_q;
  logic                        step_in_q;
  logic          [       31:0] step_value_q;
  logic                        settings_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_in_q  <= 1'b0;
      step_in_q <= 1'b0;
    end else begin
      arm_in_q  <= arm;
      step_in_q <= step;
    end
  end

  always_ff @(posedge clk) begin
    start_in_q     <= start;
    step_value_q   <= step_value;
    settings_due_q <= !sent_valid_q || (settings != sent_q) || config_wanted;
  end

  assign settings_due = settings_due_q;

  logic waiting;

  assign waiting = disarm_q || settings_due || arm_q || step_q;

  // ==========================================================================
  // Offer, loaded when the crossing is free
  // ==========================================================================

  // An offer loaded while the crossing is busy would go out stale and hold
  // back later writes by a whole crossing, so it waits for the crossing.

  logic         offer_q;
  pps_command_t offer_data_q;
  logic         load;

  assign load       = waiting && !offer_q && send_ready;
  assign send_valid = offer_q;
  assign send_data  = offer_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (load) begin
      offer_q <= 1'b1;
    end else if (send_ready) begin
      offer_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_data_q.disarm       <= disarm_q;
      offer_data_q.config_valid <= settings_due;
      offer_data_q.settings     <= settings;
      offer_data_q.arm          <= arm_q;
      offer_data_q.start        <= arm_q ? start_q : '0;
      offer_data_q.step         <= step_q;
      offer_data_q.step_value   <= step_sum_q;
    end
  end

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
      disarm_q     <= 1'b1;
      arm_q        <= 1'b0;
      step_q       <= 1'b0;
      step_sum_q   <= '0;
    end else begin
      if (load) begin
        disarm_q <= 1'b0;
      end
      if (load && settings_due) begin
        sent_valid_q <= 1'b1;
      end

      // An arm replaces the schedule, so steps written before it are dropped
      if (arm_in_q) begin
        arm_q  <= 1'b1;
        step_q <= 1'b0;
      end else if (load) begin
        arm_q <= 1'b0;
      end

      if (step_in_q) begin
        step_q     <= 1'b1;
        step_sum_q <= load || !step_q ? step_value_q : step_sum_q + step_value_q;
      end else if (load) begin
        step_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && settings_due) begin
      sent_q <= settings;
    end
    if (arm_in_q) begin
      start_q <= start_in_q;
    end
  end

endmodule
