// ============================================================================
// kg_acq_fft_rom.sv : twiddle lookup by octant
// ============================================================================

module kg_acq_fft_rom
  import kg_pkg::*;
  import kg_acq_fft_twiddle_pkg::*;
(
    input  logic                                         clk,
    input  logic        [$clog2(ACQ_TWIDDLE_POINTS)-1:0] index,
    output logic signed [             ACQ_TWIDDLE_W-1:0] cosine,
    output logic signed [             ACQ_TWIDDLE_W-1:0] sine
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

  logic [         2:0] octant;
  logic [OFFSET_W-1:0] offset;
  logic [ ENTRY_W-1:0] entry_q;
  logic [         2:0] octant_1_q;

  assign octant = index[TABLE_INDEX_W-1:OFFSET_W];
  assign offset = index[OFFSET_W-1:0];

  // Odd octants read the table backwards from its far end
  always_ff @(posedge clk) begin
    octant_1_q <= octant;
    entry_q    <= octant[0] ? ENTRY_W'(TWIDDLE_OCTANT_POINTS) - ENTRY_W'(offset) : ENTRY_W'(offset);
  end

  // ==========================================================================
  // Table
  // ==========================================================================

  logic [TWIDDLE_FIELD_W-1:0] table_cosine_q;
  logic [TWIDDLE_FIELD_W-1:0] table_sine_q;
  logic [                2:0] octant_2_q;

  // Entry 2048 is read on its own, so the table index stays a power of two
  always_ff @(posedge clk) begin
    octant_2_q <= octant_1_q;
    if (entry_q[OFFSET_W]) begin
      {table_cosine_q, table_sine_q} <= TWIDDLE_OCTANT[TWIDDLE_OCTANT_POINTS];
    end else begin
      {table_cosine_q, table_sine_q} <= TWIDDLE_OCTANT[{1'b0, entry_q[OFFSET_W-1:0]}];
    end
  end

  // ==========================================================================
  // Mirror and sign
  // ==========================================================================

  logic signed [ACQ_TWIDDLE_W-1:0] c;
  logic signed [ACQ_TWIDDLE_W-1:0] s;
  logic signed [ACQ_TWIDDLE_W-1:0] cosine_q;
  logic signed [ACQ_TWIDDLE_W-1:0] sine_q;

  assign c = ACQ_TWIDDLE_W'(table_cosine_q);
  assign s = ACQ_TWIDDLE_W'(table_sine_q);

  always_ff @(posedge clk) begin
    case (octant_2_q)
      3'd0: begin
        cosine_q <= c;
        sine_q   <= s;
      end
      3'd1: begin
        cosine_q <= s;
        sine_q   <= c;
      end
      3'd2: begin
        cosine_q <= -s;
        sine_q   <= c;
      end
      3'd3: begin
        cosine_q <= -c;
        sine_q   <= s;
      end
      3'd4: begin
        cosine_q <= -c;
        sine_q   <= -s;
      end
      3'd5: begin
        cosine_q <= -s;
        sine_q   <= -c;
      end
      3'd6: begin
        cosine_q <= s;
        sine_q   <= -c;
      end
      default: begin
        cosine_q <= c;
        sine_q   <= -s;
      end
    endcase
  end

  assign cosine = cosine_q;
  assign sine   = sine_q;

endmodule
