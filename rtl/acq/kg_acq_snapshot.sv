// ============================================================================
// kg_acq_snapshot.sv : snapshot RAM with job slot and load writes
// ============================================================================

module kg_acq_snapshot
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORDS = 4 * FFT_MAX_POINTS / LANES_PER_WORD,
    localparam int WORD_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Job port, one access every fourth cycle, data three cycles after a read
    input  logic                   job_valid,
    output logic                   job_ready,
    input  logic                   job_write,
    input  logic [WORD_ADDR_W-1:0] job_word,
    input  logic [     WORD_W-1:0] job_wdata,
    output logic                   job_rsp_valid,
    output logic [     WORD_W-1:0] job_rsp_data,

    // Loads from memory, 16 samples a beat
    input  logic              load_valid,
    output logic              load_ready,
    input  logic [      12:0] load_word,
    input  logic [BEAT_W-1:0] load_data,
    output logic              load_taken
);

  localparam int SLOT_W = 2;
  localparam int BEAT_ADDR_W = WORD_ADDR_W - 1;
  localparam int LOAD_WORD_W = 13;

  // ==========================================================================
  // Slot
  // ==========================================================================

  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign job_ready = rst_n && slot_q == '0;

  logic job_access;

  assign job_access = job_valid && job_ready;

  // ==========================================================================
  // Load beats
  // ==========================================================================

  // A beat is held while its two halves are written in cycles the job does
  // not take, and the next is taken after it, so ready comes from a flop.
  // Beats past the end of the RAM are taken and dropped.
  logic                   beat_valid_q;
  logic                   beat_high_q;
  logic [BEAT_ADDR_W-1:0] beat_word_q;
  logic [     BEAT_W-1:0] beat_data_q;
  logic                   load_write;
  logic                   beat_done;
  logic                   beat_inside;

  assign load_write = beat_valid_q && !job_access;
  assign beat_done  = load_write && beat_high_q;
  assign load_ready = rst_n && !beat_valid_q;
  assign load_taken = load_valid && load_ready;

  if (LOAD_WORD_W > BEAT_ADDR_W) begin : gen_range
    assign beat_inside = load_word[LOAD_WORD_W-1:BEAT_ADDR_W] == '0;
  end else begin : gen_whole
    assign beat_inside = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_high_q  <= 1'b0;
    end else begin
      if (load_taken) begin
        beat_valid_q <= beat_inside;
        beat_high_q  <= 1'b0;
      end else if (beat_done) begin
        beat_valid_q <= 1'b0;
      end else if (load_write) begin
        beat_high_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_taken) begin
      beat_word_q <= load_word[BEAT_ADDR_W-1:0];
      beat_data_q <= load_data;
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic                   ram_enable;
  logic                   ram_write;
  logic [WORD_ADDR_W-1:0] ram_address;
  logic [     WORD_W-1:0] ram_wdata;
  logic [     WORD_W-1:0] ram_rdata;

  always_comb begin
    if (job_access) begin
      ram_enable  = 1'b1;
      ram_write   = job_write;
      ram_address = job_word;
      ram_wdata   = job_wdata;
    end else begin
      ram_enable  = load_write;
      ram_write   = 1'b1;
      ram_address = {beat_word_q, beat_high_q};
      ram_wdata   = beat_high_q ? beat_data_q[BEAT_W-1-:WORD_W] : beat_data_q[WORD_W-1:0];
    end
  end

  // The RAM is split into groups of at most 2,048 words (eight macros). Each
  // group registers the access in copies of its own, which carry dont_touch
  // so that synthesis keeps them apart, because one flop would otherwise
  // drive the pins of every macro.
  localparam int GROUP_DEPTH_MAX = 2048;
  localparam int GROUP_DEPTH = (WORDS > GROUP_DEPTH_MAX) ? GROUP_DEPTH_MAX : WORDS;
  localparam int GROUP_ADDR_W = $clog2(GROUP_DEPTH);
  localparam int GROUPS = WORDS / GROUP_DEPTH;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [GROUP_W-1:0] group;
  logic [ WORD_W-1:0] group_rdata[GROUPS];

  if (GROUPS > 1) begin : gen_group_decode
    assign group = ram_address[WORD_ADDR_W-1:GROUP_ADDR_W];
  end else begin : gen_single_group
    assign group = '0;
  end

  for (genvar index = 0; index < GROUPS; index++) begin : gen_group
    (* dont_touch = "true" *) logic enable_q;
    (* dont_touch = "true" *) logic write_q;
    (* dont_touch = "true" *) logic [GROUP_ADDR_W-1:0] address_q;
    (* dont_touch = "true" *) logic [WORD_W-1:0] wdata_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
      end else begin
        enable_q <= ram_enable && (group == GROUP_W'(index));
      end
    end

    always_ff @(posedge clk) begin
      if (ram_enable) begin
        write_q   <= ram_write;
        address_q <= ram_address[GROUP_ADDR_W-1:0];
      end
      if (ram_enable && ram_write) begin
        wdata_q <= ram_wdata;
      end
    end

    kg_ram_sp #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(WORD_W)
    ) snapshot_ram (
        .clk  (clk),
        .en   (enable_q),
        .we   (write_q),
        .addr (address_q),
        .wdata(wdata_q),
        .rdata(group_rdata[index])
    );
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic               read_requested_q;
  logic               read_issued_q;
  logic [GROUP_W-1:0] request_group_q;
  logic [GROUP_W-1:0] read_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_requested_q <= 1'b0;
      read_issued_q    <= 1'b0;
      job_rsp_valid    <= 1'b0;
    end else begin
      read_requested_q <= job_access && !job_write;
      read_issued_q    <= read_requested_q;
      job_rsp_valid    <= read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_access && !job_write) begin
      request_group_q <= group;
    end
    if (read_requested_q) begin
      read_group_q <= request_group_q;
    end
  end

  assign ram_rdata = group_rdata[read_group_q];

  always_ff @(posedge clk) begin
    if (read_issued_q) begin
      job_rsp_data <= ram_rdata;
    end
  end

endmodule
