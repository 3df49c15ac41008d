// ============================================================================
// kg_cmdq_flags.sv : channel flags of the command queue
// ============================================================================

module kg_cmdq_flags
  import kg_cmdq_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                                    write,
    input flag_update_t                            update,
    input logic         [$clog2(NUM_CHANNELS)-1:0] channel,

    // Channel-stop record queued
    input logic                            stop,
    input logic [$clog2(NUM_CHANNELS)-1:0] stop_channel,

    output logic                    write_q,
    output logic [NUM_CHANNELS-1:0] busy_q,          // START queued, or active and not stopped
    output logic [NUM_CHANNELS-1:0] active_q,        // START applied, commands not yet retired
    output logic [NUM_CHANNELS-1:0] staged_known_q,  // staged_epoch of the record is valid
    output logic [NUM_CHANNELS-1:0] nonempty_q
);

  flag_update_t                            update_q;
  logic         [$clog2(NUM_CHANNELS)-1:0] channel_q;
  logic                                    stop_q;
  logic         [$clog2(NUM_CHANNELS)-1:0] stop_channel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q        <= 1'b0;
      update_q       <= '0;
      channel_q      <= '0;
      stop_q         <= 1'b0;
      stop_channel_q <= '0;
    end else begin
      write_q <= write;
      if (write) begin
        update_q  <= update;
        channel_q <= channel;
      end
      stop_q <= stop;
      if (stop) begin
        stop_channel_q <= stop_channel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q         <= '0;
      active_q       <= '0;
      staged_known_q <= '0;
      nonempty_q     <= '0;
    end else begin
      // A stopped channel stays active until its commands are retired
      if (stop_q) busy_q[stop_channel_q] <= 1'b0;
      if (write_q) begin
        if (update_q.set_busy) busy_q[channel_q] <= 1'b1;
        if (update_q.clear_busy) busy_q[channel_q] <= 1'b0;
        if (update_q.set_active) active_q[channel_q] <= 1'b1;
        if (update_q.clear_active) active_q[channel_q] <= 1'b0;
        if (update_q.set_known) staged_known_q[channel_q] <= 1'b1;
        if (update_q.clear_known) staged_known_q[channel_q] <= 1'b0;
        if (update_q.write_nonempty) nonempty_q[channel_q] <= update_q.nonempty;
      end
    end
  end

endmodule
