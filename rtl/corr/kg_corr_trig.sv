// ============================================================================
// kg_corr_trig.sv : 64-phase carrier cosine and sine
// ============================================================================

module kg_corr_trig (
    input  logic        [5:0] index,
    output logic signed [5:0] cosine,
    output logic signed [5:0] sine
);

  // round(31 cos(2 pi i / 64)) for i = 0..16, the first quadrant
  function automatic logic signed [5:0] quarter(input logic [4:0] step);
    case (step)
      5'd0:    quarter = 6'sd31;
      5'd1:    quarter = 6'sd31;
      5'd2:    quarter = 6'sd30;
      5'd3:    quarter = 6'sd30;
      5'd4:    quarter = 6'sd29;
      5'd5:    quarter = 6'sd27;
      5'd6:    quarter = 6'sd26;
      5'd7:    quarter = 6'sd24;
      5'd8:    quarter = 6'sd22;
      5'd9:    quarter = 6'sd20;
      5'd10:   quarter = 6'sd17;
      5'd11:   quarter = 6'sd15;
      5'd12:   quarter = 6'sd12;
      5'd13:   quarter = 6'sd9;
      5'd14:   quarter = 6'sd6;
      5'd15:   quarter = 6'sd3;
      default: quarter = 6'sd0;
    endcase
  endfunction

  function automatic logic signed [5:0] cosine_of(input logic [5:0] phase);
    logic [4:0] step;
    logic [4:0] mirror;
    step   = {1'b0, phase[3:0]};
    mirror = 5'd16 - step;
    case (phase[5:4])
      2'd0:    cosine_of = quarter(step);
      2'd1:    cosine_of = -quarter(mirror);
      2'd2:    cosine_of = -quarter(step);
      default: cosine_of = quarter(mirror);
    endcase
  endfunction

  assign cosine = cosine_of(index);
  assign sine   = cosine_of(index - 6'd16);

endmodule
