// ============================================================================
// kg_dma_cover.sv : cover points of the DMA unit
// ============================================================================

module kg_dma_cover
  import kg_pkg::*;
#(
    parameter int ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic            awvalid,
    input logic            awready,
    input logic [ID_W-1:0] awid,
    input logic            bvalid,
    input logic            bready,
    input logic [ID_W-1:0] bid,
    input logic [     1:0] bresp,
    input logic            arvalid,
    input logic            arready,
    input logic            rvalid,
    input logic            rready,
    input logic            rlast,
    input logic [     1:0] rresp,

    input logic [RINGS-1:0]      record_valid,
    input logic [RINGS-1:0]      record_ready,
    input logic [RINGS-1:0][3:0] record_kind,
    input logic [RINGS-1:0]      ring_full
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // ==========================================================================
  // Transactions outstanding
  // ==========================================================================

  logic                  aw_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_last_fire;
  logic [      4:0]      writes_q;
  logic [      4:0]      reads_q;
  logic [RINGS-1:0][4:0] ring_writes_q;

  assign aw_fire     = awvalid && awready;
  assign b_fire      = bvalid && bready;
  assign ar_fire     = arvalid && arready;
  assign r_last_fire = rvalid && rready && rlast;

  // Ring writes use the ring index as write ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q      <= '0;
      reads_q       <= '0;
      ring_writes_q <= '0;
    end else begin
      writes_q <= writes_q + 5'(aw_fire) - 5'(b_fire);
      reads_q  <= reads_q + 5'(ar_fire) - 5'(r_last_fire);
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_writes_q[ring] <= ring_writes_q[ring] +
            5'(aw_fire && awid == ID_W'(ring)) - 5'(b_fire && bid == ID_W'(ring));
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_writes_outstanding_max :
  cover property (@(posedge clk) disable iff (!rst_n) writes_q == 5'd8);

  c_reads_outstanding_max :
  cover property (@(posedge clk) disable iff (!rst_n) reads_q == 5'd8);

  c_error_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    b_fire && bresp != OKAY && int'(bid) < RINGS && ring_writes_q[bid[1:0]] > 5'd1);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) (record_valid & ring_full) != '0);

  // ==========================================================================
  // Responses and record kinds
  // ==========================================================================

  covergroup cg_axi_response with function sample (logic load, logic [1:0] response);
    cp_response: coverpoint {
      load, response
    } {
      bins ring_okay = {{1'b0, OKAY}};
      bins ring_slverr = {{1'b0, SLVERR}};
      bins ring_decerr = {{1'b0, DECERR}};
      bins load_okay = {{1'b1, OKAY}};
      bins load_slverr = {{1'b1, SLVERR}};
      bins load_decerr = {{1'b1, DECERR}};
    }
  endgroup

  covergroup cg_record_kind with function sample (logic [1:0] ring, logic [3:0] kind);
    cp_kind: coverpoint {
      ring, kind
    } {
      bins dump_dump = {{RING_DUMP, REC_DUMP}};
      bins dump_command = {{RING_DUMP, REC_COMMAND}};
      bins dump_stop = {{RING_DUMP, REC_CHANNEL_STOP}};
      bins measure_latch = {{RING_MEASURE, REC_TIC_LATCH}};
      bins measure_done = {{RING_MEASURE, REC_TIC_DONE}};
      bins measure_event = {{RING_MEASURE, REC_EVENT}};
      bins measure_pps = {{RING_MEASURE, REC_PPS}};
      bins measure_timebase = {{RING_MEASURE, REC_TIMEBASE}};
      bins acq_bin = {{RING_ACQ, REC_ACQ_BIN}};
      bins acq_summary = {{RING_ACQ, REC_ACQ_SUMMARY}};
      bins acq_job = {{RING_ACQ, REC_ACQ_JOB}};
      bins snapshot = {{RING_SNAPSHOT, REC_SNAPSHOT}};
    }
  endgroup

  cg_axi_response responses = new();
  cg_record_kind  kinds = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (b_fire && int'(bid) < RINGS) begin
        responses.sample(1'b0, bresp);
      end
      if (rvalid && rready) begin
        responses.sample(1'b1, rresp);
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (record_valid[ring] && record_ready[ring]) begin
          kinds.sample(2'(ring), record_kind[ring]);
        end
      end
    end
  end

endmodule
