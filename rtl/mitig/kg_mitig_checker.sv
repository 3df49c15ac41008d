// ============================================================================
// kg_mitig_checker.sv : assertions for kg_mitig
// ============================================================================

module kg_mitig_checker
  import kg_pkg::*;
#(
    parameter int INPUT_GAP   = 12,
    parameter int FIFO_DEPTH  = 16,
    parameter int LATENCY_MAX = 64
) (
    input logic                                clk,
    input logic                                rst_n,
    input mitig_status_t                       status,
    input logic                    [BANDS-1:0] window_done,
          kg_if_timebase.sink                  timebase,
          kg_if_band_sample.sink               l1_in,
          kg_if_band_sample.sink               g1_in,
          kg_if_band_sample.sink               l5_in,
          kg_if_band_sample.source             l1_out,
          kg_if_band_sample.source             g1_out,
          kg_if_band_sample.source             l5_out
);

  localparam int WINDOW_LOG2 = $clog2(WINDOW_SAMPLES);
  localparam int POINTER_W = $clog2(FIFO_DEPTH);

  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic [63:0] cycle_t;

  localparam code_t CODE_MIN = code_t'(1 << (CODE_W - 1));

  // ==========================================================================
  // Band views
  // ==========================================================================

  logic               restart;
  logic   [BANDS-1:0] in_valid;
  logic   [BANDS-1:0] in_first;
  index_t             in_index    [BANDS];
  logic   [BANDS-1:0] out_valid;
  logic   [BANDS-1:0] out_first;
  logic   [BANDS-1:0] out_blanked;
  index_t             out_index   [BANDS];
  code_t              out_i       [BANDS];
  code_t              out_q       [BANDS];

  assign restart              = timebase.restart;

  assign in_valid[BAND_L1]    = l1_in.valid;
  assign in_valid[BAND_G1]    = g1_in.valid;
  assign in_valid[BAND_L5]    = l5_in.valid;
  assign in_first[BAND_L1]    = l1_in.first;
  assign in_first[BAND_G1]    = g1_in.first;
  assign in_first[BAND_L5]    = l5_in.first;
  assign in_index[BAND_L1]    = l1_in.index;
  assign in_index[BAND_G1]    = g1_in.index;
  assign in_index[BAND_L5]    = l5_in.index;

  assign out_valid[BAND_L1]   = l1_out.valid;
  assign out_valid[BAND_G1]   = g1_out.valid;
  assign out_valid[BAND_L5]   = l5_out.valid;
  assign out_first[BAND_L1]   = l1_out.first;
  assign out_first[BAND_G1]   = g1_out.first;
  assign out_first[BAND_L5]   = l5_out.first;
  assign out_blanked[BAND_L1] = l1_out.blanked;
  assign out_blanked[BAND_G1] = g1_out.blanked;
  assign out_blanked[BAND_L5] = l5_out.blanked;
  assign out_index[BAND_L1]   = l1_out.index;
  assign out_index[BAND_G1]   = g1_out.index;
  assign out_index[BAND_L5]   = l5_out.index;
  assign out_i[BAND_L1]       = code_t'(l1_out.i);
  assign out_i[BAND_G1]       = code_t'(g1_out.i);
  assign out_i[BAND_L5]       = code_t'(l5_out.i);
  assign out_q[BAND_L1]       = code_t'(l1_out.q);
  assign out_q[BAND_G1]       = code_t'(g1_out.q);
  assign out_q[BAND_L5]       = code_t'(l5_out.q);

  cycle_t cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // ==========================================================================
  // Reset and restart
  // ==========================================================================

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> out_valid == '0 && window_done == '0);

  a_no_valid_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> out_valid == '0);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, window_done}));

  for (genvar band = 0; band < BANDS; band++) begin : g_band

    logic accept;
    logic window_last;

    assign accept      = in_valid[band] && !restart;
    assign window_last = &out_index[band][WINDOW_LOG2-1:0];

    // ========================================================================
    // Input rules
    // ========================================================================

    a_input_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[band] && rst_n |=> !in_valid[band] [* INPUT_GAP - 1]);

    // ========================================================================
    // Output values
    // ========================================================================

    a_known_output :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[band] |-> !$isunknown(
        {out_first[band], out_blanked[band], out_index[band], out_i[band], out_q[band]}
    ));

    a_output_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] |-> out_i[band] != CODE_MIN && out_q[band] != CODE_MIN);

    a_blanked_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] && out_blanked[band] |-> out_i[band] == '0 && out_q[band] == '0);

    // ========================================================================
    // Index steps by one within a timebase
    // ========================================================================

    index_t in_last_index;
    logic   in_last_known;
    index_t out_last_index;
    logic   out_last_known;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        in_last_known  <= 1'b0;
        out_last_known <= 1'b0;
      end else begin
        if (in_valid[band]) begin
          in_last_known <= 1'b1;
          in_last_index <= in_index[band];
        end
        if (out_valid[band]) begin
          out_last_known <= 1'b1;
          out_last_index <= out_index[band];
        end
      end
    end

    a_input_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && in_last_known |-> in_index[band] == in_last_index + 1'b1);

    a_output_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] && out_last_known |-> out_index[band] == out_last_index + 1'b1);

    // ========================================================================
    // Output order equals input order, at one fixed latency
    // ========================================================================

    index_t                  fifo_index    [FIFO_DEPTH];
    logic   [FIFO_DEPTH-1:0] fifo_first;
    cycle_t                  fifo_cycle    [FIFO_DEPTH];
    logic   [ POINTER_W-1:0] head;
    logic   [ POINTER_W-1:0] tail;
    logic   [   POINTER_W:0] count;
    cycle_t                  latency;
    cycle_t                  latency_first;
    logic                    latency_known;

    assign latency = cycle - fifo_cycle[head];

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        head  <= '0;
        tail  <= '0;
        count <= '0;
      end else begin
        if (accept) begin
          fifo_index[tail] <= in_index[band];
          fifo_first[tail] <= in_first[band];
          fifo_cycle[tail] <= cycle;
          tail             <= tail + 1'b1;
        end
        if (out_valid[band] && count != '0) begin
          head <= head + 1'b1;
        end
        count <= count + (POINTER_W + 1)'(accept)
               - (POINTER_W + 1)'(out_valid[band] && count != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        latency_known <= 1'b0;
        latency_first <= '0;
      end else if (out_valid[band] && count != '0 && !latency_known) begin
        latency_known <= 1'b1;
        latency_first <= latency;
      end
    end

    a_output_expected :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[band] |-> count != '0);

    a_output_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] && count != '0 |->
            out_index[band] == fifo_index[head] && out_first[band] == fifo_first[head]);

    a_fixed_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] && count != '0 && latency_known |-> latency == latency_first);

    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> latency <= cycle_t'(LATENCY_MAX));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept |-> count < (POINTER_W + 1)'(FIFO_DEPTH) || out_valid[band]);

    // ========================================================================
    // Window statistics
    // ========================================================================

    a_window_done_at_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[band] && window_last |=> window_done[band]);

    a_window_done_only_at_last :
    assert property (@(posedge clk) disable iff (!rst_n) window_done[band] |-> $past(
        out_valid[band] && window_last
    ));

    a_window_sequence :
    assert property (@(posedge clk) disable iff (!rst_n) window_done[band] && $past(
        rst_n
    ) |-> status[band].window_sequence == $past(
        status[band].window_sequence
    ) + 1'b1);

    a_status_held :
    assert property (@(posedge clk) disable iff (!rst_n) !window_done[band] && $past(
        rst_n
    ) |-> $stable(
        status[band]
    ));

    a_window_blank_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_done[band] |-> status[band].blank_count <= QUANT_COUNT_W'(WINDOW_SAMPLES));

  end

endmodule
