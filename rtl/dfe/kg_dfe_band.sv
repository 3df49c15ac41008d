// ============================================================================
// kg_dfe_band.sv : one sub-band chain of mixer and half-bands
// ============================================================================

module kg_dfe_band
  import kg_pkg::*;
#(
    parameter int STAGES = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic        [  NCO_W-1:0] frequency,
    input  logic                      in_valid,
    input  logic        [COUNT_W-1:0] in_count,
    input  logic signed [    ADC_W:0] in_level_i,
    input  logic signed [    ADC_W:0] in_level_q,
    output logic                      out_valid,
    output logic                      out_first,
    output logic        [INDEX_W-1:0] out_index,
    output logic signed [  DFE_W-1:0] out_i,
    output logic signed [  DFE_W-1:0] out_q
);

  // ==========================================================================
  // NCO and mixer
  // ==========================================================================

  localparam int PHASE_W = 6;

  logic [PHASE_W-1:0] phase_index;

  kg_dfe_nco #(
      .PHASE_W(PHASE_W)
  ) u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .frequency  (frequency),
      .step       (in_valid),
      .phase_index(phase_index)
  );

  logic                      mixer_valid;
  logic signed [MIXER_W-1:0] mixer_i;
  logic signed [MIXER_W-1:0] mixer_q;

  kg_dfe_mixer #(
      .PHASE_W(PHASE_W)
  ) u_mixer (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_level_i (in_level_i),
      .in_level_q (in_level_q),
      .phase_index(phase_index),
      .out_valid  (mixer_valid),
      .out_i      (mixer_i),
      .out_q      (mixer_q)
  );

  // ==========================================================================
  // Decimation phase
  // ==========================================================================

  // Stage k keeps the inputs at counts that are multiples of 2^(k+1). Its
  // first input has the first count at or after C0 that is a multiple of 2^k,
  // and the low bits of C0 tell whether that input produces an output.
  function automatic logic first_due(input logic [STAGES-1:0] low, input int stage);
    logic [STAGES:0] rounded;
    rounded   = {1'b0, low} + ({(STAGES + 1) {1'b1}} >> (STAGES + 1 - stage));
    first_due = !rounded[stage];
  endfunction

  logic started_q;
  logic phase_load;

  assign phase_load = in_valid && !started_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      started_q <= 1'b0;
    end else if (in_valid) begin
      started_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Half-band stages
  // ==========================================================================

  logic                    stage_valid[STAGES];
  logic signed [DFE_W-1:0] stage_i    [STAGES];
  logic signed [DFE_W-1:0] stage_q    [STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : gen_stage
    if (s == 0) begin : gen_first
      kg_dfe_halfband #(
          .IN_W(MIXER_W)
      ) u_halfband (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .phase_load(phase_load),
          .phase_due (first_due(in_count[STAGES-1:0], s)),
          .in_valid  (mixer_valid),
          .in_i      (mixer_i),
          .in_q      (mixer_q),
          .out_valid (stage_valid[s]),
          .out_i     (stage_i[s]),
          .out_q     (stage_q[s])
      );
    end else begin : gen_later
      kg_dfe_halfband #(
          .IN_W(DFE_W)
      ) u_halfband (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .phase_load(phase_load),
          .phase_due (first_due(in_count[STAGES-1:0], s)),
          .in_valid  (stage_valid[s-1]),
          .in_i      (stage_i[s-1]),
          .in_q      (stage_q[s-1]),
          .out_valid (stage_valid[s]),
          .out_i     (stage_i[s]),
          .out_q     (stage_q[s])
      );
    end
  end

  // ==========================================================================
  // Sample index
  // ==========================================================================

  logic out_valid_q;

  // The index of the first output is taken from the count of the first input
  // that will produce one. Each output then adds one, carried through the
  // 16-bit parts one cycle at a time.
  localparam int PART_W = 16;
  localparam int PARTS = INDEX_W / PART_W;

  logic [INDEX_W-1:0] index_q;
  logic [  PARTS-1:0] increment_q;
  logic               index_known_q;
  logic               capture;

  assign capture = in_valid && !index_known_q && (in_count[STAGES-1:0] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index_known_q <= 1'b0;
      index_q       <= '0;
      increment_q   <= '0;
    end else if (capture) begin
      index_known_q <= 1'b1;
      index_q       <= in_count >> STAGES;
    end else begin
      increment_q[0] <= out_valid_q;
      for (int p = 0; p < PARTS; p++) begin
        if (increment_q[p]) begin
          index_q[p*PART_W+:PART_W] <= index_q[p*PART_W+:PART_W] + 1'b1;
        end
        if (p + 1 < PARTS) begin
          increment_q[p+1] <= increment_q[p] && (&index_q[p*PART_W+:PART_W]);
        end
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic                    first_pending_q;
  logic                    out_first_q;
  logic signed [DFE_W-1:0] out_i_q;
  logic signed [DFE_W-1:0] out_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
      out_valid_q     <= 1'b0;
      out_first_q     <= 1'b0;
    end else if (clear) begin
      first_pending_q <= 1'b1;
      out_valid_q     <= 1'b0;
      out_first_q     <= 1'b0;
    end else begin
      if (stage_valid[STAGES-1]) begin
        first_pending_q <= 1'b0;
      end
      out_valid_q <= stage_valid[STAGES-1];
      out_first_q <= stage_valid[STAGES-1] && first_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGES-1]) begin
      out_i_q <= stage_i[STAGES-1];
      out_q_q <= stage_q[STAGES-1];
    end
  end

  assign out_valid = out_valid_q;
  assign out_first = out_first_q;
  assign out_index = index_q;
  assign out_i     = out_i_q;
  assign out_q     = out_q_q;

endmodule
