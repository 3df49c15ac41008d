// ============================================================================
// kg_replica.sv : replica generator with two job windows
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

    input logic                                 reposition,
    input logic                                 reposition_slot,
    input logic             [CODE_LENGTH_W-1:0] reposition_chip,
    input component_state_t                     reposition_pilot,
    input component_state_t                     reposition_data,

    output logic                              repositioned,
    output logic                              repositioned_slot,
    output logic [SLOTS-1:0]                  ready,
    output logic [SLOTS-1:0][SECONDARY_W-1:0] prompt_pilot_secondary,
    output logic [SLOTS-1:0][SECONDARY_W-1:0] prompt_data_secondary,
    output logic [SLOTS-1:0][            5:0] chips_available,

    output component_state_t [SLOTS-1:0] tail_pilot,
    output component_state_t [SLOTS-1:0] tail_data,

    input logic                                              pass_valid,
    input logic                                              pass_slot,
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

  localparam int REQUESTERS = 4 * SLOTS;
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
  // before the window is read. The window moves and repositions one cycle
  // later with them, so each pass still reads the window at its own base.
  logic                                                                    stage_slot_q;
  modulation_e                                                             stage_modulation_q;
  logic             [    NUM_LANES-1:0][     TAPS-1:0][WINDOW_INDEX_W-1:0] stage_index_q;
  logic             [    NUM_LANES-1:0][     TAPS-1:0]                     stage_sc1_q;
  logic             [    NUM_LANES-1:0][     TAPS-1:0]                     stage_sc6_q;
  logic             [    NUM_LANES-1:0][     TAPS-1:0]                     stage_zero_q;
  logic             [        SLOTS-1:0]                                    reposition_q;
  logic             [        SLOTS-1:0][ADVANCE_W-1:0]                     window_advance_q;
  logic                                                                    reposition_slot_q;
  logic             [CODE_LENGTH_W-1:0]                                    reposition_chip_q;
  component_state_t                                                        reposition_pilot_q;
  component_state_t                                                        reposition_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reposition_q     <= '0;
      window_advance_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        reposition_q[slot]     <= reposition && (reposition_slot == 1'(slot));
        window_advance_q[slot] <= (pass_valid && (pass_slot == 1'(slot))) ? pass_advance : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_slot_q       <= pass_slot;
    stage_modulation_q <= modulation;
    reposition_slot_q  <= reposition_slot;
    reposition_chip_q  <= reposition_chip;
    reposition_pilot_q <= reposition_pilot;
    reposition_data_q  <= reposition_data;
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

  assign repositioned      = |reposition_q;
  assign repositioned_slot = reposition_slot_q;

  // ==========================================================================
  // Windows
  // ==========================================================================

  logic [SLOTS-1:0][WINDOW_CHIPS-1:0]                     pilot_window;
  logic [SLOTS-1:0][WINDOW_CHIPS-1:0]                     data_window;
  logic [SLOTS-1:0][             3:0]                     fetch_valid;
  logic [SLOTS-1:0][             3:0]                     fetch_ready;
  logic [SLOTS-1:0][             3:0][CODEMEM_ADDR_W-1:0] fetch_addr;
  logic [SLOTS-1:0][             3:0]                     fetch_rsp_valid;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_window
    kg_replica_window window (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .load(load && (load_slot == 1'(slot))),
        .load_cfg(load_cfg),
        .load_chip(load_chip),
        .load_pilot(load_pilot),
        .load_data(load_data),
        .reposition(reposition_q[slot]),
        .reposition_chip(reposition_chip_q),
        .reposition_pilot(reposition_pilot_q),
        .reposition_data(reposition_data_q),
        .ready(ready[slot]),
        .prompt_pilot_secondary(prompt_pilot_secondary[slot]),
        .prompt_data_secondary(prompt_data_secondary[slot]),
        .advance(window_advance_q[slot]),
        .pilot_window(pilot_window[slot]),
        .data_window(data_window[slot]),
        .chips_available(chips_available[slot]),
        .tail_pilot(tail_pilot[slot]),
        .tail_data(tail_data[slot]),
        .fetch_valid(fetch_valid[slot]),
        .fetch_ready(fetch_ready[slot]),
        .fetch_addr(fetch_addr[slot]),
        .fetch_rsp_valid(fetch_rsp_valid[slot]),
        .fetch_rsp_data(codemem.rsp_rdata)
    );
  end

  // ==========================================================================
  // Code-memory requests
  // ==========================================================================

  // Fixed priority: secondary words first, then the code words. Every
  // requester keeps at most two reads open, so none waits long.
  logic [ REQUESTERS-1:0]                     request_valid;
  logic [ REQUESTERS-1:0][CODEMEM_ADDR_W-1:0] request_addr;
  logic [ REQUESTERS-1:0]                     grant;
  logic [REQUESTER_W-1:0]                     grant_index;
  logic                                       route_full;
  logic [ROUTE_DEPTH-1:0][   REQUESTER_W-1:0] route_q;
  logic [    ROUTE_W-1:0]                     route_write_q;
  logic [    ROUTE_W-1:0]                     route_read_q;
  logic [      ROUTE_W:0]                     route_count_q;
  logic                                       issued;

  assign request_valid = {fetch_valid[1], fetch_valid[0]};
  assign request_addr  = {fetch_addr[1], fetch_addr[0]};
  assign route_full    = (route_count_q == (ROUTE_W + 1)'(ROUTE_DEPTH));

  always_comb begin
    grant       = '0;
    grant_index = '0;
    for (int requester = REQUESTERS - 1; requester >= 0; requester--) begin
      if (request_valid[requester]) begin
        grant            = '0;
        grant[requester] = 1'b1;
        grant_index      = REQUESTER_W'(requester);
      end
    end
    if (route_full || !rst_n) begin
      grant = '0;
    end
  end

  assign codemem.req_valid                = (grant != '0);
  assign codemem.req_write                = 1'b0;
  assign codemem.req_addr                 = request_addr[grant_index];
  assign codemem.req_wdata                = '0;
  assign issued                           = codemem.req_valid && codemem.req_ready;
  assign {fetch_ready[1], fetch_ready[0]} = issued ? grant : '0;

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
    {fetch_rsp_valid[1], fetch_rsp_valid[0]} = '0;
    if (codemem.rsp_valid) begin
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        if (route_q[route_read_q] == REQUESTER_W'(requester)) begin
          fetch_rsp_valid[requester/4][requester%4] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tap replicas
  // ==========================================================================

  logic [WINDOW_CHIPS-1:0] pilot_chips;
  logic [WINDOW_CHIPS-1:0] data_chips;

  assign pilot_chips = pilot_window[stage_slot_q];
  assign data_chips  = data_window[stage_slot_q];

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
