// ============================================================================
// kg_corr_output.sv : dump and TIC records, and the write-back
// ============================================================================

module kg_corr_output
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int RECORD_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    kg_if_record.source    dumps,
    kg_if_writeback.engine writeback,

    // Slots
    input slot_state_e [SLOTS-1:0]                slot_state_q,
    input logic        [SLOTS-1:0][CHANNEL_W-1:0] slot_channel_q,
    input chan_cfg_t   [SLOTS-1:0]                slot_cfg_q,
    input logic        [SLOTS-1:0][  INDEX_W-1:0] slot_tic_sample_q,
    input logic        [SLOTS-1:0]                slot_bad,

    // Pipeline ends
    input logic                              state_valid,
    input pass_t                             state_pass,
    input phase_t                            state_phase,
    input logic                              early_valid,
    input pass_t                             early_pass,
    input logic   [TAPS-1:0][1:0][ACC_W-1:0] early_accumulators,
    input logic                              final_valid,
    input pass_t                             final_pass,
    input logic   [TAPS-1:0][1:0][ACC_W-1:0] accumulators,

    // Fields settled by the sequencer
    input logic             [SLOTS-1:0][       EPOCH_W-1:0] dump_epoch,
    input logic             [SLOTS-1:0][SAMPLE_COUNT_W-1:0] dump_count,
    input logic             [SLOTS-1:0][              39:0] dump_last,
    input logic             [SLOTS-1:0][               7:0] dump_flags,
    input logic             [SLOTS-1:0][       EPOCH_W-1:0] tic_epoch,
    input logic             [SLOTS-1:0][              31:0] tic_code_rate,
    input logic             [SLOTS-1:0][              31:0] tic_carrier_rate,
    input logic             [SLOTS-1:0]                     tic_latched,
    input logic             [SLOTS-1:0]                     boundary_seen,
    input result_t          [SLOTS-1:0]                     result,
    input logic             [SLOTS-1:0]                     result_used,
    input logic             [SLOTS-1:0]                     result_stopped,
    input component_state_t [SLOTS-1:0]                     result_pilot_q,
    input component_state_t [SLOTS-1:0]                     result_data_q,

    output logic             record_pop,
    output logic [SLOTS-1:0] drained,
    output logic [SLOTS-1:0] written
);

  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic [SLOTS-1:0][TAPS-1:0][1:0][ACC_W-1:0] result_accumulators_q;

  // ==========================================================================
  // TIC and write-back phases
  // ==========================================================================

  // Taken at stage D
  phase_t [SLOTS-1:0] tic_phase_q;
  phase_t [SLOTS-1:0] result_phase_q;

  always_ff @(posedge clk) begin
    if (state_valid && (state_pass.op == OP_CAPTURE)) begin
      tic_phase_q[state_pass.slot] <= state_phase;
    end
    if (state_valid && (state_pass.op == OP_END)) begin
      result_phase_q[state_pass.slot] <= state_phase;
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  function automatic logic [RECORD_W-1:0] dump_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel, input logic [7:0] flags,
      input logic [EPOCH_W-1:0] epoch, input logic [SAMPLE_COUNT_W-1:0] samples,
      input logic [39:0] last, input logic [TAPS-1:0][1:0][ACC_W-1:0] sums);
    dump_record_t record;
    record                = '0;
    record.header.kind    = REC_DUMP;
    record.header.band    = band;
    record.header.channel = channel;
    record.flags          = dump_flags_t'(flags);
    record.epoch          = epoch;
    record.sample_count   = samples;
    record.last_sample    = last;
    record.sums           = sums;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] tic_record(
      input logic [BAND_W-1:0] band, input logic [CHANNEL_W-1:0] channel,
      input logic [COUNT_W-1:0] tic_count, input logic [EPOCH_W-1:0] epoch,
      input logic [PERIOD_W-1:0] period, input logic [CODE_LENGTH_W-1:0] chip,
      input logic [SECONDARY_W-1:0] secondary, input logic [CHIP_FRAC_W-1:0] fraction,
      input logic [31:0] carrier_phase, input logic [31:0] carrier_cycles,
      input logic [31:0] code_rate, input logic [31:0] carrier_rate);
    tic_latch_record_t record;
    record                = '0;
    record.header.kind    = REC_TIC_LATCH;
    record.header.band    = band;
    record.header.channel = channel;
    record.tic_count      = tic_count;
    record.epoch          = epoch;
    record.period         = period;
    record.chip           = chip;
    record.secondary      = secondary;
    record.fraction       = fraction;
    record.carrier_phase  = carrier_phase;
    record.carrier_cycles = carrier_cycles;
    record.code_rate      = code_rate;
    record.carrier_rate   = carrier_rate;
    return record;
  endfunction

  // Records enter the queue from stage I, a stage ahead of the job end in
  // stage K. A dump at the end of a job is then offered in the cycle that the
  // job drains and can be taken in that cycle, which lets the write-back
  // leave a cycle sooner.
  logic                      record_push;
  logic [      RECORD_W-1:0] record_data;
  // Record passes take their entry when they are issued, so the queue
  // always has room when they arrive.
  logic                      unused_push_ready;
  logic [RECORD_COUNT_W-1:0] record_count;
  logic                      record_slot;
  logic                      final_slot;
  logic [        BAND_W-1:0] record_band;
  logic [       COUNT_W-1:0] record_tic_count;

  assign record_slot = early_pass.slot;
  assign final_slot = final_pass.slot;
  assign record_band = slot_cfg_q[record_slot].band;
  assign record_tic_count = slot_tic_sample_q[record_slot] << decim_shift(band_e'(record_band));

  assign record_push = early_valid && ((early_pass.op == OP_CAPTURE) ||
      (((early_pass.op == OP_BOUNDARY) || (early_pass.op == OP_LANES)) && early_pass.dump));
  assign record_data = (early_pass.op == OP_CAPTURE) ? tic_record(
      record_band,
      slot_channel_q[record_slot],
      record_tic_count,
      tic_epoch[record_slot],
      tic_phase_q[record_slot].period,
      tic_phase_q[record_slot].chip,
      tic_phase_q[record_slot].pilot_secondary,
      tic_phase_q[record_slot].fraction,
      tic_phase_q[record_slot].carrier_phase,
      tic_phase_q[record_slot].carrier_cycles,
      tic_code_rate[record_slot],
      tic_carrier_rate[record_slot]
  ) : dump_record(
      record_band,
      slot_channel_q[record_slot],
      dump_flags[record_slot],
      dump_epoch[record_slot],
      dump_count[record_slot],
      dump_last[record_slot],
      early_accumulators
  );

  kg_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) records (
      .clk     (clk),
      .rst_n   (rst_n && !clear),
      .wr_valid(record_push),
      .wr_ready(unused_push_ready),
      .wr_data (record_data),
      .rd_valid(dumps.valid),
      .rd_ready(dumps.ready),
      .rd_data (dumps.data),
      .count   (record_count)
  );

  assign record_pop = dumps.valid && dumps.ready;

  // ==========================================================================
  // Write-back
  // ==========================================================================

  // A write-back leaves after the records that entered the queue before its
  // job ended, and write-backs leave in job order. A record taken in the
  // drain cycle is not counted. The count is a register, so the write-back
  // is offered no sooner than the cycle after its last record is taken.
  logic [SLOTS-1:0][RECORD_COUNT_W-1:0] records_ahead_q;
  logic                                 write_slot_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_drain
    assign drained[slot] = final_valid && (final_pass.op == OP_END) && (final_slot == 1'(slot));
    assign written[slot] = writeback.valid && writeback.ready && (write_slot_q == 1'(slot));
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (drained[slot]) begin
        records_ahead_q[slot] <= record_count - RECORD_COUNT_W'(record_pop);
      end else if (record_pop && (records_ahead_q[slot] != '0)) begin
        records_ahead_q[slot] <= records_ahead_q[slot] - 1'b1;
      end
    end
    if (final_valid && (final_pass.op == OP_END)) begin
      result_accumulators_q[final_slot] <= accumulators;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_slot_q <= 1'b0;
    end else if (writeback.valid && writeback.ready) begin
      write_slot_q <= !write_slot_q;
    end
  end

  assign writeback.valid       = rst_n && !clear && (slot_state_q[write_slot_q] == SLOT_WRITE) &&
      (records_ahead_q[write_slot_q] == '0);
  assign writeback.channel = slot_channel_q[write_slot_q];
  assign writeback.state = '{
          next_sample: result[write_slot_q].next_sample,
          started: 1'b1,
          epoch: result[write_slot_q].epoch,
          period: result_phase_q[write_slot_q].period,
          lengthened: result[write_slot_q].lengthened,
          chip: result_phase_q[write_slot_q].chip,
          fraction: result_phase_q[write_slot_q].fraction,
          pilot: result_pilot_q[write_slot_q],
          data: result_data_q[write_slot_q],
          carrier_phase: result_phase_q[write_slot_q].carrier_phase,
          carrier_cycles: result_phase_q[write_slot_q].carrier_cycles,
          code_rate: result[write_slot_q].code_rate,
          carrier_rate: result[write_slot_q].carrier_rate,
          tap_offsets: result[write_slot_q].tap_offsets,
          accumulators: result_accumulators_q[write_slot_q],
          sample_count: result[write_slot_q].sample_count,
          flags: result[write_slot_q].flags
      };
  assign writeback.boundary = boundary_seen[write_slot_q];
  assign writeback.update_used = result_used[write_slot_q];
  assign writeback.stopped = result_stopped[write_slot_q];
  assign writeback.overrun = slot_bad[write_slot_q];
  assign writeback.tic_latched = tic_latched[write_slot_q];


  logic unused_fields;
  assign unused_fields = ^{state_pass, final_pass, early_pass, tic_phase_q};

endmodule
