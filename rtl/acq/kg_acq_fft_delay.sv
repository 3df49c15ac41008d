// ============================================================================
// kg_acq_fft_delay.sv : fixed delay line of a transform stage
// ============================================================================

module kg_acq_fft_delay #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  localparam int RAM_MIN_DEPTH = 8;

  if (DEPTH < RAM_MIN_DEPTH) begin : gen_registers

    // ========================================================================
    // Register chain
    // ========================================================================

    logic [WIDTH-1:0] chain_q[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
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

    localparam int ADDR_W = $clog2(DEPTH);

    logic [ WIDTH-1:0] in_q;
    logic [ WIDTH-1:0] read_data;
    logic [ WIDTH-1:0] out_q;
    logic [ADDR_W-1:0] write_pointer_q;
    logic [ADDR_W-1:0] read_pointer;

    // The input register, the RAM read and the output register take three
    // cycles of the delay, so the read runs three words ahead of the write.
    assign read_pointer = write_pointer_q + ADDR_W'(3);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
      end else if (enable) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        in_q  <= in_data;
        out_q <= read_data;
      end
    end

    kg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (enable),
        .wr_addr(write_pointer_q),
        .wr_data(in_q),
        .rd_en  (enable),
        .rd_addr(read_pointer),
        .rd_data(read_data)
    );

    assign out_data = out_q;

  end

endmodule
