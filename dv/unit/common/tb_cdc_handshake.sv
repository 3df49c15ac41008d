// ============================================================================
// tb_cdc_handshake.sv : random traffic and one-sided resets for kg_cdc_handshake
// ============================================================================

module tb_cdc_handshake;

  timeunit 1ns; timeprecision 1ps;

  localparam int WIDTH = 32;
  localparam int WORDS = 1500;
  localparam int RESETS_PER_SIDE = 8;
  localparam int CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 2000;
  localparam string TB_NAME = "tb_cdc_handshake";
  localparam logic [15:0] WORD_CHECK = 16'hc3a5;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  logic src_clk;
  logic dst_clk;

  tb_cdc_clocks #(
      .NAME                (TB_NAME),
      .FIRST               ("source"),
      .SECOND              ("destination"),
      .SHORTEST_HALF_PERIOD(0.8)
  ) u_clocks (
      .first_clk (src_clk),
      .second_clk(dst_clk)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic             src_rst_n = 1'b0;
  logic             src_valid = 1'b0;
  logic             src_ready;
  logic [WIDTH-1:0] src_data = '0;
  logic             dst_rst_n = 1'b0;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  kg_cdc_handshake #(
      .WIDTH(WIDTH)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // ==========================================================================
  // Expected words
  // ==========================================================================

  // A word may be lost only if a reset of either side began while it was in
  // flight (from acceptance until the source is ready again), or if it was
  // accepted shortly after either reset began.
  `include "tb_cdc_words.svh"

  int unsigned next_seq = 0;
  int          src_valid_percent = 60;
  bit          in_flight = 1'b0;

  function automatic realtime loss_margin();
    return 4 * u_clocks.first_half_period + 8 * u_clocks.second_half_period +
        4 * u_clocks.first_half_period;
  endfunction

  // ==========================================================================
  // Source
  // ==========================================================================

  bit src_first_after_reset = 1'b0;
  bit src_rst_n_past = 1'b0;

  always @(posedge src_clk) begin
    src_first_after_reset = src_rst_n && !src_rst_n_past;
    src_rst_n_past = src_rst_n;
    if (src_ready) begin
      in_flight = 1'b0;
    end
    if (src_valid && src_ready) begin
      expected.push_back('{next_seq, ($realtime < lose_until) || !dst_rst_n});
      accepted++;
      next_seq++;
      in_flight = 1'b1;
    end
    if (!src_valid || src_ready) begin
      src_valid <= (next_seq < WORDS) && (src_first_after_reset || ($urandom_range(
          1, 100
      ) <= src_valid_percent));
      src_data <= word_of(next_seq);
    end
  end

  // ==========================================================================
  // Destination
  // ==========================================================================

  int unsigned dst_idle_cycles = 0;

  always @(posedge dst_clk) begin
    if (dst_valid) begin
      receive_word(dst_data);
      dst_idle_cycles = 0;
    end else begin
      dst_idle_cycles++;
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Each reset starts while a word is in flight when traffic allows
  task automatic reset_source(input int cycles);
    @(posedge src_clk);
    for (int wait_cycles = 0; wait_cycles < 50 && !in_flight; wait_cycles++) @(posedge src_clk);
    repeat ($urandom_range(0, 3)) @(posedge src_clk);
    src_rst_n <= 1'b0;
    reset_started();
    repeat (cycles) @(posedge src_clk);
    src_rst_n <= 1'b1;
  endtask

  task automatic reset_destination(input int cycles);
    @(posedge dst_clk);
    for (int wait_cycles = 0; wait_cycles < 50 && !in_flight; wait_cycles++) @(posedge dst_clk);
    repeat ($urandom_range(0, 3)) @(posedge dst_clk);
    dst_rst_n <= 1'b0;
    reset_started();
    repeat (cycles) @(posedge dst_clk);
    dst_rst_n <= 1'b1;
  endtask

  int unsigned src_resets = 0;
  int unsigned dst_resets = 0;

  initial begin
    repeat (3) @(posedge src_clk);
    repeat (3) @(posedge dst_clk);
    src_rst_n <= 1'b1;
    dst_rst_n <= 1'b1;

    for (int event_index = 0; event_index < 2 * RESETS_PER_SIDE; event_index++) begin
      repeat ($urandom_range(100, 400)) @(posedge src_clk);
      src_valid_percent = $urandom_range(20, 100);
      if (event_index % 2 == 0) begin
        reset_source($urandom_range(1, 6));
        src_resets++;
      end else begin
        reset_destination($urandom_range(1, 6));
        dst_resets++;
      end
    end

    // Drain
    src_valid_percent = 100;
    wait (next_seq >= WORDS);
    wait (src_ready);
    repeat (20) @(posedge dst_clk);

    finish_run(src_resets, dst_resets);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned dst_cycles = 0;

  always @(posedge dst_clk) begin
    dst_cycles++;
    if (dst_cycles > CYCLE_LIMIT) begin
      $fatal(1, "tb_cdc_handshake: watchdog, %0d destination cycles", dst_cycles);
    end
    if (src_rst_n && dst_rst_n && next_seq < WORDS && dst_idle_cycles > STALL_LIMIT) begin
      $fatal(1, "tb_cdc_handshake: no word delivered for %0d cycles", dst_idle_cycles);
    end
  end

endmodule
