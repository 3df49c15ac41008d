// ============================================================================
// kg_cdc_handshake.sv : four-phase multi-bit clock-domain crossing
// ============================================================================

module kg_cdc_handshake #(
    parameter int WIDTH = 32
) (
    // Source side
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,

    // Destination side
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data
);

  // ==========================================================================
  // Link handshake
  // ==========================================================================

  // Both sides run the link handshake of kg_async_fifo. A side in reset
  // raises its link request and holds it until the other side acknowledges,
  // and the other side drops its own request or acknowledge of the data
  // handshake while it sees the link request. A side takes part in the data
  // handshake only while both link requests and both link acknowledges are
  // low, so the data request and acknowledge are both low before either
  // side runs again, no reset pulse is missed, and neither side can wait on
  // the other forever.
  //
  // The word in flight when either side is reset is delivered at most once.
  // The destination still takes it if it saw the request before it stopped,
  // which is safe because the source loads no new word until the link is up
  // again. A word accepted shortly after the destination reset began, before
  // the source has seen it, is lost.

  logic             src_link_req_q;
  logic             src_link_ack_q;
  logic             dst_link_req_q;
  logic             dst_link_ack_q;
  logic             dst_ack_q;

  // ==========================================================================
  // Source side
  // ==========================================================================

  logic [      1:0] dst_link_sync;
  logic             dst_link_req_sync;
  logic             dst_link_ack_sync;
  logic             src_run;
  logic             src_req_q;
  logic             src_ack_sync;
  logic [WIDTH-1:0] src_data_q;
  logic             src_accept;

  kg_sync2 #(
      .WIDTH(2)
  ) dst_link_sync_inst (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    ({dst_link_req_q, dst_link_ack_q}),
      .q    (dst_link_sync)
  );

  // Resets to busy, so the source stays not ready until it has seen the
  // real acknowledge low
  kg_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) ack_sync_inst (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_sync)
  );

  assign dst_link_req_sync = dst_link_sync[1];
  assign dst_link_ack_sync = dst_link_sync[0];
  assign src_run = !src_link_req_q && !src_link_ack_q && !dst_link_req_sync && !dst_link_ack_sync;

  // The link request falls once the acknowledge is seen and the data
  // request is low
  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_link_req_q <= 1'b1;
      src_link_ack_q <= 1'b0;
    end else begin
      src_link_ack_q <= dst_link_req_sync;
      if (src_link_req_q && dst_link_ack_sync && !src_req_q) begin
        src_link_req_q <= 1'b0;
      end
    end
  end

  assign src_ready  = src_rst_n && src_run && !src_req_q && !src_ack_sync;
  assign src_accept = src_valid && src_ready;

  // Request
  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (!src_run) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_req_q && src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  // Held from acceptance until the next acceptance
  always_ff @(posedge src_clk) begin
    if (src_accept) begin
      src_data_q <= src_data;
    end
  end

  // ==========================================================================
  // Destination side
  // ==========================================================================

  logic [      1:0] src_link_sync;
  logic             src_link_req_sync;
  logic             src_link_ack_sync;
  logic             dst_run;
  logic             dst_req_sync;
  logic             dst_capture;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  kg_sync2 #(
      .WIDTH(2)
  ) src_link_sync_inst (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    ({src_link_req_q, src_link_ack_q}),
      .q    (src_link_sync)
  );

  kg_sync2 #(
      .WIDTH(1)
  ) req_sync_inst (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_sync)
  );

  assign src_link_req_sync = src_link_sync[1];
  assign src_link_ack_sync = src_link_sync[0];
  assign dst_run = !dst_link_req_q && !dst_link_ack_q && !src_link_req_sync && !src_link_ack_sync;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_link_req_q <= 1'b1;
      dst_link_ack_q <= 1'b0;
    end else begin
      dst_link_ack_q <= src_link_req_sync;
      if (dst_link_req_q && src_link_ack_sync && !dst_ack_q) begin
        dst_link_req_q <= 1'b0;
      end
    end
  end

  assign dst_capture = dst_rst_n && dst_run && dst_req_sync && !dst_ack_q;

  // Acknowledge and pulse
  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= dst_capture;
      if (!dst_run) begin
        dst_ack_q <= 1'b0;
      end else if (dst_capture) begin
        dst_ack_q <= 1'b1;
      end else if (dst_ack_q && !dst_req_sync) begin
        dst_ack_q <= 1'b0;
      end
    end
  end

  // The source word is stable whenever the synchronized request is high,
  // so it is sampled here without a synchronizer.
  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_rst_n && dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
