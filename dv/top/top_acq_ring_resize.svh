// ============================================================================
// top_acq_ring_resize.svh : acquisition ring made smaller with records behind it
// ============================================================================

localparam int RESIZE_LOG2 = 10;
localparam int RESIZE_ROUNDS = 4;
localparam int RESIZE_LARGE_MIN = 9;
localparam int RESIZE_LARGE_MAX = 12;
localparam int RESIZE_SMALL_MIN = 7;
localparam int RESIZE_SMALL_MAX = 8;

logic [31:0] resize_code[8];

task automatic resize_build(input string label);
  acq_build(resize_code, RESIZE_LOG2, 0, label);
endtask

// Disables the drained ring, writes RING_SIZE and, once RING_WRITE has
// been checked, RING_READ at the new write pointer, then enables it again
task automatic resize_ring(input int log2, input string label);
  int unsigned size = 1 << log2;
  int unsigned want = acq_ring_pointer % size;
  logic [31:0] write_pointer;

  acq_hold_drain();
  acq_drain_ring(RING_ACQ);
  u_axil.write(ring_reg(RING_ACQ, RING_CTRL), 32'h0);
  u_axil.write(ring_reg(RING_ACQ, RING_SIZE), 32'(log2));
  u_axil.read(ring_reg(RING_ACQ, RING_WRITE), write_pointer);
  if (write_pointer != want) begin
    fail($sformatf("%s: RING_WRITE 0x%08h after RING_SIZE %0d with the pointer at 0x%0h, want 0x%0h",
                   label, write_pointer, log2, acq_ring_pointer, want));
  end
  u_axil.write(ring_reg(RING_ACQ, RING_READ), want);
  u_axil.write(ring_reg(RING_ACQ, RING_CTRL), 32'h1);
  u_axil.read_expect(ring_reg(RING_ACQ, RING_WRITE), want);
  $display("tb_top: %s: pointer 0x%0h, ring of 0x%0h bytes, RING_WRITE 0x%08h", label,
           acq_ring_pointer, size, write_pointer);
  acq_ring_log2 = log2;
  acq_ring_pointer = want;
  acq_drain_hold = 1'b0;
endtask

task automatic test_acq_ring_resize();
  int large_log2;
  int small_log2;
  int records;
  int unsigned pointer;
  logic [31:0] write_pointer;

  acq_ring_log2 = RESIZE_LARGE_MIN + $urandom_range(RESIZE_LARGE_MAX - RESIZE_LARGE_MIN);
  kgm_sig_init(random_bits());
  choose_sample_settings();
  acq_test_start();
  acq_code_words(acq_g1_code(), resize_code);

  for (int round = 0; round < RESIZE_ROUNDS; round++) begin
    string label;

    // Three to six records written and read in the large ring, at least
    // five in the first round so that the pointer lies past either small size
    large_log2 = (round == 0) ? acq_ring_log2 :
        RESIZE_LARGE_MIN + $urandom_range(RESIZE_LARGE_MAX - RESIZE_LARGE_MIN);
    if (round != 0) resize_ring(large_log2, $sformatf("round %0d, ring grown", round));
    records = (round == 0) ? 5 + $urandom_range(1) : 3 + $urandom_range(3);
    for (int k = 0; k < records; k++) resize_build($sformatf("round %0d, build %0d", round, k));

    // Smaller ring, then one job whose record lands at the new pointer
    small_log2 = RESIZE_SMALL_MIN + $urandom_range(RESIZE_SMALL_MAX - RESIZE_SMALL_MIN);
    label = $sformatf("round %0d, ring of 2^%0d bytes cut to 2^%0d", round, large_log2, small_log2);
    resize_ring(small_log2, label);
    pointer = acq_ring_pointer;
    resize_build({label, ", build"});
    u_axil.read(ring_reg(RING_ACQ, RING_WRITE), write_pointer);
    if (write_pointer != (pointer + RECORD_BYTES) % (1 << small_log2)) begin
      fail($sformatf("%s: RING_WRITE 0x%08h after one record from 0x%0h, want 0x%0h", label,
                     write_pointer, pointer, (pointer + RECORD_BYTES) % (1 << small_log2)));
    end
  end
  acq_test_end();
endtask
