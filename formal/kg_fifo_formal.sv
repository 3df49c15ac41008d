// ============================================================================
// kg_fifo_formal.sv : proof harness for kg_fifo
// ============================================================================

module kg_fifo_formal #(
    parameter int DEPTH = 2,
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    input logic             tag_write,
    input logic [WIDTH-1:0] first_word,
    input logic [WIDTH-1:0] second_word
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef enum logic [1:0] {
    TAG_IDLE,
    TAG_HELD,
    TAG_DONE
  } tag_state_e;

  logic               wr_ready;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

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
  // Occupancy model
  // ==========================================================================

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held_q;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ==========================================================================
  // Two tagged words
  // ==========================================================================

  // Any write may be tagged, so every word must leave at its own position
  // with its own data, and the second tagged word after the first. The
  // tagged values are held inputs because the front end drops the anyconst
  // attribute.
  logic [WIDTH-1:0] first_word_q;
  logic [WIDTH-1:0] second_word_q;

  always_ff @(posedge clk) begin
    first_word_q  <= first_word;
    second_word_q <= second_word;
  end

  always_comb begin
    if (started_q) begin
      assume (first_word == first_word_q && second_word == second_word_q);
    end
  end

  tag_state_e               first_state_q;
  tag_state_e               second_state_q;
  logic       [COUNT_W-1:0] first_ahead_q;
  logic       [COUNT_W-1:0] second_ahead_q;
  logic                     tag_first;
  logic                     tag_second;
  logic       [COUNT_W-1:0] ahead_at_write;

  assign tag_first = push && tag_write && first_state_q == TAG_IDLE;
  assign tag_second = push && tag_write && first_state_q != TAG_IDLE && second_state_q == TAG_IDLE;
  assign ahead_at_write = held_q - COUNT_W'(pop);

  always_comb begin
    if (tag_first) begin
      assume (wr_data == first_word);
    end
    if (tag_second) begin
      assume (wr_data == second_word);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state_q  <= TAG_IDLE;
      second_state_q <= TAG_IDLE;
      first_ahead_q  <= '0;
      second_ahead_q <= '0;
    end else begin
      if (tag_first) begin
        first_state_q <= TAG_HELD;
        first_ahead_q <= ahead_at_write;
      end else if (pop && first_state_q == TAG_HELD) begin
        if (first_ahead_q == '0) begin
          first_state_q <= TAG_DONE;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end

      if (tag_second) begin
        second_state_q <= TAG_HELD;
        second_ahead_q <= ahead_at_write;
      end else if (pop && second_state_q == TAG_HELD) begin
        if (second_ahead_q == '0) begin
          second_state_q <= TAG_DONE;
        end else begin
          second_ahead_q <= second_ahead_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ports closed in reset
  always_comb begin
    if (!rst_n) begin
      assert (!wr_ready && !rd_valid);
    end
  end

  // Count, overflow and underflow
  always_comb begin
    if (rst_n) begin
      assert (count == held_q);
      assert (int'(held_q) <= DEPTH);
      assert (wr_ready == (int'(held_q) < DEPTH));
      assert (rd_valid == (held_q != '0));
    end
  end

  // Full throughput
  always_comb begin
    if (rst_n && held_q != '0 && int'(held_q) < DEPTH) begin
      assert (wr_ready && rd_valid);
    end
  end

  // Order, nothing lost or duplicated
  always_comb begin
    if (rst_n && pop && first_state_q == TAG_HELD && first_ahead_q == '0) begin
      assert (rd_data == first_word);
    end
    if (rst_n && pop && second_state_q == TAG_HELD && second_ahead_q == '0) begin
      assert (rd_data == second_word);
      assert (first_state_q == TAG_DONE);
    end
    if (started_q && first_state_q == TAG_HELD) begin
      assert (first_ahead_q < held_q);
    end
    if (started_q && second_state_q == TAG_HELD) begin
      assert (second_ahead_q < held_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (int'(held_q) == DEPTH && pop);
      cover (held_q != '0 && push && pop);
      cover (second_state_q == TAG_DONE && first_word != second_word);
    end
  end

endmodule
