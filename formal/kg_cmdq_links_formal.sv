// ============================================================================
// kg_cmdq_links_formal.sv : proof harness for kg_cmdq_links
// ============================================================================

module kg_cmdq_links_formal #(
    parameter  int ENTRIES = 8,
    parameter  int LISTS   = 3,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int LIST_W  = $clog2(LISTS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take,
    input logic               take_start,
    input logic               release_entry,
    input logic [ LIST_W-1:0] list,
    input logic               mark,
    input logic [ENTRY_W-1:0] mark_index,
    input logic [ENTRY_W-1:0] walk_index
);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LIST_W-1:0] owner_t;

  localparam owner_t FREE = owner_t'(LISTS);
  localparam logic [ENTRY_W:0] ALL_ENTRIES = (ENTRY_W + 1)'(ENTRIES);

  // ==========================================================================
  // Start in reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // List ends, kept as the command queue keeps them
  // ==========================================================================

  entry_t             head_q        [LISTS];
  entry_t             tail_q        [LISTS];
  logic   [LISTS-1:0] nonempty_q;
  entry_t             head_next;
  logic               head_staged;
  logic               head_start;
  entry_t             walk_next;
  entry_t             free_head;
  logic   [ENTRY_W:0] used;
  entry_t             list_head;
  entry_t             list_tail;
  logic               list_nonempty;

  assign list_head     = head_q[list];
  assign list_tail     = tail_q[list];
  assign list_nonempty = nonempty_q[list];

  // A take needs a free entry and a release a nonempty list, and the two
  // never share a cycle
  always_comb begin
    assume (int'(list) < LISTS);
    assume (!(take && release_entry));
    if (take) begin
      assume (used != ALL_ENTRIES);
    end
    if (release_entry) begin
      assume (list_nonempty);
    end
  end

  kg_cmdq_links #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (take),
      .take_start   (take_start),
      .append       (list_nonempty),
      .append_tail  (list_tail),
      .release_entry(release_entry),
      .release_index(list_head),
      .mark         (mark),
      .mark_index   (mark_index),
      .head_index   (list_head),
      .head_next    (head_next),
      .head_staged  (head_staged),
      .head_start   (head_start),
      .walk_index   (walk_index),
      .walk_next    (walk_next),
      .free_head    (free_head),
      .used         (used)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty_q <= '0;
    end else if (take) begin
      tail_q[list]     <= free_head;
      nonempty_q[list] <= 1'b1;
      if (!list_nonempty) begin
        head_q[list] <= free_head;
      end
    end else if (release_entry) begin
      if (list_head == list_tail) begin
        nonempty_q[list] <= 1'b0;
      end else begin
        head_q[list] <= head_next;
      end
    end
  end

  // ==========================================================================
  // Ownership model
  // ==========================================================================

  // Each entry carries its position in its own list, or in the free list, so
  // that the properties below are inductive. The free list is a stack, so its
  // last entry changes only when a release refills an empty free list.
  owner_t             owner_q     [ENTRIES];
  logic               start_mark_q[ENTRIES];
  logic   [ENTRY_W:0] position_q  [ENTRIES];
  logic   [ENTRY_W:0] length_q    [  LISTS];
  entry_t             free_last_q;
  logic   [ENTRY_W:0] free_count;
  logic   [ENTRY_W:0] owned_total;
  logic   [ENTRY_W:0] owned_count [  LISTS];

  assign free_count = ALL_ENTRIES - used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owner_q[entry]    <= FREE;
        position_q[entry] <= (ENTRY_W + 1)'(entry);
      end
      for (int index = 0; index < LISTS; index++) begin
        length_q[index] <= '0;
      end
      free_last_q <= entry_t'(ENTRIES - 1);
    end else if (take) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (owner_q[entry] == FREE) begin
          position_q[entry] <= position_q[entry] - 1'b1;
        end
      end
      owner_q[free_head]      <= list;
      start_mark_q[free_head] <= take_start;
      position_q[free_head]   <= length_q[list];
      length_q[list]          <= length_q[list] + 1'b1;
    end else if (release_entry) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (owner_q[entry] == FREE) begin
          position_q[entry] <= position_q[entry] + 1'b1;
        end else if (owner_q[entry] == list) begin
          position_q[entry] <= position_q[entry] - 1'b1;
        end
      end
      owner_q[list_head]    <= FREE;
      position_q[list_head] <= '0;
      length_q[list]        <= length_q[list] - 1'b1;
      if (used == ALL_ENTRIES) begin
        free_last_q <= list_head;
      end
    end
  end

  always_comb begin
    owned_total = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      owned_total = owned_total + (ENTRY_W + 1)'(owner_q[entry] != FREE);
    end
    for (int index = 0; index < LISTS; index++) begin
      owned_count[index] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owned_count[index] = owned_count[index] + (ENTRY_W + 1)'(owner_q[entry] == owner_t'(index));
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every entry is counted once
  always_comb begin
    if (started_q && rst_n) begin
      assert (used == owned_total);
      for (int index = 0; index < LISTS; index++) begin
        assert (owned_count[index] == length_q[index]);
        assert (nonempty_q[index] == (length_q[index] != '0));
      end
    end
  end

  // A take hands out a free entry, and the free head stays free
  always_comb begin
    if (started_q && rst_n && used != ALL_ENTRIES) begin
      assert (owner_q[free_head] == FREE);
    end
  end

  // List ends belong to their own list, and a one-entry list has head at tail
  always_comb begin
    if (started_q && rst_n) begin
      for (int index = 0; index < LISTS; index++) begin
        if (nonempty_q[index]) begin
          assert (owner_q[head_q[index]] == owner_t'(index));
          assert (owner_q[tail_q[index]] == owner_t'(index));
          assert ((head_q[index] == tail_q[index]) == (length_q[index] == (ENTRY_W + 1)'(1)));
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (owner_q[entry] != FREE) begin
          assert (dut.start_q[entry] == start_mark_q[entry]);
        end
      end
      if (list_nonempty) begin
        assert (head_start == start_mark_q[list_head]);
      end
    end
  end

  // Following a link never leaves a list before its tail, or the free list
  // before its last entry, and steps one position on
  always_comb begin
    if (started_q && rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (owner_q[entry] == FREE) begin
          assert (position_q[entry] < free_count);
          if (entry_t'(entry) != free_last_q) begin
            assert (owner_q[dut.link_q[entry]] == FREE);
            assert (position_q[dut.link_q[entry]] == position_q[entry] + 1'b1);
          end
        end else begin
          assert (position_q[entry] < length_q[owner_q[entry]]);
          if (entry_t'(entry) != tail_q[owner_q[entry]]) begin
            assert (owner_q[dut.link_q[entry]] == owner_q[entry]);
            assert (position_q[dut.link_q[entry]] == position_q[entry] + 1'b1);
          end
        end
      end
      if (used != ALL_ENTRIES) begin
        assert (owner_q[free_last_q] == FREE);
        assert (position_q[free_head] == '0);
        assert (position_q[free_last_q] == free_count - 1'b1);
      end
      for (int index = 0; index < LISTS; index++) begin
        if (nonempty_q[index]) begin
          assert (position_q[head_q[index]] == '0);
          assert (position_q[tail_q[index]] == length_q[index] - 1'b1);
        end
      end
      if (owner_q[walk_index] != FREE && walk_index != tail_q[owner_q[walk_index]]) begin
        assert (owner_q[walk_next] == owner_q[walk_index]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      cover (used == ALL_ENTRIES && nonempty_q[0] && nonempty_q[1]);
      cover (used == ALL_ENTRIES - 1'b1 && release_entry && free_head != entry_t'(ENTRIES - 1));
    end
  end

endmodule
