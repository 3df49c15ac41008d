// ============================================================================
// tb_async_fifo.sv : random traffic and one-sided resets for kg_async_fifo
// ============================================================================

module tb_async_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int WIDTH = 32;
  localparam int DEPTH_LOG2 = 2;
  localparam int WORDS = 6000;
  localparam int RESETS_PER_SIDE = 6;
  localparam int CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 4000;
  localparam string TB_NAME = "tb_async_fifo";
  localparam logic [15:0] WORD_CHECK = 16'h5a3c;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  logic wr_clk;
  logic rd_clk;

  tb_cdc_clocks #(
      .NAME                (TB_NAME),
      .FIRST               ("write"),
      .SECOND              ("read"),
      .SHORTEST_HALF_PERIOD(1.0)
  ) u_clocks (
      .first_clk (wr_clk),
      .second_clk(rd_clk)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic             wr_rst_n = 1'b0;
  logic             wr_clear = 1'b0;
  logic             wr_valid = 1'b0;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic             rd_rst_n = 1'b0;
  logic             rd_clear = 1'b0;
  logic             rd_valid;
  logic             rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;

  kg_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_clear(wr_clear),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_clear(rd_clear),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // ==========================================================================
  // Expected words
  // ==========================================================================

  // A word may be lost only if it was still in the FIFO when a reset of
  // either side began, or was accepted while the read side was in reset or
  // shortly after either reset began, before the write side could see it.
  `include "tb_cdc_words.svh"

  int unsigned next_sequence = 0;
  bit          traffic_on = 1'b1;
  int          wr_valid_percent = 70;
  int          rd_ready_percent = 70;

  function automatic realtime loss_margin();
    return 4 * u_clocks.second_half_period + 12 * u_clocks.first_half_period;
  endfunction

  // ==========================================================================
  // Writer
  // ==========================================================================

  bit wr_first_after_reset = 1'b0;
  bit wr_rst_n_past = 1'b0;

  always @(posedge wr_clk) begin
    wr_first_after_reset = wr_rst_n && !wr_rst_n_past;
    wr_rst_n_past = wr_rst_n;
    if (wr_valid && wr_ready) begin
      expected.push_back('{next_sequence, ($realtime < lose_until) || !rd_rst_n});
      accepted++;
      next_sequence++;
    end
    if (!wr_valid || wr_ready) begin
      wr_valid <= traffic_on && (next_sequence < WORDS) && (wr_first_after_reset || ($urandom_range(
          1, 100
      ) <= wr_valid_percent));
      wr_data <= word_of(next_sequence);
    end
  end

  // ==========================================================================
  // Reader
  // ==========================================================================

  bit rd_first_after_reset = 1'b0;
  bit rd_rst_n_past = 1'b0;
  int unsigned rd_idle_cycles = 0;

  always @(posedge rd_clk) begin
    rd_first_after_reset = rd_rst_n && !rd_rst_n_past;
    rd_rst_n_past = rd_rst_n;
    if (rd_valid && rd_ready) begin
      receive_word(rd_data);
      rd_idle_cycles = 0;
    end else begin
      rd_idle_cycles++;
    end
    rd_ready <= rd_first_after_reset || ($urandom_range(1, 100) <= rd_ready_percent);
  end

  // ==========================================================================
  // Resets and clears
  // ==========================================================================

  task automatic reset_write_side(input int cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    reset_started();
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read_side(input int cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    reset_started();
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  // Both sides stop, both pointers are cleared, and both wait out the
  // synchronizers before traffic resumes
  task automatic clear_both();
    traffic_on = 1'b0;
    wait (!wr_valid);
    repeat (4) @(posedge rd_clk);
    rd_ready_percent = 0;
    repeat (8) @(posedge wr_clk);
    repeat (8) @(posedge rd_clk);
    fork
      begin
        @(posedge wr_clk);
        wr_clear <= 1'b1;
        @(posedge wr_clk);
        wr_clear <= 1'b0;
      end
      begin
        @(posedge rd_clk);
        rd_clear <= 1'b1;
        @(posedge rd_clk);
        rd_clear <= 1'b0;
      end
    join
    expected.delete();
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
    if (rd_valid) begin
      $error("tb_async_fifo: words left after both clears");
      errors++;
    end
    rd_ready_percent = 70;
    traffic_on = 1'b1;
  endtask

  int unsigned wr_resets = 0;
  int unsigned rd_resets = 0;

  initial begin
    repeat (3) @(posedge wr_clk);
    repeat (3) @(posedge rd_clk);
    wr_rst_n <= 1'b1;
    rd_rst_n <= 1'b1;

    for (int event_index = 0; event_index < 2 * RESETS_PER_SIDE; event_index++) begin
      repeat ($urandom_range(200, 600)) @(posedge wr_clk);
      wr_valid_percent = $urandom_range(30, 100);
      rd_ready_percent = $urandom_range(30, 100);
      if (event_index % 2 == 0) begin
        reset_write_side($urandom_range(1, 6));
        wr_resets++;
      end else begin
        reset_read_side($urandom_range(1, 6));
        rd_resets++;
      end
      if (event_index == RESETS_PER_SIDE) begin
        repeat (100) @(posedge rd_clk);
        clear_both();
      end
    end

    // Drain
    wr_valid_percent = 80;
    rd_ready_percent = 100;
    wait (next_sequence >= WORDS);
    traffic_on = 1'b0;
    repeat (50) @(posedge rd_clk);
    repeat (50) @(posedge wr_clk);

    finish_run(wr_resets, rd_resets);
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned rd_cycles = 0;

  always @(posedge rd_clk) begin
    rd_cycles++;
    if (rd_cycles > CYCLE_LIMIT) begin
      $fatal(1, "tb_async_fifo: watchdog, %0d read cycles", rd_cycles);
    end
    if (rd_rst_n && traffic_on && rd_ready_percent != 0 && rd_idle_cycles > STALL_LIMIT) begin
      $fatal(1, "tb_async_fifo: no word read for %0d cycles", rd_idle_cycles);
    end
  end

endmodule
