// ============================================================================
// kg_replica.sv : replica generator with running and slewed job windows
// ============================================================================

module kg_replica
  import kg_pkg::*;
  import kg_corr_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                 load,
    input logic                                 load_slot,
    input chan_cfg_t                            load_cfg,
    input logic             [CODE_LENGTH_W-1:0] load_chip,
    input component_state_t                     load_pilot,
    input component_state_t                     load_data,

    input logic                                 load_slewed,
    input logic             [CODE_LENGTH_W-1:0] slewed_chip,
    input component_state_t                     slewed_pilot,
    input component_state_t                     slewed_data,

    output logic [SLOTS-1:0]                               ready,
    output logic [SLOTS-1:0][SECONDARY_W-1:0]              prompt_pilot_secondary,
    output logic [SLOTS-1:0][SECONDARY_W-1:0]              prompt_data_secondary,
    output logic [SLOTS-1:0][SECONDARY_W-1:0]              slewed_pilot_secondary,
    output logic [SLOTS-1:0][SECONDARY_W-1:0]              slewed_data_secondary,
    output logic [SLOTS-1:0][    WINDOWS-1:0][CHIPS_W-1:0] chips_available,

    output component_state_t [SLOTS-1:0] tail_pilot,
    output component_state_t [SLOTS-1:0] tail_data,

    input logic                                              pass_valid,
    input logic                                              pass_slot,
    input logic                                              pass_slew,
    input logic        [  ADVANCE_W-1:0]                     pass_advance,
    input logic        [  NUM_LANES-1:0]                     lane_enable,
    input logic        [  NUM_LANES-1:0][WINDOW_INDEX_W-1:0] lane_index,
    input logic        [  NUM_LANES-1:0][               7:0] lane_fraction,
    input logic        [  NUM_LANES-1:0][  SUBCARRIER_W-1:0] lane_subcarrier,
    input logic        [TAP_OFFSETS-1:0][  TAP_OFFSET_W-1:0] tap_offsets,
    input modulation_e                                       modulation,
    input logic                                              data_enable,

    output logic [NUM_LANES-1:0][TAPS-1:0][REPLICA_W-1:0] replica,

    kg_if_codemem.client codemem
);

  localparam int FETCHES = 4;  // requesters of one window
  localparam int REQUESTERS = FETCHES * WINDOWS * SLOTS;
  localparam int REQUESTER_W = $clog2(REQUESTERS);
  localparam int ROUTE_DEPTH = 16;
  localparam int ROUTE_W = $clog2(ROUTE_DEPTH);

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  // Tap order VE, E, P, L, VL, DP. The offsets come as VE, E, L, VL.
  localparam logic [TAPS-1:0][2:0] TAP_OFFSET_INDEX = {3'd0, 3'd3, 3'd2, 3'd0, 3'd1, 3'd0};
  localparam logic [TAPS-1:0] TAP_HAS_OFFSET = 6'b011011;

  // The window index and subcarrier signs of every tap are registered
  // before the window is read. The window moves one cycle later with them,
  // so each pass still reads the window at its own base. The move is kept
  // one-hot, because it selects wide shifts in every source. A slewed pass
  // switches its slot to the slewed window, which it reads first.
  logic                                                         stage_slot_q;
  logic                                                         stage_window_q;
  modulation_e                                                  stage_modulation_q;
  logic        [NUM_LANES-1:0][   TAPS-1:0][WINDOW_INDEX_W-1:0] stage_index_q;
  logic        [NUM_LANES-1:0][   TAPS-1:0]                     stage_sc1_q;
  logic        [NUM_LANES-1:0][   TAPS-1:0]                     stage_sc6_q;
  logic        [NUM_LANES-1:0][   TAPS-1:0]                     stage_zero_q;
  logic        [    SLOTS-1:0][WINDOWS-1:0][        SHIFTS-1:0] window_advance_q;
  logic        [    SLOTS-1:0]                                  active_q;
  logic        [    SLOTS-1:0]                                  slewed_used_q;
  logic                                                         pass_window;

  assign pass_window = pass_slew || active_q[pass_slot];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      window_advance_q <= {(SLOTS * WINDOWS) {SHIFTS'(1)}};
      active_q         <= '0;
      slewed_used_q    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int window = 0; window < WINDOWS; window++) begin
          window_advance_q[slot][window] <= (pass_valid && (pass_slot == 1'(slot)) &&
              (pass_window == 1'(window))) ? (SHIFTS'(1) << pass_advance) : SHIFTS'(1);
        end
        if (load && (load_slot == 1'(slot))) begin
          active_q[slot]      <= 1'b0;
          slewed_used_q[slot] <= load_slewed;
        end else if (pass_valid && pass_slew && (pass_slot == 1'(slot))) begin
          active_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_slot_q       <= pass_slot;
    stage_window_q     <= pass_window;
    stage_modulation_q <= modulation;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        logic signed [TAP_OFFSET_W-1:0] offset;
        logic signed [             4:0] whole;
        logic        [             7:0] part;
        logic        [             1:0] phase_top;
        logic        [             8:0] twelve_part;

        offset      = TAP_HAS_OFFSET[tap] ? tap_offsets[TAP_OFFSET_INDEX[tap]] : '0;
        whole       = 5'(offset >>> 8);
        part        = offset[7:0];
        phase_top   = 2'(({1'b0, lane_fraction[lane]} + {1'b0, part}) >> 7);
        twelve_part = 9'({part, 3'b000} + {1'b0, part, 2'b00});

        stage_index_q[lane][tap] <= lane_index[lane] + WINDOW_INDEX_W'(whole) +
            WINDOW_INDEX_W'(phase_top[1]);
        stage_sc1_q[lane][tap] <= phase_top[0];
        stage_sc6_q[lane][tap] <= 1'((lane_subcarrier[lane] + twelve_part) >> 8);
        stage_zero_q[lane][tap] <= !lane_enable[lane] || ((tap == int'(TAP_DP)) && !data_enable);
      end
    end
  end

  // ==========================================================================
  // Windows
  // ==========================================================================

  // Window 0 starts at the context position and window 1 at the slewed
  // tail. The slewed window is loaded only for a job with a slew. A job is
  // ready once its windows are full and each memory source has nearly a
  // full queue, so that a primary wrap early in the job finds the margin
  // of the steady state.
  logic [SLOTS-1:0][WINDOWS-1:0][WINDOW_CHIPS-1:0] pilot_window;
  logic [SLOTS-1:0][WINDOWS-1:0][WINDOW_CHIPS-1:0] data_window;
  logic [SLOTS-1:0][WINDOWS-1:0] window_ready;
  logic [SLOTS-1:0][WINDOWS-1:0][SECONDARY_W-1:0] pilot_secondary;
  logic [SLOTS-1:0][WINDOWS-1:0][SECONDARY_W-1:0] data_secondary;
  component_state_t [SLOTS-1:0][WINDOWS-1:0] window_tail_pilot;
  component_state_t [SLOTS-1:0][WINDOWS-1:0] window_tail_data;
  logic [SLOTS-1:0][WINDOWS-1:0][FETCHES-1:0] fetch_valid;
  logic [SLOTS-1:0][WINDOWS-1:0][FETCHES-1:0] fetch_ready;
  logic [SLOTS-1:0][WINDOWS-1:0][FETCHES-1:0][CODEMEM_ADDR_W-1:0] fetch_addr;
  logic [SLOTS-1:0][WINDOWS-1:0][FETCHES-1:0] fetch_rsp_valid;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    for (genvar window = 0; window < WINDOWS; window++) begin : gen_window
      logic window_load;

      assign window_load = load && (load_slot == 1'(slot)) && ((window == 0) || load_slewed);

      kg_replica_window window_inst (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .clear                 (clear),
          .load                  (window_load),
          .load_cfg              (load_cfg),
          .load_chip             ((window == 0) ? load_chip : slewed_chip),
          .load_pilot            ((window == 0) ? load_pilot : slewed_pilot),
          .load_data             ((window == 0) ? load_data : slewed_data),
          .ready                 (window_ready[slot][window]),
          .prompt_pilot_secondary(pilot_secondary[slot][window]),
          .prompt_data_secondary (data_secondary[slot][window]),
          .advance               (window_advance_q[slot][window]),
          .pilot_window          (pilot_window[slot][window]),
          .data_window           (data_window[slot][window]),
          .chips_available       (chips_available[slot][window]),
          .tail_pilot            (window_tail_pilot[slot][window]),
          .tail_data             (window_tail_data[slot][window]),
          .fetch_valid           (fetch_valid[slot][window]),
          .fetch_ready           (fetch_ready[slot][window]),
          .fetch_addr            (fetch_addr[slot][window]),
          .fetch_rsp_valid       (fetch_rsp_valid[slot][window]),
          .fetch_rsp_data        (codemem.rsp_rdata)
      );
    end

    assign ready[slot] = window_ready[slot][0] &&
        (chips_available[slot][0] >= CHIPS_W'(MEMORY_CHIPS_START)) && (!slewed_used_q[slot] ||
        (window_ready[slot][1] && (chips_available[slot][1] >= CHIPS_W'(MEMORY_CHIPS_START))));
    assign prompt_pilot_secondary[slot] = pilot_secondary[slot][0];
    assign prompt_data_secondary[slot] = data_secondary[slot][0];
    assign slewed_pilot_secondary[slot] = pilot_secondary[slot][1];
    assign slewed_data_secondary[slot] = data_secondary[slot][1];
    assign tail_pilot[slot] = window_tail_pilot[slot][active_q[slot]];
    assign tail_data[slot] = window_tail_data[slot][active_q[slot]];
  end

  // ==========================================================================
  // Code-memory requests
  // ==========================================================================

  // Fixed priority by requester index, with the slot of the last pass ahead
  // of the other. The fill of the next job then cannot hold back the running
  // window at a primary wrap. Every requester keeps at most two reads open,
  // so none waits long.
  localparam int SLOT_REQUESTERS = FETCHES * WINDOWS;
  localparam int SLOT_REQUESTER_W = $clog2(SLOT_REQUESTERS);

  logic                                         priority_slot_q;
  logic [      SLOTS-1:0]                       slot_requesting;
  logic [      SLOTS-1:0][ SLOT_REQUESTERS-1:0] slot_first;
  logic [      SLOTS-1:0][SLOT_REQUESTER_W-1:0] slot_first_index;
  logic                                         chosen_slot;
  logic                                         request_open;
  logic [ REQUESTERS-1:0]                       request_valid;
  logic [ REQUESTERS-1:0][  CODEMEM_ADDR_W-1:0] request_addr;
  logic [ REQUESTERS-1:0]                       grant;
  logic [REQUESTER_W-1:0]                       grant_index;
  logic [ REQUESTERS-1:0]                       response_valid;
  logic                                         route_full;
  logic [ROUTE_DEPTH-1:0][     REQUESTER_W-1:0] route_q;
  logic [    ROUTE_W-1:0]                       route_write_q;
  logic [    ROUTE_W-1:0]                       route_read_q;
  logic [      ROUTE_W:0]                       route_count_q;
  logic                                         issued;

  assign request_valid = fetch_valid;
  assign request_addr  = fetch_addr;
  assign route_full    = (route_count_q == (ROUTE_W + 1)'(ROUTE_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      priority_slot_q <= 1'b0;
    end else if (pass_valid) begin
      priority_slot_q <= pass_slot;
    end
  end

  // Each slot finds its first requester while the slot is chosen, and the
  // memory request is raised from any requester at all, so neither waits
  // for the other. A restart blocks the request here and not at the
  // requesters, which keeps it off the address select.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_requesting[slot]  = |request_valid[slot*SLOT_REQUESTERS+:SLOT_REQUESTERS];
      slot_first[slot]       = '0;
      slot_first_index[slot] = '0;
      for (int requester = SLOT_REQUESTERS - 1; requester >= 0; requester--) begin
        if (request_valid[slot*SLOT_REQUESTERS+requester]) begin
          slot_first[slot]            = '0;
          slot_first[slot][requester] = 1'b1;
          slot_first_index[slot]      = SLOT_REQUESTER_W'(requester);
        end
      end
    end

    chosen_slot = priority_slot_q;
    if (!slot_requesting[priority_slot_q]) begin
      chosen_slot = !priority_slot_q;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      grant[slot*SLOT_REQUESTERS+:SLOT_REQUESTERS] =
          (chosen_slot == 1'(slot)) ? slot_first[slot] : '0;
    end
    grant_index  = {chosen_slot, slot_first_index[chosen_slot]};
    request_open = 1'b1;
    if (route_full || !rst_n) begin
      grant        = '0;
      request_open = 1'b0;
    end
  end

  assign codemem.req_valid = request_open && !clear && (request_valid != '0);
  assign codemem.req_write = 1'b0;
  assign codemem.req_addr  = request_addr[grant_index];
  assign codemem.req_wdata = '0;
  assign issued            = codemem.req_valid && codemem.req_ready;
  assign fetch_ready       = issued ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_write_q <= '0;
      route_read_q  <= '0;
      route_count_q <= '0;
    end else begin
      if (issued) begin
        route_write_q <= route_write_q + 1'b1;
      end
      if (codemem.rsp_valid) begin
        route_read_q <= route_read_q + 1'b1;
      end
      route_count_q <= route_count_q + (ROUTE_W + 1)'(issued) - (ROUTE_W + 1)'(codemem.rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issued) begin
      route_q[route_write_q] <= grant_index;
    end
  end

  always_comb begin
    response_valid = '0;
    if (codemem.rsp_valid) begin
      response_valid[route_q[route_read_q]] = 1'b1;
    end
  end

  assign fetch_rsp_valid = response_valid;

  // ==========================================================================
  // Tap replicas
  // ==========================================================================

  logic [WINDOW_CHIPS-1:0] pilot_chips;
  logic [WINDOW_CHIPS-1:0] data_chips;

  assign pilot_chips = pilot_window[stage_slot_q][stage_window_q];
  assign data_chips  = data_window[stage_slot_q][stage_window_q];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        logic       chip;
        logic       sc1_negative;
        logic       sc6_negative;
        logic       negative;
        logic [1:0] shift;

        chip = (tap == int'(TAP_DP)) ? data_chips[stage_index_q[lane][tap]] :
            pilot_chips[stage_index_q[lane][tap]];
        sc1_negative = stage_sc1_q[lane][tap];
        sc6_negative = stage_sc6_q[lane][tap];

        case (stage_modulation_q)
          MOD_BPSK: begin
            negative = chip;
            shift    = 2'd0;
          end
          MOD_BOC11: begin
            negative = chip ^ sc1_negative;
            shift    = 2'd0;
          end
          default: begin
            negative = chip ^ sc1_negative;
            if (tap == int'(TAP_DP)) begin
              shift = (sc1_negative == sc6_negative) ? 2'd2 : 2'd1;
            end else begin
              shift = (sc1_negative == sc6_negative) ? 2'd1 : 2'd2;
            end
          end
        endcase

        replica[lane][tap] <= replica_code(stage_zero_q[lane][tap], negative, shift);
      end
    end
  end

endmodule
