// ============================================================================
// kg_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module kg_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;

  if (DEPTH < 2 || WIDTH < 1) begin : gen_shape_check
    $error("kg_ram_sp: DEPTH must be 2 or more and WIDTH 1 or more");
  end

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Macro shapes, and their area with the 2 um placement halo in 0.01 um2
  localparam int MACRO_KINDS = 4;
  localparam int MACRO_256X64 = 0;
  localparam int MACRO_256X128 = 1;
  localparam int MACRO_2048X39 = 2;
  localparam int MACRO_256X32 = 3;

  function automatic int macro_depth(input int kind);
    return (kind == MACRO_2048X39) ? 2048 : 256;
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      MACRO_256X64:  return 64;
      MACRO_256X128: return 128;
      MACRO_2048X39: return 39;
      MACRO_256X32:  return 32;
      default:       return 0;
    endcase
  endfunction

  function automatic longint macro_area(input int kind);
    case (kind)
      MACRO_256X64:  return 95312;
      MACRO_256X128: return 182336;
      MACRO_2048X39: return 415070;
      MACRO_256X32:  return 56856;
      default:       return 0;
    endcase
  endfunction

  function automatic int macro_count(input int kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  // Smallest total area, then fewest macros
  function automatic int pick_macro();
    int best = 0;
    for (int kind = 1; kind < MACRO_KINDS; kind++) begin
      longint area = macro_area(kind) * macro_count(kind);
      longint best_area = macro_area(best) * macro_count(best);
      if (area < best_area || (area == best_area && macro_count(kind) < macro_count(best))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int MACRO_DEPTH = macro_depth(MACRO);
  localparam int MACRO_WIDTH = macro_width(MACRO);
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

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory_q[addr];
      end
    end

  end else begin : gen_macros

    // ========================================================================
    // Macro array
    // ========================================================================

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_q;
    logic                    read_pending_q;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata      [ROW_SLOTS];
    logic [       WIDTH-1:0] rdata_hold_q;

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_decode
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_single_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row        = '0;
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    // Tiles
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : gen_row
      logic row_enable;
      assign row_enable = en && (row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        if (MACRO == MACRO_256X64) begin : gen_256x64
          fakeram_256x64 macro_inst (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X128) begin : gen_256x128
          fakeram_256x128 macro_inst (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_2048X39) begin : gen_2048x39
          fakeram7_2048x39 macro_inst (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_256x32
          fakeram7_256x32 macro_inst (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Row numbers past the last row read zero rather than an undefined
    // word, so the select is the same in simulation and in the netlist.
    for (genvar row_index = ROWS; row_index < ROW_SLOTS; row_index++) begin : gen_empty_row
      assign row_rdata[row_index] = '0;
    end

    // Read select
    // The macro output is not defined after a cycle without a read, so the
    // wrapper holds the last word read itself. read_pending_q is loaded every
    // cycle, so it needs no reset.
    always_ff @(posedge clk) begin
      read_pending_q <= en && !we;
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        rdata_hold_q <= rdata;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last column are never read
    logic [PADDED_WIDTH-1:0] selected_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_rdata = row_rdata[read_row_q];
    assign rdata = read_pending_q ? selected_rdata[WIDTH-1:0] : rdata_hold_q;

  end

endmodule
