// ============================================================================
// kg_acq_accum_formal.sv : proof harness for kg_acq_accum
// ============================================================================

module kg_acq_accum_formal
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
#(
    parameter int FFT_MAX_POINTS = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         start,
    input logic        [ACQ_SIZE_W-1:0] size_log2,
    input block_t                       block_count,
    input logic        [     BIN_W-1:0] bin_count,
    input logic                         in_valid,
    input logic                         in_first,
    input logic                         in_last,
    input logic                         in_train,
    input logic        [ ACQ_EXP_W-1:0] in_exponent,
    input logic                         in_saturated,
    input power_pair_t                  in_power
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;

  // ==========================================================================
  // Start in reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  logic      item_valid;
  acq_item_t item;
  logic      busy;

  kg_acq_accum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (start),
      .size_log2   (size_log2),
      .block_count (block_count),
      .bin_count   (bin_count),
      .in_valid    (in_valid),
      .in_first    (in_first),
      .in_last     (in_last),
      .in_train    (in_train),
      .in_exponent (in_exponent),
      .in_saturated(in_saturated),
      .in_power    (in_power),
      .item_valid  (item_valid),
      .item        (item),
      .busy        (busy)
  );

  // ==========================================================================
  // Frames, as the accumulator checker requires them of the stream
  // ==========================================================================

  // Frames of any even number of pairs from 2 up are allowed, which includes
  // every size of the build. The stream is whole frames, back to back, and a
  // job starts only while the accumulator is idle.
  logic take;

  assign take = dut.take;

  always_comb begin
    if (start) begin
      assume (!busy);
      assume (size_log2 >= 4'd2 && size_log2 <= 4'(ACQ_LOG2_MAX));
    end
    if (take && in_last) begin
      assume (dut.pair_now == dut.pair_last_q);
    end
    if (take && in_first) begin
      assume (dut.pair_q == '0 || dut.pair_q == dut.pair_last_q + 1'b1);
    end
    if (take && !in_first) begin
      assume (dut.pair_q <= dut.pair_last_q);
    end
    if (dut.state_q != STATE_IDLE && dut.state_q != STATE_RUN) begin
      assume (!in_valid);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The bank ports, as the accumulator checker states them
  always_comb begin
    if (rst_n) begin
      assert (!(dut.bank_read[0] && dut.bank_write[0]));
      assert (!(dut.bank_read[1] && dut.bank_write[1]));
      assert (!(dut.bank_read[0] && dut.bank_read[1]));
      assert (!(dut.bank_write[0] && dut.bank_write[1]));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (dut.bank_read[0] && dut.bank_write[1]);
      cover (dut.bank_read[1] && dut.bank_write[0]);
      cover (dut.state_q == 2'd3 && dut.bank_write != '0);
    end
  end

endmodule
