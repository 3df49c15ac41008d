// ============================================================================
// kg_acq_cache.sv : spectrum cache and its slot table
// ============================================================================

module kg_acq_cache
  import kg_pkg::*;
#(
    parameter  int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORD_ADDR_W    = $clog2(FFT_MAX_POINTS / 2)
) (
    input logic clk,
    input logic rst_n,

    input  logic [            3:0] slot,
    input  logic [ ACQ_SIZE_W-1:0] size_log2,
    output logic                   slot_exists,
    output logic                   slot_ready,
    output logic [  ACQ_EXP_W-1:0] slot_exponent,
    output logic [WORD_ADDR_W-1:0] slot_base,

    input logic                 build_begin,
    input logic                 build_end,
    input logic [ACQ_EXP_W-1:0] build_exponent,

    input  logic                   read_enable,
    input  logic [WORD_ADDR_W-1:0] read_address,
    output logic [           63:0] read_data,

    input logic                   write_enable,
    input logic [WORD_ADDR_W-1:0] write_address,
    input logic [           63:0] write_data
);

  localparam int POINTS = 2 * FFT_MAX_POINTS;
  localparam int WORDS = POINTS / 4;
  localparam int SLOTS = 16;
  localparam int POINT_W = 4 + ACQ_LOG2_MAX + 1;

  typedef logic [POINT_W-1:0] point_t;

  // ==========================================================================
  // Slot table
  // ==========================================================================

  logic   [SLOTS-1:0]                 valid_q;
  logic   [SLOTS-1:0][ACQ_SIZE_W-1:0] size_q;
  logic   [SLOTS-1:0][ ACQ_EXP_W-1:0] exponent_q;
  point_t [SLOTS-1:0]                 begin_q;
  point_t [SLOTS-1:0]                 end_q;
  point_t                             slot_begin;
  point_t                             slot_end;
  logic   [SLOTS-1:0]                 overlap;

  // Slot s of N points holds points s N to (s + 1) N - 1
  assign slot_begin    = point_t'(slot) << size_log2;
  assign slot_end      = (point_t'(slot) + 1'b1) << size_log2;
  assign slot_exists   = (slot_end <= point_t'(POINTS));
  assign slot_ready    = slot_exists && valid_q[slot] && (size_q[slot] == size_log2);
  assign slot_exponent = exponent_q[slot];
  assign slot_base     = WORD_ADDR_W'(slot_begin >> 2);

  always_comb begin
    for (int entry = 0; entry < SLOTS; entry++) begin
      overlap[entry] = (begin_q[entry] < slot_end) && (slot_begin < end_q[entry]);
    end
  end

  // A build first drops every slot that shares a point with it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (build_begin) begin
      valid_q <= valid_q & ~overlap & ~(SLOTS'(1) << slot);
    end else if (build_end) begin
      valid_q[slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (build_end) begin
      size_q[slot]     <= size_log2;
      exponent_q[slot] <= build_exponent;
      begin_q[slot]    <= slot_begin;
      end_q[slot]      <= slot_end;
    end
  end

  // ==========================================================================
  // Spectrum RAM
  // ==========================================================================

  // The RAM is split into groups of at most 2,048 words (eight macros). Each
  // group registers the access in copies of its own, which carry dont_touch
  // so that synthesis keeps them apart, because one flop would otherwise
  // drive the pins of every macro. The register adds a cycle, so read data
  // follows its request by two cycles and is held until the next read.
  localparam int GROUP_DEPTH_MAX = 2048;
  localparam int GROUP_DEPTH = (WORDS > GROUP_DEPTH_MAX) ? GROUP_DEPTH_MAX : WORDS;
  localparam int GROUP_ADDR_W = $clog2(GROUP_DEPTH);
  localparam int GROUPS = WORDS / GROUP_DEPTH;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic                   access;
  logic [WORD_ADDR_W-1:0] address;
  logic [    GROUP_W-1:0] group;
  logic [           63:0] group_read_data[GROUPS];

  // A search reads and a build writes, never both in one job
  assign access  = read_enable || write_enable;
  assign address = write_enable ? write_address : read_address;

  if (GROUPS > 1) begin : gen_group_decode
    assign group = address[WORD_ADDR_W-1:GROUP_ADDR_W];
  end else begin : gen_single_group
    assign group = '0;
  end

  for (genvar index = 0; index < GROUPS; index++) begin : gen_group
    (* dont_touch = "true" *) logic enable_q;
    (* dont_touch = "true" *) logic write_q;
    (* dont_touch = "true" *) logic [GROUP_ADDR_W-1:0] address_q;
    (* dont_touch = "true" *) logic [63:0] write_data_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
      end else begin
        enable_q <= access && (group == GROUP_W'(index));
      end
    end

    always_ff @(posedge clk) begin
      if (access) begin
        write_q   <= write_enable;
        address_q <= address[GROUP_ADDR_W-1:0];
      end
      if (write_enable) begin
        write_data_q <= write_data;
      end
    end

    kg_ram_sp #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(64)
    ) u_ram (
        .clk  (clk),
        .en   (enable_q),
        .we   (write_q),
        .addr (address_q),
        .wdata(write_data_q),
        .rdata(group_read_data[index])
    );
  end

  // Group select, following the last read
  if (GROUPS > 1) begin : gen_read_select
    logic               read_issued_q;
    logic [GROUP_W-1:0] request_group_q;
    logic [GROUP_W-1:0] read_group_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_issued_q <= 1'b0;
      end else begin
        read_issued_q <= read_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        request_group_q <= group;
      end
      if (read_issued_q) begin
        read_group_q <= request_group_q;
      end
    end

    assign read_data = group_read_data[read_group_q];
  end else begin : gen_single_read
    assign read_data = group_read_data[0];
  end

endmodule
