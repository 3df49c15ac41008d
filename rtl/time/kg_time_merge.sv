// ============================================================================
// kg_time_merge.sv : measurement records onto the measurement ring
// ============================================================================

module kg_time_merge
  import kg_pkg::*;
  import kg_time_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Timebase restart
    input logic               restart,
    input logic [        7:0] restarts,
    input logic [COUNT_W-1:0] first_count,

    // TIC slots
    input  logic [   TIC_SLOTS-1:0]                   busy,
    input  logic [   TIC_SLOTS-1:0]                   live,
    input  logic [   TIC_SLOTS-1:0][     COUNT_W-1:0] slot_count,
    input  logic [   TIC_SLOTS-1:0][TIC_NUMBER_W-1:0] slot_number,
    input  logic [   TIC_SLOTS-1:0][NUM_CHANNELS-1:0] owed,
    input  logic                                      oldest,
    input  logic [   TIC_SLOTS-1:0]                   done_ready,
    input  logic [   TIC_SLOTS-1:0]                   done_missed,
    input  logic [   TIC_SLOTS-1:0]                   done_aborted,
    input  logic [   TIC_SLOTS-1:0][             7:0] written,
    input  logic [NUM_CHANNELS-1:0][      BAND_W-1:0] band,
    output logic                                      owed_taken,
    output logic [  TIC_SLOT_W-1:0]                   owed_slot,
    output logic [   CHANNEL_W-1:0]                   owed_channel,
    output logic                                      latch_taken,
    output logic [  TIC_SLOT_W-1:0]                   latch_slot,
    output logic                                      done_taken,
    output logic [  TIC_SLOT_W-1:0]                   done_slot,

    // Event tags and PPS records from the ADC clock
    input  logic       event_valid,
    output logic       event_ready,
    input  event_tag_t event_data,
    input  logic       pps_valid,
    output logic       pps_ready,
    input  pps_tag_t   pps_data,

    // Latch records of the engines, and the ring
    kg_if_record.sink   latches,
    kg_if_record.source records,

    // Interrupt sources
    output logic tic_done,
    output logic event_tag,
    output logic pps_edge
);

  localparam int CH_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Latch records
  // ==========================================================================

  // A record is matched to its slot by T a cycle after it arrives. One whose
  // TIC is no longer live, or never was, is dropped.
  logic                               arrived_q;
  tic_latch_record_t                  arrived_data_q;
  logic                               matched_q;
  tic_latch_record_t                  matched_data_q;
  logic                               matched_hit_q;
  logic              [TIC_SLOT_W-1:0] matched_slot_q;
  logic                               matched_leaves;
  logic                               arrived_moves;
  logic              [ TIC_SLOTS-1:0] hit;

  assign arrived_moves = arrived_q && (!matched_q || matched_leaves);
  // Ready from a flop only, so no path runs from the ring back into the engines
  assign latches.ready = rst_n && !arrived_q;

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      hit[slot] = live[slot] && (arrived_data_q.tic_count == slot_count[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= 1'b0;
      matched_q <= 1'b0;
    end else begin
      if (latches.valid && latches.ready) begin
        arrived_q <= 1'b1;
      end else if (arrived_moves) begin
        arrived_q <= 1'b0;
      end
      if (arrived_moves) begin
        matched_q <= 1'b1;
      end else if (matched_leaves) begin
        matched_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (latches.valid && latches.ready) begin
      arrived_data_q <= latches.data;
    end
    if (arrived_moves) begin
      matched_data_q <= arrived_data_q;
      matched_hit_q  <= hit != '0;
      matched_slot_q <= hit[1] ? TIC_SLOT_W'(1) : TIC_SLOT_W'(0);
    end
  end

  // ==========================================================================
  // Owed 'not latched' records
  // ==========================================================================

  // The pick is registered, and dropped for the cycle after a take, so a
  // channel is never picked twice. Both slots are encoded side by side, so
  // the slot choice selects two small results and not a channel vector.
  logic                            pick_valid_q;
  logic [TIC_SLOT_W-1:0]           pick_slot_q;
  logic [ CHANNEL_W-1:0]           pick_channel_q;
  logic [ TIC_SLOTS-1:0]           owed_any;
  logic [ TIC_SLOTS-1:0][CH_W-1:0] owed_first;
  logic [TIC_SLOT_W-1:0]           pick_slot;

  // Lowest set bit, or zero for none, by a tree of pairs. A loop over the
  // bits is mapped to a chain as long as the vector.
  function automatic logic [CH_W-1:0] lowest_set(input logic [(1<<CH_W)-1:0] vector);
    logic [(1<<CH_W)-1:0]           any;
    logic [(1<<CH_W)-1:0][CH_W-1:0] index;

    any   = vector;
    index = '0;
    for (int level = 0; level < CH_W; level++) begin
      for (int node = 0; node < ((1 << CH_W) >> (level + 1)); node++) begin
        index[node] = (!any[2*node] && any[2*node+1]) ? (index[2*node+1] | (CH_W'(1) << level)) :
            index[2*node];
        any[node] = any[2*node] || any[2*node+1];
      end
    end
    return index[0];
  endfunction

  always_comb begin
    for (int slot = 0; slot < TIC_SLOTS; slot++) begin
      owed_any[slot]   = owed[slot] != '0;
      owed_first[slot] = lowest_set((1 << CH_W)'(owed[slot]));
    end
  end

  assign pick_slot = owed_any[oldest] ? oldest : !oldest;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= owed_any[pick_slot] && !owed_taken;
    end
    pick_slot_q    <= pick_slot;
    pick_channel_q <= CHANNEL_W'(owed_first[pick_slot]);
  end

  // ==========================================================================
  // Timebase record
  // ==========================================================================

  // A restart that comes while the previous timebase record waits replaces
  // it. A record already staged toward the ring is withdrawn (see the
  // staging buffer), and the new one follows the TICs its restart aborts.
  logic               timebase_q;
  logic [        7:0] timebase_restarts_q;
  logic [COUNT_W-1:0] timebase_count_q;
  logic               timebase_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase_q <= 1'b0;
    end else if (restart) begin
      timebase_q <= 1'b1;
    end else if (timebase_taken) begin
      timebase_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      timebase_restarts_q <= restarts;
      timebase_count_q    <= first_count;
    end
  end

  // ==========================================================================
  // Choice
  // ==========================================================================

  typedef enum logic [2:0] {
    PICK_NONE     = 3'd0,
    PICK_DONE     = 3'd1,
    PICK_TIMEBASE = 3'd2,
    PICK_EVENT    = 3'd3,
    PICK_PPS      = 3'd4,
    PICK_OWED     = 3'd5,
    PICK_LATCH    = 3'd6
  } pick_e;

  // Completions first, then the timebase record once its restart's aborted
  // TICs are out. Event tags and PPS records go before the bursts of latch
  // records, because their FIFOs are small.
  logic                   out_valid;
  logic  [           1:0] stage_valid_q;
  logic  [  RECORD_W-1:0] out_data;
  logic                   out_free;
  pick_e                  pick;
  logic  [TIC_SLOT_W-1:0] ready_slot;
  logic                   latch_live;

  // A choice made in reset is cleared with the staging registers
  assign out_free   = (stage_valid_q != 2'b11);
  assign ready_slot = done_ready[1] ? TIC_SLOT_W'(1) : TIC_SLOT_W'(0);
  assign latch_live = matched_q && matched_hit_q && live[matched_slot_q];

  // The record is chosen without the restart, which only holds back its
  // write, so the record multiplexer does not wait on it
  pick_e choice;

  always_comb begin
    if (!out_free) begin
      choice = PICK_NONE;
    end else if (done_ready != '0) begin
      choice = PICK_DONE;
    end else if (timebase_q && ((busy & ~live) == '0)) begin
      choice = PICK_TIMEBASE;
    end else if (event_valid) begin
      choice = PICK_EVENT;
    end else if (pps_valid) begin
      choice = PICK_PPS;
    end else if (pick_valid_q) begin
      choice = PICK_OWED;
    end else if (latch_live) begin
      choice = PICK_LATCH;
    end else begin
      choice = PICK_NONE;
    end
  end

  assign pick           = restart ? PICK_NONE : choice;

  assign matched_leaves = matched_q && (!latch_live || pick == PICK_LATCH);
  assign timebase_taken = (pick == PICK_TIMEBASE);
  assign event_ready    = (pick == PICK_EVENT);
  assign pps_ready      = (pick == PICK_PPS);

  assign owed_taken     = (pick == PICK_OWED);
  assign owed_slot      = pick_slot_q;
  assign owed_channel   = pick_channel_q;
  assign latch_taken    = (pick == PICK_LATCH);
  assign latch_slot     = matched_slot_q;
  assign done_taken     = (pick == PICK_DONE);
  assign done_slot      = ready_slot;

  logic              [RECORD_W-1:0] chosen;
  tic_latch_record_t                latch_record;

  always_comb begin
    latch_record            = matched_data_q;
    latch_record.tic_number = slot_number[matched_slot_q];
  end

  always_comb begin
    case (choice)
      PICK_DONE: begin
        chosen = done_record(
          slot_number[ready_slot],
          slot_count[ready_slot],
          done_missed[ready_slot],
          done_aborted[ready_slot],
          written[ready_slot]
        );
      end
      PICK_TIMEBASE: chosen = timebase_record(timebase_restarts_q, timebase_count_q);
      PICK_EVENT:    chosen = event_record(event_data);
      PICK_PPS:      chosen = pps_record(pps_data);
      PICK_OWED: begin
        chosen = not_latched_record(
          band[CH_W'(pick_channel_q)],
          pick_channel_q,
          slot_number[pick_slot_q],
          slot_count[pick_slot_q]
        );
      end
      default:       chosen = latch_record;
    endcase
  end

  // Two records are staged toward the ring, so that the choice never waits
  // on the ring's ready. The record goes out straight from its register,
  // and the read select has copies, each driving a slice of it.
  localparam int SELECT_COPIES = 8;
  localparam int SLICE_W = (RECORD_W + SELECT_COPIES - 1) / SELECT_COPIES;

  logic [              1:0][RECORD_W-1:0] stage_q;
  logic [              1:0]               stage_timebase_q;
  logic                                   write_index_q;
  (* keep = "true" *)
  logic [SELECT_COPIES-1:0]               read_index_q;
  logic                                   push;
  logic                                   pop;
  logic                                   withdraw_head;
  logic                                   withdraw_tail;

  assign push = (pick != PICK_NONE);
  assign pop = out_valid && records.ready;

  // A restart withdraws a staged timebase record that the ring has not
  // taken, at the head even while it is offered. Nothing is pushed in the
  // restart cycle, and at most one timebase record is held, so the two
  // cases exclude each other.
  assign withdraw_head = restart && !pop && stage_valid_q[read_index_q[0]] &&
      stage_timebase_q[read_index_q[0]];
  assign withdraw_tail = restart && stage_valid_q == 2'b11 && stage_timebase_q[!read_index_q[0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      write_index_q <= 1'b0;
      read_index_q  <= '0;
    end else begin
      if (push) begin
        stage_valid_q[write_index_q] <= 1'b1;
        write_index_q                <= !write_index_q;
      end
      if (pop || withdraw_head) begin
        stage_valid_q[read_index_q[0]] <= 1'b0;
        read_index_q                   <= ~read_index_q;
      end
      if (withdraw_tail) begin
        stage_valid_q[!read_index_q[0]] <= 1'b0;
        write_index_q                   <= !read_index_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      stage_timebase_q[write_index_q] <= (choice == PICK_TIMEBASE);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      stage_q[write_index_q] <= chosen;
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < RECORD_W; bit_index++) begin
      out_data[bit_index] = stage_q[read_index_q[bit_index/SLICE_W]][bit_index];
    end
  end

  assign out_valid = rst_n && stage_valid_q[read_index_q[0]];

  assign records.valid = out_valid;
  assign records.data = out_data;

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  logic handed;

  assign handed = out_valid && records.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tic_done  <= 1'b0;
      event_tag <= 1'b0;
      pps_edge  <= 1'b0;
    end else begin
      tic_done  <= handed && (out_data[3:0] == REC_TIC_DONE);
      event_tag <= handed && (out_data[3:0] == REC_EVENT);
      pps_edge  <= handed && (out_data[3:0] == REC_PPS);
    end
  end

endmodule
