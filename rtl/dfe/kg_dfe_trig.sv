// ============================================================================
// kg_dfe_trig.sv : 64-phase sine and cosine table
// ============================================================================

module kg_dfe_trig
  import kg_pkg::*;
#(
    parameter int PHASE_W = 6
) (
    input logic [PHASE_W-1:0] phase_index,
    output logic signed [TRIG_W-1:0] cosine,
    output logic signed [TRIG_W-1:0] sine
);

  localparam int QUARTER_W = PHASE_W - 1;
  localparam logic [QUARTER_W-1:0] QUARTER_END = QUARTER_W'(1 << (PHASE_W - 2));

  if (PHASE_W != 6) begin : gen_phase_check
    $error("kg_dfe_trig: the table is written for 64 phases");
  end

  // round(127 sin(2 pi j / 64)) for j = 0 .. 16
  function automatic logic signed [TRIG_W-1:0] quarter(input logic [QUARTER_W-1:0] j);
    case (j)
      5'd0:    quarter = 8'sd0;
      5'd1:    quarter = 8'sd12;
      5'd2:    quarter = 8'sd25;
      5'd3:    quarter = 8'sd37;
      5'd4:    quarter = 8'sd49;
      5'd5:    quarter = 8'sd60;
      5'd6:    quarter = 8'sd71;
      5'd7:    quarter = 8'sd81;
      5'd8:    quarter = 8'sd90;
      5'd9:    quarter = 8'sd98;
      5'd10:   quarter = 8'sd106;
      5'd11:   quarter = 8'sd112;
      5'd12:   quarter = 8'sd117;
      5'd13:   quarter = 8'sd122;
      5'd14:   quarter = 8'sd125;
      5'd15:   quarter = 8'sd126;
      default: quarter = 8'sd127;
    endcase
  endfunction

  logic        [          1:0] quadrant;
  logic        [QUARTER_W-1:0] offset;
  logic        [QUARTER_W-1:0] mirror;
  logic signed [   TRIG_W-1:0] rising;
  logic signed [   TRIG_W-1:0] falling;

  assign quadrant = phase_index[PHASE_W-1-:2];
  assign offset   = {1'b0, phase_index[PHASE_W-3:0]};
  assign mirror   = QUARTER_END - offset;
  assign rising   = quarter(offset);
  assign falling  = quarter(mirror);

  // Quadrant symmetry
  always_comb begin
    case (quadrant)
      2'd0: begin
        sine   = rising;
        cosine = falling;
      end
      2'd1: begin
        sine   = falling;
        cosine = -rising;
      end
      2'd2: begin
        sine   = -rising;
        cosine = -falling;
      end
      default: begin
        sine   = -falling;
        cosine = rising;
      end
    endcase
  end

endmodule
