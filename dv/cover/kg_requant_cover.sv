// ============================================================================
// kg_requant_cover.sv : cover points of the adaptive requantizer
// ============================================================================

module kg_requant_cover (
    input logic clk,
    input logic rst_n,
    input logic adapt,
    input logic adaptive,
    input logic too_many,
    input logic too_few
);

  // Index 0 steps down, index 1 steps up
  logic [1:0] step;

  assign step = {too_few, too_many};

  for (genvar direction = 0; direction < 2; direction++) begin : gen_direction
    c_scale_step :
    cover property (@(posedge clk) disable iff (!rst_n) adapt && adaptive && step[direction]);
  end

endmodule
