// ============================================================================
// tb_acq.sv : unit testbench of the acquisition control path
// ============================================================================

module tb_acq #(
    parameter int  FFT_MAX_POINTS = 16384,
    parameter int  PATH_LATENCY   = 64,
    parameter longint WATCHDOG    = 20000000
);
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;

  `include "tb_acq_ref.svh"

  localparam int SNAPSHOT_SAMPLES = 4 * FFT_MAX_POINTS;
  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int RAW_SPACING = 7;
  localparam int ERRORS_SHOWN = 30;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_acq: watchdog, %0d cycles", cycle);
    end
  end

  `include "tb_acq_signals.svh"

  kg_if_acq_frame frames ();

  acq_cfg_t                                     job;
  logic            [                31:0]       doppler;
  logic                                         search_start;
  logic                                         build_start;
  logic                                         path_clear;
  logic                                         path_idle;
  logic                                         path_draining;
  logic                                         slot_check;
  logic                                         slot_check_done;
  logic                                         slot_refused;
  logic                                         build_done;
  logic                                         build_saturated;
  logic                                         bin_valid;
  logic                                         bin_ready;
  acq_bin_result_t                              bin_result;
  logic                                         summary_valid;
  logic                                         summary_ready;
  acq_bin_result_t                              summary;

  kg_acq_control_path #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_rst_n         (rst_n),
      `include "tb_acq_connections.svh"
      .job                (job),
      .frames             (frames),
      .doppler            (doppler),
      .search_start       (search_start),
      .build_start        (build_start),
      .path_clear         (path_clear),
      .path_idle          (path_idle),
      .path_draining      (path_draining),
      .slot_check         (slot_check),
      .slot_check_done    (slot_check_done),
      .slot_refused       (slot_refused),
      .build_done         (build_done),
      .build_saturated    (build_saturated),
      .bin_valid          (bin_valid),
      .bin_ready          (bin_ready),
      .bin_result         (bin_result),
      .summary_valid      (summary_valid),
      .summary_ready      (summary_ready),
      .summary            (summary)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // ==========================================================================
  // Timebase and raw samples
  // ==========================================================================

  logic            restart = 1'b0;
  longint unsigned raw_count = 64'd5000;
  int              raw_phase = 0;
  bit              raw_enable = 1'b1;

  assign timebase.restart     = restart;
  assign timebase.open        = 1'b1;
  assign timebase.first_count = '0;
  assign timebase.count       = raw_count;

  always @(posedge clk) begin
    raw.valid <= 1'b0;
    raw.first <= 1'b0;
    if (raw_enable) begin
      raw_phase <= (raw_phase == RAW_SPACING - 1) ? 0 : raw_phase + 1;
      if (raw_phase == 0) begin
        logic [11:0] codes;
        codes = raw_codes(raw_count);
        raw.valid <= 1'b1;
        raw.count <= raw_count;
        raw.l1_i  <= codes[3:0];
        raw.l1_q  <= codes[7:4];
        raw.l5    <= codes[11:8];
        raw_count <= raw_count + 1;
      end
    end
  end

  // ==========================================================================
  // Sample rings
  // ==========================================================================

  // Each band writes one word every word_period cycles (0 stops it). Word g
  // of the band holds samples 8g to 8g + 7 and lands in slot g mod 1024.
  int            word_period             [BANDS] = '{9, 13, 11};
  int            word_timer              [BANDS] = '{0, 0, 0};
  longint        next_word               [BANDS];
  logic   [63:0] ring_memory             [BANDS]                [RING_WORDS];
  logic          ring_busy_random = 1'b1;

  initial begin
    for (int band = 0; band < BANDS; band++) begin
      next_word[band] = longint'(1000 + 37 * band) * BLOCK_WORDS;
    end
  end

  always @(posedge clk) begin
    ring_status.complete <= '0;
    if (!rst_n || restart) begin
      ring_status.valid         <= '0;
      ring_status.writing_valid <= '0;
      ring_status.newest        <= '0;
      ring_status.writing       <= '0;
    end else begin
      for (int band = 0; band < BANDS; band++) begin
        if (word_period[band] != 0) begin
          if (word_timer[band] >= word_period[band] - 1) begin
            longint word_index;
            word_index = next_word[band];
            word_timer[band]                         <= 0;
            ring_memory[band][word_index%RING_WORDS] <= ring_word(band, word_index);
            ring_status.writing_valid[band]          <= 1'b1;
            ring_status.writing[band]                <= BLOCK_INDEX_W'(word_index / BLOCK_WORDS);
            if (word_index % BLOCK_WORDS == BLOCK_WORDS - 1) begin
              ring_status.valid[band]    <= 1'b1;
              ring_status.newest[band]   <= BLOCK_INDEX_W'(word_index / BLOCK_WORDS);
              ring_status.complete[band] <= 1'b1;
            end
            next_word[band] <= word_index + 1;
          end else begin
            word_timer[band] <= word_timer[band] + 1;
          end
        end
      end
    end
  end

  // Reads answer two cycles after they are taken, from the slot as it is then
  logic [1:0]       ring_rsp_valid;
  logic [1:0][63:0] ring_rsp_data;

  always @(posedge clk) begin
    ring.req_ready <= rst_n && (!ring_busy_random || ($urandom % 8) != 0);
  end

  always @(posedge clk) begin
    ring_rsp_valid[0] <= ring.req_valid && ring.req_ready && rst_n;
    ring_rsp_data[0]  <= ring_memory[ring.req_band][ring.req_word];
    ring_rsp_valid[1] <= ring_rsp_valid[0] && rst_n;
    ring_rsp_data[1]  <= ring_rsp_data[0];
  end

  assign ring.rsp_valid = ring_rsp_valid[1];
  assign ring.rsp_data  = ring_rsp_data[1];

  // ==========================================================================
  // DMA load stand-in
  // ==========================================================================

  // Plays the load engine: busy the cycle after a start, one beat offered at
  // a time, and an error pulse at beat error_beat when it is not negative.
  longint unsigned load_address;
  int              load_words;
  int              load_target;
  int              load_sent;
  int              error_beat = -1;
  bit              load_stopped;
  logic            firmware_load = 1'b0;
  load_cfg_t       firmware_cfg;
  int              load_starts = 0;

  always @(posedge clk) begin
    load_error <= 1'b0;
    if (!rst_n) begin
      load_busy           <= 1'b0;
      snapshot_load_valid <= 1'b0;
    end else if (!load_busy) begin
      if (load_start || firmware_load) begin
        load_cfg_t chosen;
        chosen = load_start ? load_cfg : firmware_cfg;
        load_starts <= load_starts + (load_start ? 1 : 0);
        load_busy   <= 1'b1;
        load_address = chosen.address;
        load_words   = chosen.words;
        load_target  = chosen.target_word;
        load_sent    = 0;
        load_stopped = 1'b0;
      end
    end else begin
      if (snapshot_load_valid && snapshot_load_ready) begin
        snapshot_load_valid <= 1'b0;
        load_sent = load_sent + 1;
      end
      if (load_stopped || load_sent == load_words) begin
        if (!snapshot_load_valid || snapshot_load_ready) begin
          load_busy           <= 1'b0;
          snapshot_load_valid <= 1'b0;
        end
      end else if ((!snapshot_load_valid || snapshot_load_ready) && ($urandom % 3) == 0) begin
        if (load_sent == error_beat) begin
          load_error <= 1'b1;
          load_stopped = 1'b1;
          snapshot_load_valid <= 1'b0;
        end else begin
          logic [127:0] beat;
          for (int b = 0; b < 16; b++) begin
            beat[8*b+:8] = memory_byte(load_address + longint'(16 * load_sent + b));
          end
          snapshot_load_valid <= 1'b1;
          snapshot_load_word  <= 13'(load_target + load_sent);
          snapshot_load_data  <= beat;
        end
      end
    end
  end

  // ==========================================================================
  // Record sinks
  // ==========================================================================

  logic [          RECORD_BITS-1:0] acq_queue          [$];
  logic [SNAPSHOT_BEATS*BEAT_W-1:0] snapshot_queue     [$];
  int                               ready_percent = 70;

  always @(posedge clk) begin
    acq_records.ready      <= rst_n && ($urandom % 100) < ready_percent;
    snapshot_records.ready <= rst_n && ($urandom % 100) < ready_percent;
    if (rst_n && acq_records.valid && acq_records.ready) begin
      acq_queue.push_back(acq_records.data);
    end
    if (rst_n && snapshot_records.valid && snapshot_records.ready) begin
      snapshot_queue.push_back(snapshot_records.data);
    end
  end

  `include "tb_acq_path.svh"
  `include "tb_acq_tests.svh"

endmodule
