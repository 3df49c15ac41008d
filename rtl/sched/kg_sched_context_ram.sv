// ============================================================================
// kg_sched_context_ram.sv : context RAM with a read address per macro group
// ============================================================================

module kg_sched_context_ram #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Stage B pick, read in stage C
    input logic                     pick_valid,
    input logic [$clog2(DEPTH)-1:0] pick_address,

    // Side read, launched in a cycle without a pick and read in the next
    input logic                     side_launch,
    input logic [$clog2(DEPTH)-1:0] side_address,

    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,

    output logic [WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COLUMN_W = 64;
  localparam int FLOP_BITS_MAX = 4096;

  // ==========================================================================
  // Groups
  // ==========================================================================

  // Each group of about four macro columns has its own copy of the read
  // address and enable registers, so that no register drives the pins of
  // more than four macros and no logic sits between a register and a macro.
  // A group is kept wide enough to stay in macros, and a narrow last group
  // joins the one before it.
  localparam int COLUMNS = (WIDTH + COLUMN_W - 1) / COLUMN_W;
  localparam int GROUP_COLUMNS_MIN = FLOP_BITS_MAX / (DEPTH * COLUMN_W) + 1;
  localparam int GROUP_COLUMNS = (GROUP_COLUMNS_MIN > 4) ? GROUP_COLUMNS_MIN : 4;
  localparam int GROUP_W = GROUP_COLUMNS * COLUMN_W;
  localparam int GROUPS_FULL = (COLUMNS + GROUP_COLUMNS - 1) / GROUP_COLUMNS;
  localparam int LAST_W_FULL = WIDTH - (GROUPS_FULL - 1) * GROUP_W;
  localparam int GROUPS = (GROUPS_FULL > 1 && DEPTH * LAST_W_FULL <= FLOP_BITS_MAX) ?
      GROUPS_FULL - 1 : GROUPS_FULL;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    localparam int LOW = group * GROUP_W;
    localparam int GROUP_WIDTH = (group == GROUPS - 1) ? WIDTH - LOW : GROUP_W;

    (* keep = "true" *)
    logic read_enable_q;
    (* keep = "true" *)
    logic [ADDR_W-1:0] read_address_q;

    // A pick and a side launch never share a cycle
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        read_enable_q <= 1'b0;
      end else begin
        read_enable_q <= pick_valid || side_launch;
      end
    end

    // The address is loaded in every cycle, because it is only read with
    // the enable. That keeps the late pick decision off these registers.
    always_ff @(posedge clk) begin
      read_address_q <= side_launch ? side_address : pick_address;
    end

    kg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(GROUP_WIDTH)
    ) ram_inst (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data[LOW+:GROUP_WIDTH]),
        .rd_en  (read_enable_q),
        .rd_addr(read_address_q),
        .rd_data(rd_data[LOW+:GROUP_WIDTH])
    );
  end

endmodule
