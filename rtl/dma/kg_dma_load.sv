// ============================================================================
// kg_dma_load.sv : code-memory and snapshot loads over AXI reads
// ============================================================================

module kg_dma_load
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Firmware
    input  load_cfg_t cfg,
    input  logic      start,
    output logic      busy,
    output logic      error,

    // Read address
    output logic                  ar_valid,
    input  logic                  ar_ready,
    output logic [  AXI_ID_W-1:0] ar_id,
    output logic [AXI_ADDR_W-1:0] ar_address,
    output logic [           3:0] ar_length,

    // Read data
    input  logic                r_valid,
    output logic                r_ready,
    input  logic [AXI_ID_W-1:0] r_id,
    input  logic [  BEAT_W-1:0] r_data,
    input  logic [         1:0] r_response,
    input  logic                r_last,

    // Code memory
    kg_if_codemem.client codemem,

    // Snapshot RAM
    output logic              snapshot_valid,
    input  logic              snapshot_ready,
    output logic [      12:0] snapshot_word,
    output logic [BEAT_W-1:0] snapshot_data
);

  localparam int WORDS_W = 14;
  localparam int TARGET_W = 13;
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int AR_W = AXI_ID_W + AXI_ADDR_W + 4;
  localparam logic [AXI_ID_W-1:0] READ_ID_CODEMEM = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] READ_ID_SNAPSHOT = AXI_ID_W'(1);
  localparam int R_W = BEAT_W + 1;
  localparam int PACE_CYCLES = 4;
  localparam int PACE_W = $clog2(PACE_CYCLES);
  localparam int PAGE_W = 12;  // 4 KB
  localparam int PAGE_BEATS_W = 8;

  logic                     busy_q;
  logic                     snapshot_q;
  logic                     stopped_q;
  logic                     error_q;
  logic [   AXI_ADDR_W-1:0] address_q;
  logic                     page_carry_q;
  logic [      WORDS_W-1:0] request_left_q;
  logic [     TARGET_W-1:0] target_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic                     plan_valid_q;
  logic [              4:0] plan_beats_q;
  logic [       PACE_W-1:0] pace_q;

  logic                     ar_in_ready;

  // ==========================================================================
  // Burst planning
  // ==========================================================================

  // A burst is cut at 16 beats, at the words left and at the 4 KB page end.
  // The plan is registered, so bursts leave at most every second cycle.
  logic [   PAGE_BEATS_W:0] page_left;
  logic [              4:0] plan_beats;
  logic                     issue;

  assign page_left = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W) - (PAGE_BEATS_W + 1)'(address_q[11:4]);

  always_comb begin
    plan_beats = (request_left_q >= WORDS_W'(BURST_MAX)) ? 5'(BURST_MAX) : request_left_q[4:0];
    if (page_left < (PAGE_BEATS_W + 1)'(plan_beats)) begin
      plan_beats = page_left[4:0];
    end
  end

  assign issue = busy_q && !stopped_q && plan_valid_q && ar_in_ready
      && (outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));

  // ==========================================================================
  // Load control
  // ==========================================================================

  logic              r_out_valid;
  logic              r_out_ready;
  logic [   R_W-1:0] r_out;
  logic [BEAT_W-1:0] beat_data;
  logic              beat_bad;
  logic              beat_failed;
  logic              last_in;
  logic              finished;
  logic              write_beat;
  logic              pace_open;

  assign {beat_data, beat_bad} = r_out;
  assign beat_failed = r_out_valid && busy_q && !stopped_q && beat_bad;
  assign last_in = r_valid && r_ready && r_last;
  assign finished    = busy_q && (outstanding_q == '0) && !r_out_valid && !plan_valid_q
      && ((request_left_q == '0) || stopped_q);

  // Words left after the planned burst, taken with the plan so that the
  // issue only selects it
  logic [WORDS_W-1:0] request_after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      snapshot_q     <= 1'b0;
      stopped_q      <= 1'b0;
      error_q        <= 1'b0;
      request_left_q <= '0;
      outstanding_q  <= '0;
      plan_valid_q   <= 1'b0;
    end else begin
      error_q <= beat_failed;

      if (!busy_q) begin
        if (start && cfg.words != '0) begin
          busy_q         <= 1'b1;
          snapshot_q     <= cfg.to_snapshot;
          stopped_q      <= 1'b0;
          request_left_q <= cfg.words;
        end
      end else if (finished) begin
        busy_q <= 1'b0;
      end else if (beat_failed) begin
        stopped_q <= 1'b1;
      end

      if (issue) begin
        plan_valid_q   <= 1'b0;
        request_left_q <= request_after_q;
      end else begin
        plan_valid_q <= busy_q && !stopped_q && (request_left_q != '0);
      end

      case ({
        issue, last_in
      })
        2'b10:   outstanding_q <= outstanding_q + OUTSTANDING_W'(1);
        2'b01:   outstanding_q <= outstanding_q - OUTSTANDING_W'(1);
        default: outstanding_q <= outstanding_q;
      endcase
    end
  end

  // The page number takes the carry of the page offset a cycle later, which
  // keeps the 40-bit add out of one cycle. A burst never crosses a page, so
  // the carry is in before the next burst is planned.
  logic [PAGE_W:0] page_sum;

  assign page_sum = (PAGE_W + 1)'(address_q[PAGE_W-1:0]) + (PAGE_W + 1)'({plan_beats_q, 4'b0000});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_carry_q <= 1'b0;
    end else begin
      page_carry_q <= busy_q && issue && page_sum[PAGE_W];
    end
  end

  // Address, plan and target word
  always_ff @(posedge clk) begin
    if (!busy_q) begin
      address_q <= {cfg.address[AXI_ADDR_W-1:4], 4'b0000};
      target_q  <= cfg.target_word;
    end else begin
      if (issue) begin
        address_q[PAGE_W-1:0] <= page_sum[PAGE_W-1:0];
      end
      if (page_carry_q) begin
        address_q[AXI_ADDR_W-1:PAGE_W] <= address_q[AXI_ADDR_W-1:PAGE_W] + 1'b1;
      end
      if (write_beat && r_out_ready) begin
        target_q <= target_q + TARGET_W'(1);
      end
    end
    if (!plan_valid_q) begin
      plan_beats_q    <= plan_beats;
      request_after_q <= request_left_q - WORDS_W'(plan_beats);
    end
  end

  assign busy  = busy_q;
  assign error = error_q;

  // ==========================================================================
  // Read channels
  // ==========================================================================

  logic [    AR_W-1:0] ar_out;
  logic [AXI_ID_W-1:0] load_id;
  logic                r_bad;

  assign load_id = snapshot_q ? READ_ID_SNAPSHOT : READ_ID_CODEMEM;

  // Data under an ID other than the running load's is treated as an error
  // response, because only one load reads at a time.
  assign r_bad   = r_response == RESP_SLVERR || r_response == RESP_DECERR || r_id != load_id;

  kg_dma_skid #(
      .WIDTH(AR_W)
  ) ar_register (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  ({load_id, address_q, plan_beats_q[3:0] - 4'd1}),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (ar_out)
  );

  assign {ar_id, ar_address, ar_length} = ar_out;

  kg_dma_skid #(
      .WIDTH(R_W)
  ) r_register (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_valid),
      .in_ready (r_ready),
      .in_data  ({r_data, r_bad}),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data (r_out)
  );

  // ==========================================================================
  // Target writes
  // ==========================================================================

  // Beats of a stopped load, and the failing beat itself, are dropped.
  assign write_beat = r_out_valid && busy_q && !stopped_q && !beat_bad;
  assign pace_open = pace_q == '0;

  assign codemem.req_valid = write_beat && !snapshot_q && pace_open;
  assign codemem.req_write = 1'b1;
  assign codemem.req_addr = target_q[CODEMEM_ADDR_W-1:0];
  assign codemem.req_wdata = beat_data;

  assign snapshot_valid = write_beat && snapshot_q;
  assign snapshot_word = target_q;
  assign snapshot_data = beat_data;

  always_comb begin
    if (!write_beat) begin
      r_out_ready = 1'b1;
    end else if (snapshot_q) begin
      r_out_ready = snapshot_ready;
    end else begin
      r_out_ready = pace_open && codemem.req_ready;
    end
  end

  // The code memory takes at most one load write in four cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace_q <= '0;
    end else if (codemem.req_valid && codemem.req_ready) begin
      pace_q <= PACE_W'(PACE_CYCLES - 1);
    end else if (!pace_open) begin
      pace_q <= pace_q - PACE_W'(1);
    end
  end

endmodule
