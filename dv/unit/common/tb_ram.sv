// ============================================================================
// tb_ram.sv : random access to both RAM wrappers, macro and flop shapes
// ============================================================================

module tb_ram;

  timeunit 1ns; timeprecision 1ps;

  localparam int OPERATIONS = 20000;
  localparam int CYCLE_LIMIT = 100000;

  logic clk = 1'b0;

  always #1 clk = !clk;

  int unsigned errors = 0;
  bit          done       [5];

  // ==========================================================================
  // Single-port shapes
  // ==========================================================================

  // 600 x 40 maps to three 256 x 64 macros (last row partly used), 4096 x 70
  // to two rows of two 2048 x 39 macros, and 64 x 48 to flops
  localparam int SP_SHAPES = 3;
  localparam int SP_DEPTH[SP_SHAPES] = '{600, 4096, 64};
  localparam int SP_WIDTH[SP_SHAPES] = '{40, 70, 48};

  for (genvar shape = 0; shape < SP_SHAPES; shape++) begin : gen_sp
    localparam int DEPTH = SP_DEPTH[shape];
    localparam int WIDTH = SP_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en = 1'b0;
    logic              we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [ WIDTH-1:0] wdata = '0;
    logic [ WIDTH-1:0] rdata;

    kg_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [((WIDTH+31)/32)*32-1:0] wide;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        wide[bit_index+:32] = $urandom;
      end
      return wide[WIDTH-1:0];
    endfunction

    logic        [WIDTH-1:0] model                 [int];
    logic        [WIDTH-1:0] expected;
    bit                      expected_known = 1'b0;
    int unsigned             reads_checked = 0;

    initial begin
      for (int operation = 0; operation < OPERATIONS; operation++) begin
        logic [ADDR_W-1:0] next_addr;
        bit                next_en;
        bit                next_we;
        logic [ WIDTH-1:0] next_wdata;

        // A small address pool gives reads of written words, and the ends
        // of the range reach the last row
        case ($urandom_range(
            0, 3
        ))
          0: next_addr = ADDR_W'(DEPTH - 1 - $urandom_range(0, 3));
          1: next_addr = ADDR_W'($urandom_range(0, 15));
          default: next_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
        endcase
        next_en = ($urandom_range(0, 3) != 0);
        next_we = ($urandom_range(0, 1) != 0);
        next_wdata = random_word();

        en    <= next_en;
        we    <= next_we;
        addr  <= next_addr;
        wdata <= next_wdata;
        @(posedge clk);

        // Model update at the edge, check one cycle later
        if (next_en && next_we) begin
          model[int'(next_addr)] = next_wdata;
        end else if (next_en) begin
          expected_known = model.exists(int'(next_addr));
          if (expected_known) expected = model[int'(next_addr)];
        end
        #0.5;
        if (expected_known) begin
          if (rdata !== expected) begin
            $error("tb_ram: sp %0d x %0d read %h, expected %h", DEPTH, WIDTH, rdata, expected);
            errors++;
          end
          reads_checked++;
        end
      end
      $display("tb_ram: sp %0d x %0d, %0d cycles checked", DEPTH, WIDTH, reads_checked);
      done[shape] = 1'b1;
    end
  end

  // ==========================================================================
  // One-read one-write shapes
  // ==========================================================================

  // 200 x 80 maps to two rows of two 128 x 64 register files, 32 x 64 to flops
  localparam int RW_SHAPES = 2;
  localparam int RW_DEPTH[RW_SHAPES] = '{200, 32};
  localparam int RW_WIDTH[RW_SHAPES] = '{80, 64};

  for (genvar shape = 0; shape < RW_SHAPES; shape++) begin : gen_rw
    localparam int DEPTH = RW_DEPTH[shape];
    localparam int WIDTH = RW_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [ WIDTH-1:0] wr_data = '0;
    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [ WIDTH-1:0] rd_data;

    kg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [((WIDTH+31)/32)*32-1:0] wide;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        wide[bit_index+:32] = $urandom;
      end
      return wide[WIDTH-1:0];
    endfunction

    logic        [WIDTH-1:0] model                 [int];
    logic        [WIDTH-1:0] expected;
    bit                      expected_known = 1'b0;
    int unsigned             reads_checked = 0;
    int unsigned             collisions = 0;

    initial begin
      for (int operation = 0; operation < OPERATIONS; operation++) begin
        logic [ADDR_W-1:0] next_wr_addr;
        logic [ADDR_W-1:0] next_rd_addr;
        bit                next_wr_en;
        bit                next_rd_en;
        logic [ WIDTH-1:0] next_wr_data;

        next_wr_addr = ADDR_W
            '(($urandom_range(0, 1) != 0) ? $urandom_range(0, 15) : $urandom_range(0, DEPTH - 1));
        next_rd_addr = ADDR_W
            '(($urandom_range(0, 1) != 0) ? $urandom_range(0, 15) : $urandom_range(0, DEPTH - 1));
        if ($urandom_range(0, 7) == 0) next_rd_addr = next_wr_addr;
        next_wr_en   = ($urandom_range(0, 2) != 0);
        next_rd_en   = ($urandom_range(0, 2) != 0);
        next_wr_data = random_word();

        wr_en   <= next_wr_en;
        wr_addr <= next_wr_addr;
        wr_data <= next_wr_data;
        rd_en   <= next_rd_en;
        rd_addr <= next_rd_addr;
        @(posedge clk);

        // The read sees the model before this cycle's write
        if (next_rd_en) begin
          expected_known = model.exists(int'(next_rd_addr));
          if (expected_known) expected = model[int'(next_rd_addr)];
          if (expected_known && next_wr_en && next_wr_addr == next_rd_addr) collisions++;
        end
        if (next_wr_en) begin
          model[int'(next_wr_addr)] = next_wr_data;
        end
        #0.5;
        if (expected_known) begin
          if (rd_data !== expected) begin
            $error("tb_ram: 1r1w %0d x %0d read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
            errors++;
          end
          reads_checked++;
        end
      end
      $display("tb_ram: 1r1w %0d x %0d, %0d cycles checked, %0d same-address reads", DEPTH, WIDTH,
               reads_checked, collisions);
      if (collisions == 0) begin
        $error("tb_ram: 1r1w %0d x %0d had no same-address read and write", DEPTH, WIDTH);
        errors++;
      end
      done[SP_SHAPES+shape] = 1'b1;
    end
  end

  // ==========================================================================
  // Mapping and end
  // ==========================================================================

  // These references fail to elaborate if a shape maps to other macros
  if (1) begin : gen_mapping
    wire [63:0] macro_600x40 = gen_sp[0].dut.gen_macros.gen_row[2].gen_column[0]
        .gen_256x64.macro_inst.rd_out;
    wire [38:0] macro_4096x70 = gen_sp[1].dut.gen_macros.gen_row[1].gen_column[1]
        .gen_2048x39.macro_inst.rd_out;
    wire [63:0] macro_200x80 = gen_rw[0].dut.gen_macros.gen_row[1].gen_column[1]
        .gen_128x64.macro_inst.rdata_out;
  end

  initial begin
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    if (errors != 0) begin
      $fatal(1, "tb_ram: FAIL with %0d errors", errors);
    end
    $display("tb_ram: PASS");
    $finish;
  end

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) begin
      $fatal(1, "tb_ram: watchdog, %0d cycles", cycles);
    end
  end

endmodule
