// ============================================================================
// kg_acq_fft_rom.sv : twiddle lookup by octant
// ============================================================================

module kg_acq_fft_rom
  import kg_pkg::*;
  import kg_acq_fft_twiddle_pkg::*;
#(
    parameter int COPIES = 1
) (
    input  logic                                                     clk,
    input  logic [$clog2(ACQ_TWIDDLE_POINTS)-1:0]                    index,
    output logic [                    COPIES-1:0][ACQ_TWIDDLE_W-1:0] cosine,
    output logic [                    COPIES-1:0][ACQ_TWIDDLE_W-1:0] sine
);

  localparam int TABLE_INDEX_W = $clog2(ACQ_TWIDDLE_POINTS);
  localparam int OFFSET_W = TABLE_INDEX_W - 3;
  localparam int ENTRY_W = OFFSET_W + 1;

  if (ACQ_TWIDDLE_POINTS / 8 != TWIDDLE_OCTANT_POINTS) begin : gen_table_check
    $error("kg_acq_fft_rom: the table does not match ACQ_TWIDDLE_POINTS");
  end

  // ==========================================================================
  // Octant
  // ==========================================================================

  localparam int QUARTER_W = OFFSET_W - 2;

  logic [                  2:0] octant;
  logic [         OFFSET_W-1:0] offset;
  logic [          ENTRY_W-1:0] entry;
  logic [ENTRY_W-QUARTER_W-1:0] entry_top_q;
  logic [                  2:0] octant_1_q;

  assign octant = index[TABLE_INDEX_W-1:OFFSET_W];
  assign offset = index[OFFSET_W-1:0];

  // Odd octants read the table backwards from its far end
  assign entry  = octant[0] ? ENTRY_W'(TWIDDLE_OCTANT_POINTS) - ENTRY_W'(offset) : ENTRY_W'(offset);

  always_ff @(posedge clk) begin
    octant_1_q  <= octant;
    entry_top_q <= entry[ENTRY_W-1:QUARTER_W];
  end

  // ==========================================================================
  // Table
  // ==========================================================================

  // The table is read in quarters, each from a copy of the entry of its
  // own, to keep the fan-out of the entry register low. The copies carry
  // dont_touch so that synthesis keeps them apart.
  logic [  TWIDDLE_FIELD_W-1:0] table_cosine_q;
  logic [  TWIDDLE_FIELD_W-1:0] table_sine_q;
  logic [                  2:0] octant_2_q;
  logic [2*TWIDDLE_FIELD_W-1:0] quarter_word   [4];

  for (genvar quarter = 0; quarter < 4; quarter++) begin : gen_quarter
    (* dont_touch = "true" *) logic [QUARTER_W-1:0] entry_copy_q;

    always_ff @(posedge clk) begin
      entry_copy_q <= entry[QUARTER_W-1:0];
    end

    assign quarter_word[quarter] = TWIDDLE_OCTANT[{1'b0, 2'(quarter), entry_copy_q}];
  end

  // Entry 2048 is read on its own, so the table index stays a power of two
  always_ff @(posedge clk) begin
    octant_2_q <= octant_1_q;
    if (entry_top_q[2]) begin
      {table_cosine_q, table_sine_q} <= TWIDDLE_OCTANT[TWIDDLE_OCTANT_POINTS];
    end else begin
      {table_cosine_q, table_sine_q} <= quarter_word[entry_top_q[1:0]];
    end
  end

  // ==========================================================================
  // Mirror and sign
  // ==========================================================================

  logic signed [ACQ_TWIDDLE_W-1:0] c;
  logic signed [ACQ_TWIDDLE_W-1:0] s;
  logic signed [ACQ_TWIDDLE_W-1:0] mirror_cosine;
  logic signed [ACQ_TWIDDLE_W-1:0] mirror_sine;

  assign c = ACQ_TWIDDLE_W'(table_cosine_q);
  assign s = ACQ_TWIDDLE_W'(table_sine_q);

  always_comb begin
    case (octant_2_q)
      3'd0: begin
        mirror_cosine = c;
        mirror_sine   = s;
      end
      3'd1: begin
        mirror_cosine = s;
        mirror_sine   = c;
      end
      3'd2: begin
        mirror_cosine = -s;
        mirror_sine   = c;
      end
      3'd3: begin
        mirror_cosine = -c;
        mirror_sine   = s;
      end
      3'd4: begin
        mirror_cosine = -c;
        mirror_sine   = -s;
      end
      3'd5: begin
        mirror_cosine = -s;
        mirror_sine   = -c;
      end
      3'd6: begin
        mirror_cosine = s;
        mirror_sine   = -c;
      end
      default: begin
        mirror_cosine = c;
        mirror_sine   = -s;
      end
    endcase
  end

  // The mirrored pair is registered once before the copies, so that the
  // negation does not drive every copy.
  logic signed [ACQ_TWIDDLE_W-1:0] mirror_cosine_q;
  logic signed [ACQ_TWIDDLE_W-1:0] mirror_sine_q;

  always_ff @(posedge clk) begin
    mirror_cosine_q <= mirror_cosine;
    mirror_sine_q   <= mirror_sine;
  end

  // Output copies
  // Each copy feeds a few multipliers only. The copies carry dont_touch so
  // that synthesis keeps them apart.
  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    (* dont_touch = "true" *)logic signed [ACQ_TWIDDLE_W-1:0] cosine_q;
    (* dont_touch = "true" *)logic signed [ACQ_TWIDDLE_W-1:0] sine_q;

    always_ff @(posedge clk) begin
      cosine_q <= mirror_cosine_q;
      sine_q   <= mirror_sine_q;
    end

    assign cosine[copy] = cosine_q;
    assign sine[copy]   = sine_q;
  end

endmodule
