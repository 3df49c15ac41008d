// ============================================================================
// tb_regs_largest.sv : register testbench at the largest build
// ============================================================================

module tb_regs_largest;
  tb_regs #(
      .NUM_CHANNELS   (128),
      .NUM_ENGINES    (4),
      .NUM_LANES      (8),
      .FFT_MAX_POINTS (16384),
      .RANDOM_ACCESSES(1500)
  ) bench ();
endmodule
