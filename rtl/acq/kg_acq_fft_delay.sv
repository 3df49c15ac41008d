// ============================================================================
// kg_acq_fft_delay.sv : fixed delay line of a transform stage
// ============================================================================

module kg_acq_fft_delay #(
    parameter int DEPTH  = 8,
    parameter int WIDTH  = 64,
    parameter int COPIES = kg_acq_fft_pkg::delay_groups(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [COPIES-1:0] enable,
    input  logic [ WIDTH-1:0] in_data,
    output logic [ WIDTH-1:0] out_data
);

  localparam int RAM_MIN_DEPTH = 8;

  if (DEPTH < RAM_MIN_DEPTH) begin : gen_registers

    // ========================================================================
    // Register chain
    // ========================================================================

    logic [WIDTH-1:0] chain_q[DEPTH];

    always_ff @(posedge clk) begin
      if (enable[0]) begin
        chain_q[0] <= in_data;
        for (int i = 1; i < DEPTH; i++) begin
          chain_q[i] <= chain_q[i-1];
        end
      end
    end

    assign out_data = chain_q[DEPTH-1];

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_reset;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_reset = rst_n;

  end else begin : gen_ram

    // ========================================================================
    // Circular buffer
    // ========================================================================

    // The buffer is split into groups of at most 1,024 words (eight
    // register-file macros), each with its own copy of the pointers and of
    // the input register. The copies carry dont_touch so that synthesis keeps
    // them apart, as one flop would otherwise drive the pins of every macro.
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int GROUP_DEPTH_MAX = kg_acq_fft_pkg::DELAY_GROUP_DEPTH;
    localparam int GROUP_DEPTH = (DEPTH > GROUP_DEPTH_MAX) ? GROUP_DEPTH_MAX : DEPTH;
    localparam int GROUP_ADDR_W = $clog2(GROUP_DEPTH);
    localparam int GROUPS = DEPTH / GROUP_DEPTH;
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

    if (COPIES != GROUPS) begin : gen_copies_check
      $error("kg_acq_fft_delay: COPIES must match the groups of the line");
    end

    // The input register, the RAM read and the output register take three
    // cycles of the delay, so the read runs three words ahead of the write.
    localparam int READ_AHEAD = 3;

    logic [WIDTH-1:0] group_read_data[GROUPS];
    logic [WIDTH-1:0] out_q;

    for (genvar group = 0; group < GROUPS; group++) begin : gen_group
      (* dont_touch = "true" *) logic [ADDR_W-1:0] write_pointer_q;
      (* dont_touch = "true" *) logic [ADDR_W-1:0] read_pointer_q;
      (* dont_touch = "true" *) logic [WIDTH-1:0] in_q;
      logic write_here;
      logic read_here;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_q <= '0;
          read_pointer_q  <= ADDR_W'(READ_AHEAD);
        end else if (enable[group]) begin
          write_pointer_q <= write_pointer_q + 1'b1;
          read_pointer_q  <= read_pointer_q + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (enable[group]) begin
          in_q <= in_data;
        end
      end

      if (GROUPS > 1) begin : gen_select
        assign write_here = enable[group] &&
            (write_pointer_q[ADDR_W-1:GROUP_ADDR_W] == GROUP_W'(group));
        assign read_here = enable[group] &&
            (read_pointer_q[ADDR_W-1:GROUP_ADDR_W] == GROUP_W'(group));
      end else begin : gen_whole
        assign write_here = enable[group];
        assign read_here  = enable[group];
      end

      kg_ram_1r1w #(
          .DEPTH(GROUP_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_here),
          .wr_addr(write_pointer_q[GROUP_ADDR_W-1:0]),
          .wr_data(in_q),
          .rd_en  (read_here),
          .rd_addr(read_pointer_q[GROUP_ADDR_W-1:0]),
          .rd_data(group_read_data[group])
      );
    end

    // Group select
    // Each group holds its last word read, so the select follows the group
    // of the last enabled read.
    if (GROUPS > 1) begin : gen_read_select
      logic [GROUP_W-1:0] read_group_q;

      always_ff @(posedge clk) begin
        if (enable[0]) begin
          read_group_q <= gen_group[0].read_pointer_q[ADDR_W-1:GROUP_ADDR_W];
        end
      end

      always_ff @(posedge clk) begin
        if (enable[0]) begin
          out_q <= group_read_data[read_group_q];
        end
      end
    end else begin : gen_single_read
      always_ff @(posedge clk) begin
        if (enable[0]) begin
          out_q <= group_read_data[0];
        end
      end
    end

    assign out_data = out_q;

  end

endmodule
