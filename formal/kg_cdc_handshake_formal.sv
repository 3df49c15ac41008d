// ============================================================================
// kg_cdc_handshake_formal.sv : proof harness for kg_cdc_handshake
// ============================================================================

module kg_cdc_handshake_formal #(
    parameter int WIDTH = 4
) (
    input logic             src_clk,
    input logic             dst_clk,
    input logic             src_release,
    input logic             dst_release,
    input logic             src_offer,
    input logic [WIDTH-1:0] src_offer_data,
    input logic             tag_accept,
    input logic [WIDTH-1:0] tagged_word
);

  localparam int ORDINAL_W = 2;

  // ==========================================================================
  // Resets and source
  // ==========================================================================

  // Each side starts in reset for at least one of its own edges and leaves
  // it for good
  logic             src_rst_n = 1'b0;
  logic             dst_rst_n = 1'b0;
  logic             src_valid = 1'b0;
  logic [WIDTH-1:0] src_data;
  logic             src_ready;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic             accept;

  assign accept = src_valid && src_ready;

  always_ff @(posedge src_clk) begin
    src_rst_n <= src_rst_n || src_release;
  end

  always_ff @(posedge dst_clk) begin
    dst_rst_n <= dst_rst_n || dst_release;
  end

  // An offered word is held until accepted
  always_ff @(posedge src_clk) begin
    if (!src_valid || accept) begin
      src_valid <= src_offer;
      src_data  <= src_offer_data;
    end
  end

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
  // Word ordinals
  // ==========================================================================

  logic [ORDINAL_W-1:0] accepted_q = '0;
  logic [ORDINAL_W-1:0] delivered_q = '0;
  logic [ORDINAL_W-1:0] in_flight;
  logic                 delivery;

  // A pulse counts once, on the destination edge that samples it
  assign in_flight = accepted_q - delivered_q;
  assign delivery  = dst_valid;

  always_ff @(posedge src_clk) begin
    if (accept) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (delivery) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // ==========================================================================
  // Tagged word
  // ==========================================================================

  // The tagged value is a held input because the front end drops the
  // anyconst attribute
  logic [    WIDTH-1:0] tagged_word_q;
  logic                 word_held_q = 1'b0;
  logic                 tagged_q = 1'b0;
  logic                 tag_delivered_q = 1'b0;
  logic [ORDINAL_W-1:0] tag_ordinal_q;
  logic                 tag;
  logic                 tag_out;

  always_ff @(posedge src_clk) begin
    tagged_word_q <= tagged_word;
    word_held_q   <= 1'b1;
  end

  always_comb begin
    if (word_held_q) begin
      assume (tagged_word == tagged_word_q);
    end
  end

  assign tag     = accept && tag_accept && !tagged_q;
  assign tag_out = delivery && tagged_q && !tag_delivered_q && delivered_q == tag_ordinal_q;

  always_comb begin
    if (tag) begin
      assume (src_data == tagged_word);
    end
  end

  always_ff @(posedge src_clk) begin
    if (tag) begin
      tagged_q      <= 1'b1;
      tag_ordinal_q <= accepted_q;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (tag_out) begin
      tag_delivered_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ports closed in reset
  always_comb begin
    if (!src_rst_n) begin
      assert (!src_ready);
    end
    if (!dst_rst_n) begin
      assert (!dst_valid);
    end
  end

  // One pulse per accepted word, one word in flight
  always_comb begin
    assert (in_flight <= ORDINAL_W'(1));
    if (accept) begin
      assert (in_flight == '0);
    end
    if (delivery) begin
      assert (in_flight == ORDINAL_W'(1));
    end
  end

  // Data equal
  always_comb begin
    if (tag_out) begin
      assert (dst_data == tagged_word);
    end
    if (tagged_q && !tag_delivered_q) begin
      assert (tag_ordinal_q == delivered_q && in_flight == ORDINAL_W'(1));
    end
  end

  // Delivery within a bound of destination edges, whatever the source clock
  localparam int DELIVERY_EDGES = 4;

  logic [2:0] wait_edges_q = '0;

  always_ff @(posedge dst_clk) begin
    if (in_flight == '0 || delivery) begin
      wait_edges_q <= '0;
    end else if (wait_edges_q != '1) begin
      wait_edges_q <= wait_edges_q + 1'b1;
    end
  end

  always_comb begin
    if (dst_rst_n) begin
      assert (int'(wait_edges_q) < DELIVERY_EDGES);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    cover (tag_delivered_q && accept);
  end

endmodule
