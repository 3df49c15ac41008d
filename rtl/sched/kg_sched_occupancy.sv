// ============================================================================
// kg_sched_occupancy.sv : engine busy and total cycle counters
// ============================================================================

module kg_sched_occupancy
  import kg_pkg::*;
#(
    parameter int NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                                    clear,
    input  logic [NUM_ENGINES-1:0]                  engine_busy,
    output logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] busy_count,
    output logic [ENGINES_MAX-1:0][OCCUPANCY_W-1:0] total_count
);

  localparam int HALF_W = OCCUPANCY_W / 2;

  // The 48-bit counters carry between halves through a register. The low
  // half is shown one cycle late so that both halves match.
  for (genvar engine = 0; engine < ENGINES_MAX; engine++) begin : gen_engine
    if (engine < NUM_ENGINES) begin : gen_counted
      for (genvar kind = 0; kind < 2; kind++) begin : gen_kind
        logic [HALF_W-1:0] low_q;
        logic [HALF_W-1:0] low_shown_q;
        logic [HALF_W-1:0] high_q;
        logic              carry_q;
        logic              count;

        assign count = (kind == 0) ? engine_busy[engine] : 1'b1;

        always_ff @(posedge clk) begin
          if (!rst_n || clear) begin
            low_q       <= '0;
            low_shown_q <= '0;
            high_q      <= '0;
            carry_q     <= 1'b0;
          end else begin
            low_q       <= low_q + HALF_W'(count);
            carry_q     <= count && (low_q == '1);
            high_q      <= high_q + HALF_W'(carry_q);
            low_shown_q <= low_q;
          end
        end

        if (kind == 0) begin : gen_busy
          assign busy_count[engine] = {high_q, low_shown_q};
        end else begin : gen_total
          assign total_count[engine] = {high_q, low_shown_q};
        end
      end
    end else begin : gen_absent
      assign busy_count[engine]  = '0;
      assign total_count[engine] = '0;
    end
  end

endmodule
