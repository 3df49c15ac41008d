// ============================================================================
// kg_sched_merge.sv : command and loop stage merge
// ============================================================================

module kg_sched_merge
  import kg_pkg::*;
  import kg_sched_pkg::*;
(
    // The positioned slew fields of a staged update are left zero by their
    // writers and taken from the slew RAMs, so those bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_update_t   command,
    input  chan_update_t   loop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slew_position_t slew_command,
    input  slew_position_t slew_loop,
    input  logic           loop_ok,
    output chan_update_t   merged
);

  // Command fields win, and loop fields count only when the mode in force
  // after the epoch's commands is tracking or Tong.
  logic loop_used;

  always_comb begin
    logic command_ok;

    command_ok = command.valid;
    loop_used = 1'b0;

    merged = '0;
    merged.valid = command_ok || loop_ok;
    merged.epoch = command_ok ? command.epoch : (loop_ok ? loop.epoch : command.epoch);

    if (command_ok && command.code_rate_valid) begin
      merged.code_rate_valid = 1'b1;
      merged.code_rate       = command.code_rate;
    end else if (loop_ok && loop.code_rate_valid) begin
      merged.code_rate_valid = 1'b1;
      merged.code_rate       = loop.code_rate;
      loop_used              = 1'b1;
    end

    if (command_ok && command.carrier_rate_valid) begin
      merged.carrier_rate_valid = 1'b1;
      merged.carrier_rate       = command.carrier_rate;
    end else if (loop_ok && loop.carrier_rate_valid) begin
      merged.carrier_rate_valid = 1'b1;
      merged.carrier_rate       = loop.carrier_rate;
      loop_used                 = 1'b1;
    end

    if (command_ok && command.taps_valid) begin
      merged.taps_valid  = 1'b1;
      merged.tap_offsets = command.tap_offsets;
    end else if (loop_ok && loop.taps_valid) begin
      merged.taps_valid  = 1'b1;
      merged.tap_offsets = loop.tap_offsets;
    end

    if (command_ok && command.slew_valid) begin
      merged.slew_valid      = 1'b1;
      merged.slew_value      = command.slew_value;
      merged.slew_fraction   = slew_command.fraction;
      merged.slew_chip       = slew_command.chip;
      merged.slew_period     = slew_command.period;
      merged.slew_lengthened = slew_command.lengthened;
      merged.slew_pilot      = slew_command.pilot;
      merged.slew_data       = slew_command.data;
    end else if (loop_ok && loop.slew_valid) begin
      merged.slew_valid      = 1'b1;
      merged.slew_value      = loop.slew_value;
      merged.slew_fraction   = slew_loop.fraction;
      merged.slew_chip       = slew_loop.chip;
      merged.slew_period     = slew_loop.period;
      merged.slew_lengthened = slew_loop.lengthened;
      merged.slew_pilot      = slew_loop.pilot;
      merged.slew_data       = slew_loop.data;
    end

    merged.stop = command_ok && command.stop;

    if (command_ok && command.loop_mode_valid) begin
      merged.loop_mode_valid = 1'b1;
      merged.loop_mode       = command.loop_mode;
    end else if (loop_ok && loop.loop_mode_valid) begin
      merged.loop_mode_valid = 1'b1;
      merged.loop_mode       = loop.loop_mode;
    end

    if (command_ok && command.bandwidth_valid) begin
      merged.bandwidth_valid = 1'b1;
      merged.bandwidth       = command.bandwidth;
    end else if (loop_ok && loop.bandwidth_valid) begin
      merged.bandwidth_valid = 1'b1;
      merged.bandwidth       = loop.bandwidth;
    end

    merged.loop_valid = loop_used;
  end

endmodule
