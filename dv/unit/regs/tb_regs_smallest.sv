// ============================================================================
// tb_regs_smallest.sv : register testbench at the smallest build
// ============================================================================

module tb_regs_smallest;
  tb_regs #(
      .NUM_CHANNELS   (16),
      .NUM_ENGINES    (1),
      .NUM_LANES      (4),
      .FFT_MAX_POINTS (4096),
      .RANDOM_ACCESSES(1500)
  ) bench ();
endmodule
