// ============================================================================
// kg_clear_tree.sv : registered fan-out of a synchronous clear
// ============================================================================

module kg_clear_tree #(
    parameter int COPIES = 4,
    parameter int STAGES = 1,
    parameter int ROOTS  = 1
) (
    input  logic              clk,
    input  logic              clear,
    output logic [COPIES-1:0] clear_q
);

  // Every level is a set of equal flops. They carry dont_touch so that
  // synthesis neither merges the copies nor moves the clear back onto one
  // net. The flops hold no state of their own, so they take no reset.
  if (STAGES == 1) begin : gen_one_level
    (* dont_touch = "true" *)
    logic [COPIES-1:0] copy_q;

    always_ff @(posedge clk) begin
      copy_q <= {COPIES{clear}};
    end

    assign clear_q = copy_q;
  end else begin : gen_levels
    (* dont_touch = "true" *)
    logic [STAGES-2:0][ROOTS-1:0] root_q;
    (* dont_touch = "true" *)
    logic [COPIES-1:0] copy_q;

    always_ff @(posedge clk) begin
      root_q[0] <= {ROOTS{clear}};
    end

    for (genvar level = 1; level < STAGES - 1; level++) begin : gen_root
      always_ff @(posedge clk) begin
        root_q[level] <= root_q[level-1];
      end
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
      always_ff @(posedge clk) begin
        copy_q[copy] <= root_q[STAGES-2][copy%ROOTS];
      end
    end

    assign clear_q = copy_q;
  end

endmodule
