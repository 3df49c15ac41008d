// ============================================================================
// kg_cmdq_links.sv : list links, free list and staged marks
// ============================================================================

module kg_cmdq_links #(
    parameter  int ENTRIES = 256,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Take the free-list head, and link it behind append_tail when append is set
    input logic               take,
    input logic               take_start,
    input logic               append,
    input logic [ENTRY_W-1:0] append_tail,

    // Return an entry to the free list
    input logic               release_entry,
    input logic [ENTRY_W-1:0] release_index,

    input logic               mark,
    input logic [ENTRY_W-1:0] mark_index,

    input  logic [ENTRY_W-1:0] head_index,
    output logic [ENTRY_W-1:0] head_next,
    output logic               head_staged,
    output logic               head_start,
    input  logic [ENTRY_W-1:0] walk_index,
    output logic [ENTRY_W-1:0] walk_next,

    output logic [ENTRY_W-1:0] free_head,
    output logic [  ENTRY_W:0] used
);

  typedef logic [ENTRY_W-1:0] entry_t;

  entry_t               link_q      [ENTRIES];
  logic   [ENTRIES-1:0] staged_q;
  logic   [ENTRIES-1:0] start_q;
  entry_t               free_head_q;
  logic   [  ENTRY_W:0] used_q;
  logic                 link_write;
  entry_t               link_index;
  logic   [  ENTRY_W:0] used_up;
  logic   [  ENTRY_W:0] used_down;

  // A take and a release never share a cycle, so one link write port serves both
  assign link_write = (take && append) || release_entry;
  assign link_index = take ? append_tail : release_index;
  assign used_up    = used_q + 1'b1;
  assign used_down  = used_q - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < ENTRIES; index++) begin
        link_q[index] <= entry_t'(index + 1);
      end
      free_head_q <= '0;
      used_q      <= '0;
    end else begin
      if (link_write) begin
        link_q[link_index] <= free_head_q;
      end
      if (take) begin
        free_head_q <= link_q[free_head_q];
        used_q      <= used_up;
      end
      if (release_entry) begin
        free_head_q <= release_index;
        used_q      <= used_down;
      end
    end
  end

  // Staged marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      if (take) begin
        staged_q[free_head_q] <= 1'b0;
      end
      if (mark) begin
        staged_q[mark_index] <= 1'b1;
      end
    end
  end

  // START marks, which end the retirement of a stopped channel's commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (take) begin
      start_q[free_head_q] <= take_start;
    end
  end

  assign head_next   = link_q[head_index];
  assign head_staged = staged_q[head_index];
  assign head_start  = start_q[head_index];
  assign walk_next   = link_q[walk_index];
  assign free_head   = free_head_q;
  assign used        = used_q;

endmodule
