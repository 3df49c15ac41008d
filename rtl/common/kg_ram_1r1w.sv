// ============================================================================
// kg_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module kg_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;

  if (DEPTH < 2 || WIDTH < 1) begin : gen_shape_check
    $error("kg_ram_1r1w: DEPTH must be 2 or more and WIDTH 1 or more");
  end

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Macro shapes, and their area with the 2 um placement halo in 0.01 um2
  localparam int MACRO_128X64 = 0;
  localparam int MACRO_64X64 = 1;
  localparam int MACRO_WIDTH = 64;

  function automatic int macro_depth(input int kind);
    return (kind == MACRO_128X64) ? 128 : 64;
  endfunction

  function automatic longint macro_area(input int kind);
    return (kind == MACRO_128X64) ? 46474 : 39552;
  endfunction

  function automatic int macro_count(input int kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH);
  endfunction

  // Smallest total area, then fewest macros
  function automatic int pick_macro();
    longint area_128 = macro_area(MACRO_128X64) * macro_count(MACRO_128X64);
    longint area_64 = macro_area(MACRO_64X64) * macro_count(MACRO_64X64);
    return (area_64 < area_128) ? MACRO_64X64 : MACRO_128X64;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int MACRO_DEPTH = macro_depth(MACRO);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_W;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : gen_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    // A read and a write of one address in one cycle return the old word
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory_q[rd_addr];
      end
    end

  end else begin : gen_macros

    // ========================================================================
    // Macro array
    // ========================================================================

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] read_row_q;
    logic                    read_pending_q;
    logic [PADDED_WIDTH-1:0] padded_wr_data;
    logic [PADDED_WIDTH-1:0] row_rd_data    [ROW_SLOTS];
    logic [       WIDTH-1:0] rd_data_hold_q;

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_decode
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row        = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_single_row
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign wr_row        = '0;
      assign rd_row        = '0;
    end

    assign padded_wr_data = PADDED_WIDTH'(wr_data);

    // Tiles
    // The register file returns the old word when a read and a write of one
    // address share an edge, which gives the wrapper the same rule as flops.
    // Its write mask is tied to all ones.
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : gen_row
      logic row_write;
      logic row_read;
      assign row_write = wr_en && (wr_row == ROW_W'(row_index));
      assign row_read  = rd_en && (rd_row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        if (MACRO == MACRO_128X64) begin : gen_128x64
          fakeregfile_128x64 macro_inst (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_64x64
          fakeregfile_64x64 macro_inst (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Row numbers past the last row read zero rather than an undefined
    // word, so the select is the same in simulation and in the netlist.
    for (genvar row_index = ROWS; row_index < ROW_SLOTS; row_index++) begin : gen_empty_row
      assign row_rd_data[row_index] = '0;
    end

    // Read select
    // The macro output is not defined after a cycle without a read, so the
    // wrapper holds the last word read itself. read_pending_q is loaded every
    // cycle, so it needs no reset.
    always_ff @(posedge clk) begin
      read_pending_q <= rd_en;
      if (rd_en) begin
        read_row_q <= rd_row;
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        rd_data_hold_q <= rd_data;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last column are never read
    logic [PADDED_WIDTH-1:0] selected_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_rd_data = row_rd_data[read_row_q];
    assign rd_data = read_pending_q ? selected_rd_data[WIDTH-1:0] : rd_data_hold_q;

  end

endmodule
