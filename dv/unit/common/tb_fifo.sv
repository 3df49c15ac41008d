// ============================================================================
// tb_fifo.sv : random backpressure for kg_fifo at depths 2, 3 and 4
// ============================================================================

module tb_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int WIDTH = 16;
  localparam int DUTS = 3;
  localparam int WORDS = 4000;
  localparam int CYCLE_LIMIT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int unsigned errors = 0;
  bit          done       [DUTS];

  // ==========================================================================
  // One FIFO per depth
  // ==========================================================================

  for (genvar dut_index = 0; dut_index < DUTS; dut_index++) begin : gen_dut
    localparam int DEPTH = dut_index + 2;

    logic                       wr_valid = 1'b0;
    logic                       wr_ready;
    logic [          WIDTH-1:0] wr_data = '0;
    logic                       rd_valid;
    logic                       rd_ready = 1'b0;
    logic [          WIDTH-1:0] rd_data;
    logic [$clog2(DEPTH+1)-1:0] count;

    kg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(wr_valid),
        .wr_ready(wr_ready),
        .wr_data (wr_data),
        .rd_valid(rd_valid),
        .rd_ready(rd_ready),
        .rd_data (rd_data),
        .count   (count)
    );

    // Model
    logic [WIDTH-1:0] expected[$];
    int unsigned next_word = 0;
    int unsigned delivered = 0;
    int unsigned both_cycles = 0;
    int wr_percent = 80;
    int rd_percent = 80;
    bit rst_n_past = 1'b0;
    bit first_after_reset = 1'b0;

    // Writer and reader
    always @(posedge clk) begin
      first_after_reset = rst_n && !rst_n_past;
      rst_n_past = rst_n;
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (rd_valid && rd_ready) begin
          if (expected.size() == 0 || rd_data != expected[0]) begin
            $error("tb_fifo: depth %0d read %h, expected %h", DEPTH, rd_data,
                   (expected.size() != 0) ? expected[0] : 'x);
            errors++;
          end
          if (expected.size() != 0) void'(expected.pop_front());
          delivered++;
        end
        if (wr_valid && wr_ready) begin
          expected.push_back(wr_data);
          next_word++;
        end
        if (wr_valid && wr_ready && rd_valid && rd_ready) both_cycles++;
      end
      if (!wr_valid || wr_ready || !rst_n) begin
        wr_valid <= (next_word < WORDS) && (first_after_reset || ($urandom_range(
            1, 100
        ) <= wr_percent));
        wr_data <= WIDTH'($urandom);
      end
      rd_ready <= first_after_reset || ($urandom_range(1, 100) <= rd_percent);
    end

    // Count against the model
    always @(negedge clk) begin
      if (rst_n && int'(count) != expected.size()) begin
        $error("tb_fifo: depth %0d count %0d, model %0d", DEPTH, count, expected.size());
        errors++;
      end
    end

    // Backpressure phases, one reset in mid-traffic, then drain
    initial begin
      wait (rst_n);
      for (int phase = 0; phase < 8; phase++) begin
        wr_percent = $urandom_range(20, 100);
        rd_percent = $urandom_range(20, 100);
        if (phase == 3) begin
          wr_percent = 100;
          rd_percent = 100;
        end
        repeat (400) @(posedge clk);
      end
      wr_percent = 100;
      rd_percent = 100;
      wait (next_word >= WORDS && expected.size() == 0);
      $display("tb_fifo: depth %0d, %0d written, %0d read, %0d cycles with both", DEPTH, next_word,
               delivered, both_cycles);
      if (both_cycles < 300) begin
        $error("tb_fifo: depth %0d wrote and read in one cycle only %0d times", DEPTH, both_cycles);
        errors++;
      end
      done[dut_index] = 1'b1;
    end
  end

  // ==========================================================================
  // Reset and end
  // ==========================================================================

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (1000) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_n <= 1'b1;
    wait (done[0] && done[1] && done[2]);
    if (errors != 0) begin
      $fatal(1, "tb_fifo: FAIL with %0d errors", errors);
    end
    $display("tb_fifo: PASS");
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) begin
      $fatal(1, "tb_fifo: watchdog, %0d cycles", cycles);
    end
  end

endmodule
