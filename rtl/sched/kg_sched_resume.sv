// ============================================================================
// kg_sched_resume.sv : resume points of blocks cut by a restart
// ============================================================================

module kg_sched_resume
  import kg_pkg::*;
#(
    parameter int NUM_CHANNELS = 128,
    parameter int NUM_ENGINES  = 2
) (
    input logic clk,
    input logic rst_n,

    // Engine dumps as the dump queue takes them
    input logic [NUM_ENGINES-1:0]                  dump_taken,
    input logic [NUM_ENGINES-1:0][RECORD_BITS-1:0] dump_data,

    // Committed write-backs and stops
    input logic                            wb_commit,
    input logic [$clog2(NUM_CHANNELS)-1:0] wb_index,
    input logic                            stopped,
    input logic [$clog2(NUM_CHANNELS)-1:0] stopped_index,

    output logic [NUM_CHANNELS-1:0]                cut_q,
    output logic [NUM_CHANNELS-1:0][BLOCK_SHIFT:0] offset_q
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Dumps taken
  // ==========================================================================

  // A dump that has been handed on is written even when a restart drops the
  // write-back of its block. The first sample of the next epoch follows the
  // dump's last sample in that block, or is the first sample of the next
  // block (offset 1,024). Its offset is kept until the write-back commits or
  // the channel stops, so that a stop record can name the epoch after the
  // dump.
  logic         [NUM_ENGINES-1:0]                taken_q;
  logic         [NUM_ENGINES-1:0][     CH_W-1:0] taken_channel_q;
  logic         [NUM_ENGINES-1:0][BLOCK_SHIFT:0] taken_offset_q;

  // Only the channel and the last sample are read
  /* verilator lint_off UNUSEDSIGNAL */
  dump_record_t [NUM_ENGINES-1:0]                record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record = dump_data;

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      taken_channel_q[engine] <= CH_W'(record[engine].header.channel);
      taken_offset_q[engine]  <= {1'b0, record[engine].last_sample[BLOCK_SHIFT-1:0]} + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        taken_q[engine] <= dump_taken[engine] && (record[engine].header.kind == REC_DUMP);
      end
    end
  end

  // ==========================================================================
  // Channel resume points
  // ==========================================================================

  // A write-back commits at the earliest in the cycle after its last dump
  // was taken, so a clear of the same channel comes no earlier than the set
  // and wins over it.
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (taken_q[engine] && taken_channel_q[engine] == CH_W'(channel)) begin
          cut_q[channel]    <= 1'b1;
          offset_q[channel] <= taken_offset_q[engine];
        end
      end
    end
    if (wb_commit) begin
      cut_q[wb_index] <= 1'b0;
    end
    if (stopped) begin
      cut_q[stopped_index] <= 1'b0;
    end
    if (!rst_n) begin
      cut_q <= '0;
    end
  end

endmodule
