// ============================================================================
// kg_ring_checker.sv : assertions on the sample rings
// ============================================================================

module kg_ring_checker
  import kg_pkg::*;
#(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                          restart,
    input logic [BANDS-1:0]              sample_valid,
    input logic [BANDS-1:0]              sample_first,
    input logic [BANDS-1:0][INDEX_W-1:0] sample_index,
    input logic [BANDS-1:0]              armed,
    input logic [BANDS-1:0]              take,
    input logic [BANDS-1:0]              word_pending,
    input logic [BANDS-1:0]              served,

    input logic [            NUM_ENGINES-1:0] copy_write,
    input logic [                  BANDS-1:0] band_write,
    input logic [BAND_W+RING_WORD_ADDR_W-1:0] write_address,

    input logic [BANDS-1:0]                    status_valid,
    input logic [BANDS-1:0][BLOCK_INDEX_W-1:0] status_newest,
    input logic [BANDS-1:0]                    status_writing_valid,
    input logic [BANDS-1:0][BLOCK_INDEX_W-1:0] status_writing,
    input logic [BANDS-1:0]                    status_complete,

    input logic [NUM_ENGINES:0]                       read_valid,
    input logic [NUM_ENGINES:0]                       read_ready,
    input logic [NUM_ENGINES:0][          BAND_W-1:0] read_band,
    input logic [NUM_ENGINES:0][RING_WORD_ADDR_W-1:0] read_word,
    input logic [NUM_ENGINES:0]                       response_valid,

    input logic [NUM_ENGINES-1:0]                              ram_enable,
    input logic [NUM_ENGINES-1:0]                              ram_write,
    input logic [NUM_ENGINES-1:0][BAND_W+RING_WORD_ADDR_W-1:0] ram_address
);

  localparam int PORTS = NUM_ENGINES + 1;
  localparam int PORT_ACQ = NUM_ENGINES;
  localparam int READ_LATENCY = 2;
  localparam int SAMPLE_SPACING = 12;
  localparam int WRITE_WAIT_MAX = BANDS;
  localparam int LANE_W = $clog2(LANES_PER_WORD);

  logic [PORTS-1:0] grant;
  logic             write_valid;

  assign grant       = read_valid & read_ready;
  assign write_valid = copy_write[0];

  // ==========================================================================
  // Sample input
  // ==========================================================================

  logic [BANDS-1:0][INDEX_W-1:0] last_index;

  always_ff @(posedge clk) begin
    for (int band = 0; band < BANDS; band++) begin
      if (take[band]) begin
        last_index[band] <= sample_index[band];
      end
    end
  end

  // Status of the cycle before
  logic [BANDS-1:0]                    valid_before;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] newest_before;
  logic [BANDS-1:0]                    writing_valid_before;
  logic [BANDS-1:0][BLOCK_INDEX_W-1:0] writing_before;

  always_ff @(posedge clk) begin
    valid_before         <= status_valid;
    newest_before        <= status_newest;
    writing_valid_before <= status_writing_valid;
    writing_before       <= status_writing;
  end

  for (genvar band = 0; band < BANDS; band++) begin : gen_band

    // Input rate and order
    a_sample_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[band] |=> !sample_valid[band] [* SAMPLE_SPACING - 1]);

    a_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[band] && !sample_first[band] |-> sample_index[band] == last_index[band] + 1);

    a_first_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[band] && sample_first[band] |-> !armed[band] || restart);

    // Write queue
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[band] |-> !word_pending[band] || served[band]);

    a_write_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_pending[band] [* WRITE_WAIT_MAX] |=> !word_pending[band]);

    // Block status
    a_cleared_by_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart |=> !status_valid[band] && !status_writing_valid[band] && !status_complete[band]);

    a_complete_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_complete[band] |-> status_valid[band]);

    a_newest_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_complete[band] && valid_before[band]
        |-> status_newest[band] == newest_before[band] + 1);

    a_newest_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_valid[band] && !status_complete[band]
        |-> valid_before[band] && status_newest[band] == newest_before[band]);

    a_newest_le_writing :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_valid[band]
        |-> status_writing_valid[band] && status_newest[band] <= status_writing[band]);

    a_writing_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_writing_valid[band] && writing_valid_before[band]
        |-> status_writing[band] >= writing_before[band]);

    c_first_mid_word :
    cover property (@(posedge clk) disable iff (!rst_n)
        take[band] && sample_first[band] && sample_index[band][LANE_W-1:0] != '0);
  end

  c_three_pending :
  cover property (@(posedge clk) disable iff (!rst_n) &word_pending);

  // ==========================================================================
  // Copy ports
  // ==========================================================================

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> read_ready == '0);

  a_no_response_after_reset :
  assert property (@(posedge clk) !rst_n |=> response_valid == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {read_ready, response_valid, status_valid, status_writing_valid, status_complete}
  ));

  // Write flag copies
  a_write_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n) copy_write == {NUM_ENGINES{write_valid}});

  a_band_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_write == (write_valid ? BANDS'(1) << write_address[RING_WORD_ADDR_W+:BAND_W] : '0));

  // Broadcast writes
  a_write_all_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write == {NUM_ENGINES{write_valid}} && (!write_valid || &ram_enable));

  for (genvar copy = 0; copy < NUM_ENGINES; copy++) begin : gen_copy
    a_write_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid |-> ram_address[copy] == write_address);
  end

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    localparam int COPY = (port == PORT_ACQ) ? 0 : port;

    a_band_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[port] |-> read_band[port] < BAND_W'(BANDS));

    // A write and a read never share a port
    a_no_read_under_write :
    assert property (@(posedge clk) disable iff (!rst_n) grant[port] |-> !write_valid);

    a_read_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[port]
        |-> ram_enable[COPY] && !ram_write[COPY]
            && ram_address[COPY] == {read_band[port], read_word[port]});

    // Only writes and the acquisition port hold a reader off. rst_n is in
    // the antecedent because disable iff sees its current value, and the
    // sampled ready of the release edge is still low.
    if (port == 0) begin : gen_shared
      a_ready :
      assert property (@(posedge clk)
          rst_n && !write_valid && !read_valid[PORT_ACQ] |-> read_ready[port]);
    end else begin : gen_own
      a_ready :
      assert property (@(posedge clk) rst_n && !write_valid |-> read_ready[port]);
    end

    // Fixed latency, so responses keep request order and count
    a_response_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[port] |-> ##READ_LATENCY response_valid[port]);

    a_response_requested :
    assert property (@(posedge clk) disable iff (!rst_n) response_valid[port] |-> $past(
        grant[port], READ_LATENCY
    ));

    c_stalled_by_write :
    cover property (@(posedge clk) disable iff (!rst_n) read_valid[port] && write_valid);
  end

  // Acquisition priority
  a_acq_first :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid[PORT_ACQ] |-> !read_ready[0]);

  a_copy0_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant[0] && grant[PORT_ACQ]));

  c_acq_over_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid[PORT_ACQ] && read_valid[0] && !write_valid);

endmodule
