// ============================================================================
// kg_async_fifo_formal.sv : proof harness for kg_async_fifo
// ============================================================================

module kg_async_fifo_formal #(
    parameter int WIDTH      = 4,
    parameter int DEPTH_LOG2 = 2
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             wr_release,
    input logic             rd_release,
    input logic             wr_offer,
    input logic [WIDTH-1:0] wr_offer_data,
    input logic             rd_take,
    input logic             tag_write,
    input logic [WIDTH-1:0] first_word,
    input logic [WIDTH-1:0] second_word
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int ORDINAL_W = DEPTH_LOG2 + 2;

  // ==========================================================================
  // Resets and sources
  // ==========================================================================

  // Each side starts in reset for at least one of its own edges and leaves
  // it for good. Clears are not driven, because they require both sides idle.
  logic             wr_rst_n = 1'b0;
  logic             rd_rst_n = 1'b0;
  logic             wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data;
  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             push;
  logic             pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_take;

  always_ff @(posedge wr_clk) begin
    wr_rst_n <= wr_rst_n || wr_release;
  end

  always_ff @(posedge rd_clk) begin
    rd_rst_n <= rd_rst_n || rd_release;
  end

  // An offered word is held until taken
  always_ff @(posedge wr_clk) begin
    if (!wr_valid || push) begin
      wr_valid <= wr_offer;
      wr_data  <= wr_offer_data;
    end
  end

  kg_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_clear(1'b0),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_clear(1'b0),
      .rd_valid(rd_valid),
      .rd_ready(rd_take),
      .rd_data (rd_data)
  );

  // ==========================================================================
  // Word ordinals
  // ==========================================================================

  logic [ORDINAL_W-1:0] written_q = '0;
  logic [ORDINAL_W-1:0] read_q = '0;
  logic [ORDINAL_W-1:0] held;

  assign held = written_q - read_q;

  always_ff @(posedge wr_clk) begin
    if (push) begin
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (pop) begin
      read_q <= read_q + 1'b1;
    end
  end

  // ==========================================================================
  // Two tagged words
  // ==========================================================================

  // The tagged values are held inputs because the front end drops the
  // anyconst attribute. A flag set on one clock and read on the other is
  // split into a written and a read half.
  logic [    WIDTH-1:0] first_word_q;
  logic [    WIDTH-1:0] second_word_q;
  logic                 words_held_q = 1'b0;
  logic                 first_written_q = 1'b0;
  logic                 second_written_q = 1'b0;
  logic                 first_read_q = 1'b0;
  logic                 second_read_q = 1'b0;
  logic [ORDINAL_W-1:0] first_ordinal_q;
  logic [ORDINAL_W-1:0] second_ordinal_q;
  logic                 tag_first;
  logic                 tag_second;
  logic                 first_out;
  logic                 second_out;

  always_ff @(posedge wr_clk) begin
    first_word_q  <= first_word;
    second_word_q <= second_word;
    words_held_q  <= 1'b1;
  end

  always_comb begin
    if (words_held_q) begin
      assume (first_word == first_word_q && second_word == second_word_q);
    end
  end

  assign tag_first  = push && tag_write && !first_written_q;
  assign tag_second = push && tag_write && first_written_q && !second_written_q;
  assign first_out  = pop && first_written_q && !first_read_q && read_q == first_ordinal_q;
  assign second_out = pop && second_written_q && !second_read_q && read_q == second_ordinal_q;

  always_comb begin
    if (tag_first) begin
      assume (wr_data == first_word);
    end
    if (tag_second) begin
      assume (wr_data == second_word);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (tag_first) begin
      first_written_q <= 1'b1;
      first_ordinal_q <= written_q;
    end
    if (tag_second) begin
      second_written_q <= 1'b1;
      second_ordinal_q <= written_q;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (first_out) begin
      first_read_q <= 1'b1;
    end
    if (second_out) begin
      second_read_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ports closed in reset
  always_comb begin
    if (!wr_rst_n) begin
      assert (!wr_ready);
    end
    if (!rd_rst_n) begin
      assert (!rd_valid);
    end
  end

  // Overflow and underflow
  always_comb begin
    assert (int'(held) <= DEPTH);
    if (push) begin
      assert (int'(held) < DEPTH);
    end
    if (pop) begin
      assert (held != '0);
    end
  end

  // Order, nothing lost or duplicated
  always_comb begin
    if (first_out) begin
      assert (rd_data == first_word);
    end
    if (second_out) begin
      assert (rd_data == second_word);
      assert (first_read_q);
    end
    if (first_written_q && !first_read_q) begin
      assert (first_ordinal_q - read_q < held);
    end
    if (second_written_q && !second_read_q) begin
      assert (second_ordinal_q - read_q < held);
    end
  end

  // Gray pointers step one bit per edge. The pointers are not reset, and
  // the link handshake zeroes them in one step while the other side is
  // stopped.
  logic [DEPTH_LOG2:0] wr_gray_last_q;
  logic [DEPTH_LOG2:0] rd_gray_last_q;
  logic                wr_ran_q = 1'b0;
  logic                rd_ran_q = 1'b0;
  logic                wr_zeroed_q;
  logic                rd_zeroed_q;

  always_ff @(posedge wr_clk) begin
    wr_gray_last_q <= dut.wr_gray_q;
    wr_ran_q       <= wr_rst_n;
    wr_zeroed_q    <= wr_rst_n && dut.wr_link_clear;
  end

  always_ff @(posedge rd_clk) begin
    rd_gray_last_q <= dut.rd_gray_q;
    rd_ran_q       <= rd_rst_n;
    rd_zeroed_q    <= rd_rst_n && dut.rd_link_clear;
  end

  always_comb begin
    if (wr_ran_q && wr_rst_n) begin
      assert ($countones(dut.wr_gray_q ^ wr_gray_last_q) <= 1 ||
              (wr_zeroed_q && dut.wr_gray_q == '0));
    end
    if (rd_ran_q && rd_rst_n) begin
      assert ($countones(dut.rd_gray_q ^ rd_gray_last_q) <= 1 ||
              (rd_zeroed_q && dut.rd_gray_q == '0));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    cover (int'(held) == DEPTH && pop);
    cover (second_read_q && first_word != second_word);
  end

endmodule
