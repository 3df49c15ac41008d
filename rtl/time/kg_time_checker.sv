// ============================================================================
// kg_time_checker.sv : assertions at the ports of the time unit
// ============================================================================

module kg_time_checker
  import kg_pkg::*;
  import kg_time_pkg::*;
(
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // ADC clock
    input logic                  pps_out,
    input logic [FRACTION_W-1:0] pps_qerr,
    input logic                  pps_qerr_valid,
    input logic                  command_dst_valid,
    input logic                  pps_produced,
    input logic                  event_wr_ready,
    input logic [    DROP_W-1:0] events_dropped_adc,

    // Core clock
    input logic [          1:0]              tic_pending,
    input logic                              record_restart,
    input logic                              records_valid,
    input logic                              records_ready,
    input logic [ RECORD_W-1:0]              records_data,
    input logic                              latches_valid,
    input logic                              latches_ready,
    input logic [          3:0]              latches_kind,
    input logic [TIC_SLOTS-1:0]              busy,
    input logic [TIC_SLOTS-1:0]              live,
    input logic [TIC_SLOTS-1:0][COUNT_W-1:0] slot_count,
    input logic                              tic_done,
    input logic                              event_tag,
    input logic                              pps_edge
);

  // ==========================================================================
  // Ring handshake
  // ==========================================================================

  logic record_withdrawn_q;

  always_ff @(posedge core_clk) begin
    record_withdrawn_q <= record_restart && records_data[3:0] == REC_TIMEBASE;
  end

  // core_rst_n is in the antecedent because disable iff sees its current
  // value, already high at the last edge of a one-cycle reset, where the
  // sampled valid still comes from before the reset. A timebase record on
  // offer is withdrawn by the restart that replaces it.
  a_record_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    core_rst_n && records_valid && !records_ready |=>
    (records_valid && $stable(
      records_data
  )) || record_withdrawn_q);

  a_record_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    records_valid |-> records_data[3:0] inside {REC_TIC_LATCH, REC_TIC_DONE, REC_EVENT, REC_PPS,
                                                REC_TIMEBASE});

  a_latch_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    latches_valid && latches_ready |-> latches_kind == REC_TIC_LATCH);

  assert property (@(posedge core_clk) !core_rst_n |-> !latches_ready);

  assert property (@(posedge core_clk)
    !core_rst_n |=> !records_valid && !tic_done && !event_tag && !pps_edge);

  // ==========================================================================
  // TIC slots
  // ==========================================================================

  a_pending_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    tic_pending == 2'(busy[0]) + 2'(busy[1]));

  a_live_busy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (live & ~busy) == '0);

  for (genvar slot = 0; slot < TIC_SLOTS; slot++) begin : gen_slot
    a_aligned :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      live[slot] |-> slot_count[slot][TIC_ALIGN-1:0] == '0);
  end

  // Two live TICs are at least the spacing apart, in either order
  logic [COUNT_W-1:0] slot_gap;

  assign slot_gap = (slot_count[1] > slot_count[0]) ? slot_count[1] - slot_count[0] :
      slot_count[0] - slot_count[1];

  a_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    live == '1 |-> slot_gap >= COUNT_W'(TIC_SPACING));

  a_done_record :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) tic_done |-> $past(
      records_valid && records_ready && records_data[3:0] == REC_TIC_DONE
  ));

  // ==========================================================================
  // ADC side
  // ==========================================================================

  a_pps_low_in_reset :
  assert property (@(posedge adc_clk)
    !adc_rst_n |=> !pps_out && !pps_qerr_valid && !command_dst_valid);

  a_pps_rise_valid :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) $rose(
      pps_out
  ) |-> $past(
      pps_qerr_valid
  ));

  // The error of the coming edge changes only at an edge, whose record
  // write follows in the same cycle, or on an arm
  a_qerr_steady :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) pps_qerr_valid && $past(
      pps_qerr_valid
  ) && !pps_produced && !$past(
      command_dst_valid
  ) |-> $stable(
      pps_qerr
  ));

  // The count returns to zero in a reset, which is not a drop
  a_drop_only_when_full :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) $past(
      adc_rst_n
  ) && events_dropped_adc != $past(
      events_dropped_adc
  ) |-> $past(
      !event_wr_ready
  ));

endmodule
