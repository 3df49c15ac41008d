// ============================================================================
// top_ring_full_error.svh : RING_STATUS.FULL in and out of the error state
// ============================================================================

localparam int FULL_ERROR_RING_LOG2 = 8;
localparam int FULL_ERROR_SETTLE_CYCLES = 2000;

task automatic expect_ring_status(input logic [31:0] want, input string what);
  logic [31:0] status;
  logic [31:0] write_pointer;
  logic [31:0] read_pointer;

  u_axil.read(ring_reg(RING_DUMP, RING_STATUS), status);
  if (status !== want) begin
    u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
    u_axil.read(ring_reg(RING_DUMP, RING_READ), read_pointer);
    fail($sformatf(
         "%s: RING_STATUS 0x%0h with RING_WRITE 0x%0h and RING_READ 0x%0h, expected 0x%0h",
         what,
         status,
         write_pointer,
         read_pointer,
         want
         ));
  end
endtask

// A dump ring of four slots, fed by status records of commands refused on
// entry. FULL follows the pointers whether the ring is running, held by a
// full ring or in its error state.
task automatic test_ring_full_error();
  int unsigned size = 1 << FULL_ERROR_RING_LOG2;
  int unsigned slots = size / RECORD_BYTES;
  error_push_t pushes[$];
  logic [31:0] write_pointer;
  logic [31:0] discarded;
  logic [AXI_ADDR_W-1:0] address;
  int unsigned tag = 0;
  int unsigned first_lost;

  build_sky();
  choose_sample_settings();
  dump_ring_log2 = FULL_ERROR_RING_LOG2;
  channel_test_start();
  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  u_axil.write(REG_INT_MASK, 32'(1) << INT_RING_ERROR);
  expect_ring_status(32'h0, "empty ring");

  // ==========================================================================
  // Running ring: full with every slot written, and with one more waiting
  // ==========================================================================

  for (int push = 0; push < slots - 1; push++) begin
    push_entry_failure(8'(tag), pushes);
    tag++;
  end
  wait_core(FULL_ERROR_SETTLE_CYCLES);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), size - RECORD_BYTES);
  expect_ring_status(32'h2, "running ring with every slot written");
  push_entry_failure(8'(tag), pushes);
  tag++;
  wait_core(FULL_ERROR_SETTLE_CYCLES);
  expect_ring_status(32'h2, "running ring with a record waiting");
  drain_paused = 1'b0;
  wait_core(4 * DRAIN_INTERVAL_CYCLES + FULL_ERROR_SETTLE_CYCLES);
  drain_paused = 1'b1;
  wait_core(2 * DRAIN_INTERVAL_CYCLES);
  u_axil.read(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  if (write_pointer != ring_read_pointer || write_pointer != 0) begin
    fail($sformatf(
         "RING_WRITE 0x%0h after the drain, read pointer 0x%0h", write_pointer, ring_read_pointer));
  end
  expect_ring_status(32'h0, "running ring drained");

  // ==========================================================================
  // Error state
  // ==========================================================================

  address = DUMP_RING_BASE + AXI_ADDR_W'(write_pointer);
  u_memory.add_error_range(address, address + RECORD_BYTES - 1, RESP_SLVERR, 1'b0, 1'b1);
  dump_ring_watch = 1'b0;
  first_lost = pushes.size();
  push_entry_failure(8'(tag), pushes);
  tag++;
  wait_core(FULL_ERROR_SETTLE_CYCLES);
  check_ring_error(RESP_SLVERR, "SLVERR on a status record");
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  expect_ring_status({28'd0, RESP_SLVERR, 2'b01}, "error state, ring empty");

  // Firmware moves the read pointer one record past the write pointer, so
  // no slot is free, and records offered meanwhile are still discarded.
  u_axil.write(ring_reg(RING_DUMP, RING_READ), (write_pointer + RECORD_BYTES) % size);
  expect_ring_status({28'd0, RESP_SLVERR, 2'b11}, "error state, no slot free");
  for (int push = 0; push < 2; push++) begin
    push_entry_failure(8'(tag), pushes);
    tag++;
  end
  wait_core(FULL_ERROR_SETTLE_CYCLES);
  expect_ring_status({28'd0, RESP_SLVERR, 2'b11}, "error state, no slot free, records offered");
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), write_pointer);
  u_axil.read(ring_reg(RING_DUMP, RING_DISCARDED), discarded);
  if (discarded != pushes.size() - first_lost) begin
    fail($sformatf(
         "RING_DISCARDED %0d, %0d records offered in the error state",
         discarded,
         pushes.size() - first_lost
         ));
  end
  u_axil.write(ring_reg(RING_DUMP, RING_READ), write_pointer);
  expect_ring_status({28'd0, RESP_SLVERR, 2'b01}, "error state, ring empty again");

  for (int k = first_lost; k < pushes.size(); k++) begin
    int unsigned dropped[KGC_RECORD_WORDS];
    int ahead_kind;
    int unsigned ahead_epoch;

    if (kgm_chan_take_status(
            ERROR_IDLE_CHANNEL,
            OPCODE_CODE_RATE,
            pushes[k].tag,
            pushes[k].epoch,
            dropped,
            ahead_kind,
            ahead_epoch
        ) == 0) begin
      fail($sformatf("the model has no status for tag %0d", pushes[k].tag));
    end
  end

  // ==========================================================================
  // Resumed
  // ==========================================================================

  u_memory.clear_error_ranges();
  ring_read_pointer = write_pointer;
  resume_ring("full ring after the error");
  for (int push = 0; push < 2; push++) begin
    push_entry_failure(8'(tag), pushes);
    tag++;
  end
  wait_core(FULL_ERROR_SETTLE_CYCLES);
  u_axil.read_expect(ring_reg(RING_DUMP, RING_WRITE), (write_pointer + 2 * RECORD_BYTES) % size);
  drain_paused = 1'b0;
  $display("tb_top: %0d records offered to a ring of %0d slots, %0d discarded in the error state",
           pushes.size(), slots, discarded);
  u_axil.write(REG_INT_MASK, 32'h0);
  channel_test_end();
endtask
