// ============================================================================
// kg_replica_window.sv : chip window of one job around the prompt
// ============================================================================

module kg_replica_window
  import kg_pkg::*;
  import kg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                 load,
    input chan_cfg_t                            load_cfg,
    input logic             [CODE_LENGTH_W-1:0] load_chip,
    input component_state_t                     load_pilot,
    input component_state_t                     load_data,

    output logic                   ready,
    output logic [SECONDARY_W-1:0] prompt_pilot_secondary,
    output logic [SECONDARY_W-1:0] prompt_data_secondary,

    input  logic [      SHIFTS-1:0] advance,
    output logic [WINDOW_CHIPS-1:0] pilot_window,
    output logic [WINDOW_CHIPS-1:0] data_window,
    output logic [     CHIPS_W-1:0] chips_available,

    output component_state_t tail_pilot,
    output component_state_t tail_data,

    output logic [          3:0]                     fetch_valid,
    input  logic [          3:0]                     fetch_ready,
    output logic [          3:0][CODEMEM_ADDR_W-1:0] fetch_addr,
    input  logic [          3:0]                     fetch_rsp_valid,
    input  logic [CODEMEM_W-1:0]                     fetch_rsp_data
);

  localparam int FETCH_PILOT_SECONDARY = 0;
  localparam int FETCH_DATA_SECONDARY = 1;
  localparam int FETCH_PILOT_CODE = 2;
  localparam int FETCH_DATA_CODE = 3;
  localparam int FILL_W = $clog2(WINDOW_CHIPS + 1);

  typedef enum logic [1:0] {
    WINDOW_IDLE      = 2'd0,
    WINDOW_SECONDARY = 2'd1,
    WINDOW_FILL      = 2'd2,
    WINDOW_READY     = 2'd3
  } window_state_e;

  window_state_e                        state_q;
  chan_cfg_t                            cfg_q;
  logic                                 data_memory;

  // ==========================================================================
  // Job load and secondary words
  // ==========================================================================

  logic             [    CODEMEM_W-1:0] pilot_secondary_q;
  logic             [    CODEMEM_W-1:0] data_secondary_q;
  logic             [              1:0] secondary_requested_q;
  logic             [              1:0] secondary_arrived_q;
  logic             [              2:0] secondary_discard_q;
  logic             [CODE_LENGTH_W-1:0] start_chip_q;
  component_state_t                     start_pilot_q;
  component_state_t                     start_data_q;
  logic                                 source_load_q;
  logic             [       FILL_W-1:0] filled_q;
  logic             [       SHIFTS-1:0] shift;
  logic                                 fill_go;
  logic             [              2:0] secondary_outstanding_q;

  assign data_memory = cfg_q.data.memory && cfg_q.data_enable;

  // Loop, tracking and band fields of the configuration are not needed here
  logic unused_cfg;
  assign unused_cfg = ^cfg_q;

  always_ff @(posedge clk) begin
    if (load) begin
      cfg_q         <= load_cfg;
      start_chip_q  <= load_chip;
      start_pilot_q <= load_pilot;
      start_data_q  <= load_data;
    end
  end

  assign fetch_valid[FETCH_PILOT_SECONDARY] = (state_q == WINDOW_SECONDARY) &&
      !secondary_requested_q[0];
  assign fetch_valid[FETCH_DATA_SECONDARY] = (state_q == WINDOW_SECONDARY) &&
      !secondary_requested_q[1];
  assign fetch_addr[FETCH_PILOT_SECONDARY] = cfg_q.pilot.secondary_word;
  assign fetch_addr[FETCH_DATA_SECONDARY] = cfg_q.data.secondary_word;

  // A restart can leave secondary reads in flight. Their answers are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      secondary_outstanding_q <= '0;
      secondary_discard_q     <= '0;
    end else begin
      secondary_outstanding_q <= secondary_outstanding_q +
          3'(fetch_valid[FETCH_PILOT_SECONDARY] && fetch_ready[FETCH_PILOT_SECONDARY]) +
          3'(fetch_valid[FETCH_DATA_SECONDARY] && fetch_ready[FETCH_DATA_SECONDARY]) -
          3'(fetch_rsp_valid[FETCH_PILOT_SECONDARY]) - 3'(fetch_rsp_valid[FETCH_DATA_SECONDARY]);
      if (clear || load) begin
        secondary_discard_q <= secondary_outstanding_q -
            3'(fetch_rsp_valid[FETCH_PILOT_SECONDARY]) - 3'(fetch_rsp_valid[FETCH_DATA_SECONDARY]);
      end else if (secondary_discard_q != '0) begin
        secondary_discard_q <= secondary_discard_q -
            3'(fetch_rsp_valid[FETCH_PILOT_SECONDARY]) - 3'(fetch_rsp_valid[FETCH_DATA_SECONDARY]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || load) begin
      secondary_requested_q <= '0;
      secondary_arrived_q   <= '0;
    end else begin
      for (int component = 0; component < 2; component++) begin
        if (fetch_valid[component] && fetch_ready[component]) begin
          secondary_requested_q[component] <= 1'b1;
        end
        if (fetch_rsp_valid[component] && (secondary_discard_q == '0)) begin
          secondary_arrived_q[component] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_rsp_valid[FETCH_PILOT_SECONDARY] && (secondary_discard_q == '0)) begin
      pilot_secondary_q <= fetch_rsp_data;
    end
    if (fetch_rsp_valid[FETCH_DATA_SECONDARY] && (secondary_discard_q == '0)) begin
      data_secondary_q <= fetch_rsp_data;
    end
  end

  // ==========================================================================
  // Window state
  // ==========================================================================

  // The source load is formed a cycle ahead from the arriving secondary
  // words. It gates every load mux of both sources and their memory
  // requests, so it must come straight from a register.
  logic [1:0] secondary_arriving;

  always_comb begin
    for (int component = 0; component < 2; component++) begin
      secondary_arriving[component] = fetch_rsp_valid[component] && (secondary_discard_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || load) begin
      source_load_q <= 1'b0;
    end else begin
      source_load_q <= (state_q == WINDOW_SECONDARY) && !source_load_q &&
          ((secondary_arrived_q | secondary_arriving) == 2'b11);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state_q <= WINDOW_IDLE;
    end else if (load) begin
      state_q <= WINDOW_SECONDARY;
    end else if (source_load_q) begin
      state_q <= WINDOW_FILL;
    end else if (fill_go && (filled_q == FILL_W'(WINDOW_CHIPS - 4))) begin
      state_q <= WINDOW_READY;
    end
  end

  assign ready = (state_q == WINDOW_READY);

  // ==========================================================================
  // Sources
  // ==========================================================================

  logic [        3:0]                  pilot_value;
  logic [        3:0]                  data_value;
  logic [        3:0][SECONDARY_W-1:0] pilot_secondary;
  logic [        3:0][SECONDARY_W-1:0] data_secondary;
  logic [CHIPS_W-1:0]                  pilot_available;
  logic [CHIPS_W-1:0]                  data_available;
  logic                                pilot_four;
  logic                                data_four;
  logic [ SHIFTS-1:0]                  tail_advance;

  kg_replica_source pilot_source (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .memory          (cfg_q.pilot.memory),
      .length          (cfg_q.length),
      .secondary_length(cfg_q.pilot.secondary_length),
      .lfsr1           (cfg_q.pilot.lfsr1),
      .lfsr2           (cfg_q.pilot.lfsr2),
      .base            (cfg_q.pilot.base),
      .secondary_word  (pilot_secondary_q),
      .load            (source_load_q),
      .start_chip      (start_chip_q),
      .load_state      (start_pilot_q),
      .head_value      (pilot_value),
      .head_secondary  (pilot_secondary),
      .head_available  (pilot_available),
      .head_four       (pilot_four),
      .head_take       (shift),
      .tail_advance    (tail_advance),
      .tail_state      (tail_pilot),
      .fetch_valid     (fetch_valid[FETCH_PILOT_CODE]),
      .fetch_ready     (fetch_ready[FETCH_PILOT_CODE]),
      .fetch_addr      (fetch_addr[FETCH_PILOT_CODE]),
      .fetch_rsp_valid (fetch_rsp_valid[FETCH_PILOT_CODE]),
      .fetch_rsp_data  (fetch_rsp_data)
  );

  kg_replica_source data_source (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .memory          (data_memory),
      .length          (cfg_q.length),
      .secondary_length(cfg_q.data.secondary_length),
      .lfsr1           (cfg_q.data.lfsr1),
      .lfsr2           (cfg_q.data.lfsr2),
      .base            (cfg_q.data.base),
      .secondary_word  (data_secondary_q),
      .load            (source_load_q),
      .start_chip      (start_chip_q),
      .load_state      (start_data_q),
      .head_value      (data_value),
      .head_secondary  (data_secondary),
      .head_available  (data_available),
      .head_four       (data_four),
      .head_take       (shift),
      .tail_advance    (tail_advance),
      .tail_state      (tail_data),
      .fetch_valid     (fetch_valid[FETCH_DATA_CODE]),
      .fetch_ready     (fetch_ready[FETCH_DATA_CODE]),
      .fetch_addr      (fetch_addr[FETCH_DATA_CODE]),
      .fetch_rsp_valid (fetch_rsp_valid[FETCH_DATA_CODE]),
      .fetch_rsp_data  (fetch_rsp_data)
  );

  assign chips_available = (pilot_available < data_available) ? pilot_available : data_available;

  // ==========================================================================
  // Window shift
  // ==========================================================================

  // Chips enter at the top. A full window holds chip (prompt - 16) at
  // index 0, and during the fill the 17th chip in is the prompt chip.
  // The fill moves four chips or none, so the step never depends on how
  // many chips a memory source holds beyond four.

  // The one-hot shift goes to the sources without a gate for the loads,
  // which keeps it short. A window is not filling when it is loaded, its
  // slot then has no pass, and the sources restart after the secondary reads.
  assign fill_go = (state_q == WINDOW_FILL) && pilot_four && data_four;

  always_comb begin
    shift = SHIFTS'(1);
    if (fill_go) begin
      shift = SHIFTS'(1) << 4;
    end else if (state_q == WINDOW_READY) begin
      shift = advance;
    end
  end

  assign tail_advance = (state_q == WINDOW_READY) ? advance : SHIFTS'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || load || source_load_q) begin
      filled_q <= '0;
    end else if (fill_go) begin
      filled_q <= filled_q + FILL_W'(4);
    end
  end

  logic [SHIFTS-1:0][WINDOW_CHIPS-1:0] pilot_shifted;
  logic [SHIFTS-1:0][WINDOW_CHIPS-1:0] data_shifted;

  always_comb begin
    pilot_shifted[0] = pilot_window;
    data_shifted[0]  = data_window;
    for (int chips = 1; chips < SHIFTS; chips++) begin
      pilot_shifted[chips] = pilot_window >> chips;
      data_shifted[chips]  = data_window >> chips;
      for (int step = 0; step < chips; step++) begin
        pilot_shifted[chips][WINDOW_CHIPS-chips+step] = pilot_value[step];
        data_shifted[chips][WINDOW_CHIPS-chips+step]  = data_value[step];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!(load || source_load_q)) begin
      for (int chips = 0; chips < SHIFTS; chips++) begin
        if (shift[chips]) begin
          pilot_window <= pilot_shifted[chips];
          data_window  <= data_shifted[chips];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_go) begin
      for (int step = 0; step < 4; step++) begin
        if (filled_q + FILL_W'(step) == FILL_W'(REPLICA_BACK_CHIPS)) begin
          prompt_pilot_secondary <= pilot_secondary[step];
          prompt_data_secondary  <= data_secondary[step];
        end
      end
    end
  end

endmodule
