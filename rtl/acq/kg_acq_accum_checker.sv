// ============================================================================
// kg_acq_accum_checker.sv : assertions on the accumulator
// ============================================================================

module kg_acq_accum_checker
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [       1:0] state,
    input logic              take,
    input logic              advance,
    input logic              in_valid,
    input logic              in_first,
    input logic              in_last,
    input logic [PAIR_W-1:0] pair_q,
    input logic [PAIR_W-1:0] pair_now,
    input logic [PAIR_W-1:0] pair_last,
    input logic [       1:0] bank_read,
    input logic [       1:0] bank_write,
    input logic              item_valid
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;

  // The odd read-to-write distance keeps the read and the write apart
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    a_bank_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[bank] && bank_write[bank]));
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[0] && bank_read[1]));

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[0] && bank_write[1]));

  // Frames are whole and back to back
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) take && in_last |-> pair_now == pair_last);

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && in_first |-> pair_q == '0 || pair_q == pair_last + 1'b1);

  a_frame_inside :
  assert property (@(posedge clk) disable iff (!rst_n) take && !in_first |-> pair_q <= pair_last);

  // No frame may arrive after the last frame of a job
  a_no_late_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != STATE_IDLE && state != STATE_RUN |-> !in_valid);

  a_items_advance :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> advance);

  c_bin_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) take && in_first && bank_write != '0);

endmodule
