// ============================================================================
// top_register_map.svh : register reset values and access types
// ============================================================================

// ============================================================================
// Register table
// ============================================================================

typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_W1C,
  ACCESS_W1S,
  ACCESS_WO
} reg_access_e;

// Values a test may write, so that no write leaves a field out of its range
typedef enum int {
  RULE_ANY,
  RULE_HIST_LOG2,
  RULE_RING_SIZE,
  RULE_RING_SIZE_SNAPSHOT,
  RULE_ALIGN_4K,
  RULE_ALIGN_16,
  RULE_ALIGN_8,
  RULE_POINTER_64,
  RULE_POINTER_256,
  RULE_BW_SELECT,
  RULE_ACQ_SIZE,
  RULE_ACQ_CTRL,
  RULE_TIC_CTRL
} value_rule_e;

typedef struct {
  logic [15:0]         addr;
  string               name;
  reg_access_e access;
  bit                  reset_known;
  logic [31:0]         reset;
  logic [31:0]         mask;
  logic [31:0]         zero_bits;
  value_rule_e         rule;
  bit                  stable;
} reg_entry_t;

reg_entry_t register_table[$];

function automatic void add_register(
    input logic [15:0] addr, input string name, input reg_access_e access, input bit reset_known,
    input logic [31:0] reset, input logic [31:0] mask, input value_rule_e rule = RULE_ANY,
    input bit stable = 1'b1, input logic [31:0] zero_bits = 32'h0);
  reg_entry_t entry;

  entry.addr = addr;
  entry.name = name;
  entry.access = access;
  entry.reset_known = reset_known;
  entry.reset = reset;
  entry.mask = mask;
  entry.zero_bits = zero_bits;
  entry.rule = rule;
  entry.stable = stable;
  register_table.push_back(entry);
endfunction

// Every BUILD field for the parameters of this testbench
function automatic logic [31:0] build_word();
  return {
    12'd0, 4'($clog2(FFT_MAX_POINTS)), 4'(NUM_LANES), 1'b0, 3'(NUM_ENGINES), 8'(NUM_CHANNELS % 256)
  };
endfunction

// Masks hold the defined fields only, because the document does not say
// what undefined register bits read.
function automatic void build_register_table();
  register_table.delete();

  // Global and sample path
  add_register(REG_ID, "ID", ACCESS_RO, 1, ID_VALUE, 32'hFFFF_FFFF);
  add_register(REG_BUILD, "BUILD", ACCESS_RO, 1, build_word(), 32'h000F_F7FF);
  add_register(REG_SCRATCH, "SCRATCH", ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_SAMPLE_CTRL, "SAMPLE_CTRL", ACCESS_RW, 1, 32'h0, 32'h0000_0001);
  add_register(REG_SAMPLE_TIMEOUT, "SAMPLE_TIMEOUT", ACCESS_RW, 1, 32'd1000, 32'h00FF_FFFF);
  add_register(REG_SAMPLE_STATUS, "SAMPLE_STATUS", ACCESS_RO, 1, 32'h0, 32'hFFFF_0003);
  add_register(REG_RESTART_COUNT_LO, "RESTART_COUNT_LO", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_RESTART_COUNT_HI, "RESTART_COUNT_HI", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_LATEST_COUNT_LO, "LATEST_COUNT_LO", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_LATEST_COUNT_HI, "LATEST_COUNT_HI", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_HIST_CTRL, "HIST_CTRL", ACCESS_RW, 1, 32'd16, 32'h0000_001F, RULE_HIST_LOG2);
  add_register(REG_HIST_SEQUENCE, "HIST_SEQUENCE", ACCESS_RO, 1, 32'h0, 32'h0000_FFFF);
  add_register(REG_AGC_CTRL, "AGC_CTRL", ACCESS_RW, 1, 32'h8080_0100, 32'hFFFF_0F03);
  add_register(REG_AGC_THRESHOLD, "AGC_THRESHOLD", ACCESS_RW, 1, 32'h4000_2000, 32'hFFFF_FFFF);
  add_register(REG_AGC_GAIN, "AGC_GAIN", ACCESS_RO, 1, 32'h0000_8080, 32'h0000_FFFF);
  for (int code = 0; code < HIST_BINS; code++) begin
    add_register(REG_HIST_L1_I + 16'(4 * code), $sformatf("HIST_L1_I[%0d]", code), ACCESS_RO, 1,
                 32'h0, 32'h01FF_FFFF);
    add_register(REG_HIST_L1_Q + 16'(4 * code), $sformatf("HIST_L1_Q[%0d]", code), ACCESS_RO, 1,
                 32'h0, 32'h01FF_FFFF);
    add_register(REG_HIST_L5 + 16'(4 * code), $sformatf("HIST_L5[%0d]", code), ACCESS_RO, 1, 32'h0,
                 32'h01FF_FFFF);
  end

  // Front end and mitigation
  add_register(REG_FE_NCO_L1, "FE_NCO_L1", ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_FE_NCO_G1, "FE_NCO_G1", ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_FE_NCO_L5, "FE_NCO_L5", ACCESS_RW, 1, 32'h0, 32'hFFFF_FFFF);
  for (int band = 0; band < BANDS; band++) begin
    string prefix = $sformatf("MIT[%s].", BAND_NAME[band]);

    add_register(mit_reg(band, MIT_BLANK), {prefix, "BLANK"}, ACCESS_RW, 1, 32'h0010_7FFF,
                 32'h03FF_FFFF);
    add_register(mit_reg(band, MIT_NOTCH), {prefix, "NOTCH"}, ACCESS_RW, 1, 32'h0000_0040,
                 32'h0000_00F3);
    add_register(mit_reg(band, MIT_SCALE), {prefix, "SCALE"}, ACCESS_RW, 1, 32'h0000_0200,
                 32'h0000_1FFF);
    add_register(mit_reg(band, MIT_SCALE_LIMITS), {prefix, "SCALE_LIMITS"}, ACCESS_RW, 1,
                 32'h0100_0040, 32'h07FF_07FF);
    add_register(mit_reg(band, MIT_POWER_IN), {prefix, "POWER_IN"}, ACCESS_RO, 1, 32'h0,
                 32'hFFFF_FFFF);
    add_register(mit_reg(band, MIT_POWER_OUT), {prefix, "POWER_OUT"}, ACCESS_RO, 1, 32'h0,
                 32'hFFFF_FFFF);
    add_register(mit_reg(band, MIT_WINDOW), {prefix, "WINDOW"}, ACCESS_RO, 1, 32'h0, 32'h0FFF_07FF);
    add_register(mit_reg(band, MIT_SEQUENCE), {prefix, "SEQUENCE"}, ACCESS_RO, 1, 32'h0,
                 32'h0000_FFFF);
    add_register(mit_reg(band, MIT_NOTCH_FREQ), {prefix, "NOTCH_FREQ"}, ACCESS_RO, 1, 32'h0,
                 32'hFFFF_FFFF);
  end

  // Scheduler and engines. The total counts cycles from reset, so only its
  // busy partner is compared.
  for (int band = 0; band < BANDS; band++) begin
    add_register(REG_RING_NEWEST + 16'(4 * band), $sformatf("RING_NEWEST[%0d]", band), ACCESS_RO, 1,
                 32'h0, 32'hFFFF_FFFF);
  end
  add_register(REG_OVERRUN_COUNT, "OVERRUN_COUNT", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_ACTIVE_CHANNELS, "ACTIVE_CHANNELS", ACCESS_RO, 1, 32'h0, 32'h0000_00FF);
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    add_register(REG_ENG_BASE + ENG_STRIDE * 16'(engine), $sformatf("ENG_BUSY_LO[%0d]", engine),
                 ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(REG_ENG_BASE + ENG_STRIDE * 16'(engine) + 16'h4, $sformatf(
                 "ENG_BUSY_HI[%0d]", engine), ACCESS_RO, 1, 32'h0, 32'h0000_FFFF);
  end
  add_register(REG_ENG_CLEAR, "ENG_CLEAR", ACCESS_W1S, 1, 32'h0, 32'h0000_0001);

  // Commands. A write to CMD_WORD3 pushes, so it is only read here.
  for (int word = 0; word < 3; word++) begin
    add_register(REG_CMD_WORD0 + 16'(4 * word), $sformatf("CMD_WORD%0d", word), ACCESS_WO, 1, 32'h0,
                 32'hFFFF_FFFF);
  end
  add_register(REG_CMD_LEVEL, "CMD_LEVEL", ACCESS_RO, 1, 32'h0, 32'h0000_01FF);
  add_register(REG_CMD_REFUSED, "CMD_REFUSED", ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);

  // Channel window and tables, whose reset values are not given
  add_register(REG_CH_SELECT, "CH_SELECT", ACCESS_RW, 0, 32'h0, 32'h0000_007F);
  add_register(REG_CH_WORD, "CH_WORD", ACCESS_RW, 0, 32'h0, 32'h0000_003F);
  add_register(REG_BW_SELECT, "BW_SELECT", ACCESS_RW, 0, 32'h0, 32'h0000_00FF, RULE_BW_SELECT);

  // Acquisition. START is never written, because a job would then ignore
  // the writes that follow.
  add_register(REG_ACQ_CTRL, "ACQ_CTRL", ACCESS_RW, 0, 32'h0, 32'h0000_0774, RULE_ACQ_CTRL, 1,
               32'h0000_0003);
  add_register(REG_ACQ_STATUS, "ACQ_STATUS", ACCESS_RO, 1, 32'h0, 32'h0000_0001);
  add_register(16'h0708, "ACQ_SIZE", ACCESS_RW, 0, 32'h0, 32'h003F_0F0F, RULE_ACQ_SIZE);
  add_register(16'h070C, "ACQ_MIXER", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0710, "ACQ_DECIM", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0714, "ACQ_LENGTH", ACCESS_RW, 0, 32'h0, 32'h0001_FFFF);
  add_register(16'h0718, "ACQ_CACHE", ACCESS_RW, 0, 32'h0, 32'h0000_000F);
  add_register(16'h071C, "ACQ_WINDOW", ACCESS_RW, 0, 32'h0, 32'h0000_3FFF);
  add_register(16'h0720, "ACQ_ADDR_LO", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0724, "ACQ_ADDR_HI", ACCESS_RW, 0, 32'h0, 32'h0000_00FF);
  add_register(REG_DOPPLER_INDEX, "DOPPLER_INDEX", ACCESS_RW, 0, 32'h0, 32'h0000_003F);
  begin
    // ACQ_CODE words take the fields of channel words 0, 1, 4, 5, 6, 7, 12, 2
    logic [31:0] code_masks[8] = '{
        32'h00FF_03FF,
        32'h00FF_3FFF,
        32'h3FFF_3FFF,
        32'h0000_3FFF,
        32'h3FFF_3FFF,
        32'h0000_3FFF,
        32'h0007_FFFF,
        32'h0FFF_FFFF
    };
    for (int word = 0; word < 8; word++) begin
      add_register(16'h0760 + 16'(4 * word), $sformatf("ACQ_CODE[%0d]", word), ACCESS_RW, 0, 32'h0,
                   code_masks[word]);
    end
  end

  // Time. TIC_NOW is never written, for the same reason as ACQ START.
  add_register(REG_TIC_CTRL, "TIC_CTRL", ACCESS_RW, 0, 32'h0, 32'h0000_0001, RULE_TIC_CTRL, 1,
               32'h0000_0002);
  add_register(16'h0804, "TIC_PERIOD", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF, RULE_ALIGN_8);
  add_register(16'h0808, "TIC_NEXT_LO", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF, RULE_ALIGN_8);
  add_register(16'h080C, "TIC_NEXT_HI", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(REG_TIC_STATUS, "TIC_STATUS", ACCESS_RO, 1, 32'h0, 32'h0000_0003);
  add_register(16'h0820, "EVENT_CTRL", ACCESS_RW, 0, 32'h0, 32'h0000_0001);
  add_register(16'h0830, "PPS_CTRL", ACCESS_RW, 0, 32'h0, 32'h0000_0001);
  add_register(16'h0834, "PPS_PERIOD", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0838, "PPS_FRACTION", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h083C, "PPS_STEP", ACCESS_WO, 1, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0840, "PPS_WIDTH", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0844, "PPS_START_LO", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);
  add_register(16'h0848, "PPS_START_HI", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF);

  // Rings. Base before size, so that the base stays aligned to the size.
  for (int ring = 0; ring < RINGS; ring++) begin
    string prefix = $sformatf("RING[%0d].", ring);

    add_register(ring_reg(ring, RING_BASE_LO), {prefix, "BASE_LO"}, ACCESS_RW, 1, 32'h0,
                 32'hFFFF_FFFF, RULE_ALIGN_4K);
    add_register(ring_reg(ring, RING_BASE_HI), {prefix, "BASE_HI"}, ACCESS_RW, 1, 32'h0,
                 32'h0000_00FF);
    add_register(ring_reg(ring, RING_READ), {prefix, "READ"}, ACCESS_RW, 1, 32'h0, 32'h00FF_FFFF,
                 (ring == 3) ? RULE_POINTER_256 : RULE_POINTER_64);
    add_register(ring_reg(ring, RING_SIZE), {prefix, "SIZE"}, ACCESS_RW, 1, 32'd12, 32'h0000_001F,
                 (ring == 3) ? RULE_RING_SIZE_SNAPSHOT : RULE_RING_SIZE);
    add_register(ring_reg(ring, RING_WRITE), {prefix, "WRITE"}, ACCESS_RO, 1, 32'h0, 32'hFFFF_FFFF);
    add_register(ring_reg(ring, RING_STATUS), {prefix, "STATUS"}, ACCESS_W1C, 1, 32'h0,
                 32'h0000_000F);
    add_register(ring_reg(ring, RING_DISCARDED), {prefix, "DISCARDED"}, ACCESS_RO, 1, 32'h0,
                 32'hFFFF_FFFF);
    add_register(ring_reg(ring, RING_IRQ_COUNT), {prefix, "IRQ_COUNT"}, ACCESS_RW, 1, 32'd1,
                 32'h0000_FFFF);
    add_register(ring_reg(ring, RING_IRQ_TIMEOUT), {prefix, "IRQ_TIMEOUT"}, ACCESS_RW, 1, 32'h0,
                 32'h00FF_FFFF);
    add_register(ring_reg(ring, RING_CTRL), {prefix, "CTRL"}, ACCESS_RW, 1, 32'h0, 32'h0000_0001);
  end

  // Loads. No reset value is given, but no load can be running or have
  // failed after a reset.
  add_register(REG_LOAD_ADDR_LO, "LOAD_ADDR_LO", ACCESS_RW, 0, 32'h0, 32'hFFFF_FFFF, RULE_ALIGN_16);
  add_register(REG_LOAD_ADDR_HI, "LOAD_ADDR_HI", ACCESS_RW, 0, 32'h0, 32'h0000_00FF);
  add_register(REG_LOAD_WORDS, "LOAD_WORDS", ACCESS_RW, 0, 32'h0, 32'h0000_3FFF);
  add_register(REG_LOAD_TARGET, "LOAD_TARGET", ACCESS_RW, 0, 32'h0, 32'h0000_1FFF);
  add_register(REG_LOAD_CTRL, "LOAD_CTRL", ACCESS_W1S, 1, 32'h0, 32'h0000_0003);
  add_register(REG_LOAD_STATUS, "LOAD_STATUS", ACCESS_W1C, 1, 32'h0, 32'h0000_0003);

  // Interrupts. Whether a restart follows the release of a reset while
  // ENABLE is clear is not stated, so TIMEBASE is left out.
  add_register(REG_INT_STATUS, "INT_STATUS", ACCESS_W1C, 1, 32'h0,
               32'h0000_7FFF & ~(32'(1) << INT_TIMEBASE));
  add_register(REG_INT_MASK, "INT_MASK", ACCESS_RW, 1, 32'h0, 32'h0000_7FFF);
endfunction

// ============================================================================
// Value rules
// ============================================================================

function automatic logic [31:0] rule_value(input value_rule_e rule);
  logic [31:0] value = $urandom;

  case (rule)
    RULE_HIST_LOG2: value = 32'(HIST_LOG2_MIN + $urandom_range(14));
    RULE_RING_SIZE: value = 32'(6 + $urandom_range(18));
    RULE_RING_SIZE_SNAPSHOT: value = 32'(8 + $urandom_range(16));
    RULE_ALIGN_4K: value[11:0] = '0;
    RULE_ALIGN_16: value[3:0] = '0;
    RULE_ALIGN_8: value[2:0] = '0;
    RULE_POINTER_64: value = 32'(64 * $urandom_range(63));
    RULE_POINTER_256: value = 32'(256 * $urandom_range(15));
    RULE_BW_SELECT: value = {24'd0, 1'b0, 3'($urandom), 4'($urandom)};
    RULE_ACQ_SIZE:
    value = {
      10'd0,
      6'(1 + $urandom_range(62)),
      4'd0,
      4'(1 + $urandom_range(14)),
      4'd0,
      4'(10 + $urandom_range($clog2(FFT_MAX_POINTS) - 10))
    };
    RULE_ACQ_CTRL:
    value = {
      21'd0, 1'($urandom), 2'($urandom), 1'b0, 3'($urandom_range(4)), 1'b0, 1'($urandom), 1'b0, 1'b0
    };
    RULE_TIC_CTRL: value = {30'd0, 1'b0, 1'($urandom)};
    default: ;
  endcase
  return value;
endfunction

function automatic logic [31:0] merge_bytes(input logic [31:0] old_value,
                                            input logic [31:0] new_value, input logic [3:0] strb);
  logic [31:0] result = old_value;

  for (int lane = 0; lane < 4; lane++) begin
    if (strb[lane]) result[8*lane+:8] = new_value[8*lane+:8];
  end
  return result;
endfunction

// ============================================================================
// Checks
// ============================================================================

task automatic check_reset_values(input longint unsigned reset_cycle);
  logic [31:0] data;
  logic [31:0] compare;

  foreach (register_table[k]) begin
    if (!register_table[k].reset_known) continue;
    compare = register_table[k].mask | register_table[k].zero_bits;
    u_axil.read(register_table[k].addr, data);
    if ((data & compare) !== (register_table[k].reset & compare)) begin
      fail($sformatf(
           "%s (0x%04h) reads 0x%08h after reset, expected 0x%08h under mask 0x%08h",
           register_table[k].name,
           register_table[k].addr,
           data,
           register_table[k].reset,
           compare
           ));
    end
  end

  // Engine totals count from reset and cannot exceed the cycles since then
  for (int engine = 0; engine < NUM_ENGINES; engine++) begin
    logic [31:0] total_high;
    logic [31:0] total_low;

    u_axil.read(REG_ENG_BASE + ENG_STRIDE * 16'(engine), data);
    u_axil.read(REG_ENG_BASE + ENG_STRIDE * 16'(engine) + 16'hC, total_high);
    u_axil.read(REG_ENG_BASE + ENG_STRIDE * 16'(engine) + 16'h8, total_low);
    if ({total_high[15:0], total_low} > 48'(u_watchdog.cycles - reset_cycle)) begin
      fail($sformatf(
           "ENG_TOTAL[%0d] reads %0d, %0d cycles after reset",
           engine,
           {
             total_high[15:0], total_low
           },
           u_watchdog.cycles - reset_cycle
           ));
    end
  end
endtask

// A write leaves a read-only value unchanged and is answered with OKAY
task automatic check_read_only();
  logic [31:0] old_value;
  logic [31:0] new_value;

  foreach (register_table[k]) begin
    if (!(register_table[k].access inside {ACCESS_RO, ACCESS_W1C})) continue;
    if (!register_table[k].stable) continue;
    u_axil.read(register_table[k].addr, old_value);
    u_axil.write(register_table[k].addr,
                 (register_table[k].access == ACCESS_W1C) ? ~old_value : $urandom);
    u_axil.read(register_table[k].addr, new_value);
    if ((new_value & register_table[k].mask) !== (old_value & register_table[k].mask)) begin
      fail($sformatf(
           "%s (0x%04h) changed from 0x%08h to 0x%08h on a write",
           register_table[k].name,
           register_table[k].addr,
           old_value,
           new_value
           ));
    end
  end
endtask

task automatic check_read_write(input int unsigned writes);
  logic [31:0] current;
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] compare;
  logic [ 3:0] strb;

  foreach (register_table[k]) begin
    if (register_table[k].access != ACCESS_RW) continue;
    compare = register_table[k].mask | register_table[k].zero_bits;
    u_axil.read(register_table[k].addr, current);
    for (int write = 0; write < writes; write++) begin
      value = rule_value(register_table[k].rule);
      strb = (write == 0) ? 4'hF : 4'($urandom);
      expected = merge_bytes(current, value, strb) & ~register_table[k].zero_bits;
      u_axil.write(register_table[k].addr, value, strb);
      u_axil.read(register_table[k].addr, current);
      if ((current & compare) !== (expected & compare)) begin
        fail($sformatf(
             "%s (0x%04h) reads 0x%08h after 0x%08h, strobes %04b, expected 0x%08h under 0x%08h",
             register_table[k].name,
             register_table[k].addr,
             current,
             value,
             strb,
             expected,
             compare
             ));
      end
    end
    if (register_table[k].reset_known)
      u_axil.write(register_table[k].addr, register_table[k].reset);
  end
endtask

task automatic check_write_only();
  foreach (register_table[k]) begin
    if (!(register_table[k].access inside {ACCESS_WO, ACCESS_W1S})) continue;
    u_axil.write(register_table[k].addr,
                 (register_table[k].access == ACCESS_W1S) ?
                 register_table[k].mask & ~32'(register_table[k].addr == REG_LOAD_CTRL) :
                 $urandom);
    u_axil.read_expect(register_table[k].addr, 32'h0);
  end
  u_axil.read_expect(REG_CMD_WORD3, 32'h0);
endtask

// Indirect tables, written through auto-incrementing data registers
task automatic check_bandwidth_table();
  logic [31:0] table_words[BW_ENTRIES][BW_WORDS];

  foreach (table_words[entry, word]) table_words[entry][word] = $urandom;
  for (int entry = 0; entry < BW_ENTRIES; entry++) begin
    u_axil.write(REG_BW_SELECT, 32'(entry));
    for (int word = 0; word < BW_WORDS; word++) begin
      u_axil.write(REG_BW_DATA, table_words[entry][word]);
      if (word < BW_WORDS - 1)
        u_axil.read_expect(REG_BW_SELECT, {24'd0, 4'(word + 1), 4'(entry)}, 32'hFF);
    end
  end
  for (int entry = BW_ENTRIES - 1; entry >= 0; entry--) begin
    u_axil.write(REG_BW_SELECT, 32'(entry));
    for (int word = 0; word < BW_WORDS; word++) begin
      u_axil.read_expect(REG_BW_DATA, table_words[entry][word]);
    end
  end
endtask

task automatic check_doppler_list();
  logic [31:0] list_words[DOPPLER_ENTRIES];

  foreach (list_words[entry]) list_words[entry] = $urandom;
  u_axil.write(REG_DOPPLER_INDEX, 32'h0);
  for (int entry = 0; entry < DOPPLER_ENTRIES; entry++) begin
    u_axil.write(REG_DOPPLER_DATA, list_words[entry]);
  end
  u_axil.read_expect(REG_DOPPLER_INDEX, 32'h0, 32'h3F);

  // Whether a read moves the index is not stated, so it is set for each read.
  for (int entry = DOPPLER_ENTRIES - 1; entry >= 0; entry--) begin
    u_axil.write(REG_DOPPLER_INDEX, 32'(entry));
    u_axil.read_expect(REG_DOPPLER_DATA, list_words[entry]);
  end
endtask

task automatic check_unmapped();
  logic [15:0] unmapped[] = '{
      16'h000C,
      16'h00FC,
      16'h011C,
      16'h0134,
      16'h013C,
      16'h020C,
      16'h023C,
      16'h0264,
      16'h02FC,
      16'h030C,
      16'h0318,
      16'h0364,
      16'h0418,
      16'h050C,
      16'h0608,
      16'h0728,
      16'h0748,
      16'h0780,
      16'h0814,
      16'h0824,
      16'h084C,
      16'h0928,
      16'h0A18,
      16'h0B08,
      16'h0C00,
      16'h1000,
      16'h8000,
      16'hFFFC
  };

  foreach (unmapped[k]) begin
    u_axil.read_expect(unmapped[k], 32'h0, 32'hFFFF_FFFF, RESP_SLVERR);
    u_axil.write(unmapped[k], $urandom, 4'hF, RESP_SLVERR);
    u_axil.read_expect(unmapped[k], 32'h0, 32'hFFFF_FFFF, RESP_SLVERR);
  end
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_register_map();
  logic [31:0] pattern;
  logic [31:0] data;
  longint unsigned reset_cycle;

  build_register_table();
  // Engine totals count from the core reset release, which comes before the
  // end of the longer ADC reset
  fork
    begin
      reset_core(20);
      reset_cycle = u_watchdog.cycles;
    end
    reset_adc(6);
  join
  $display("tb_top: %0d registers in the table", register_table.size());

  check_reset_values(reset_cycle);
  check_read_only();
  check_read_write(4);
  check_write_only();
  check_bandwidth_table();
  check_doppler_list();
  check_unmapped();

  // Address bits [1:0] are ignored
  pattern = $urandom;
  u_axil.write(REG_SCRATCH | 16'h3, pattern);
  u_axil.read_expect(REG_SCRATCH | 16'h1, pattern);

  // Read and write in one cycle, with the write served first
  u_axil.valid_delay_max = 0;
  for (int round = 0; round < 8; round++) begin
    pattern = $urandom;
    @(posedge core_clk);
    fork
      u_axil.write(REG_SCRATCH, pattern);
      u_axil.read(REG_SCRATCH, data);
    join
    if (data !== pattern) begin
      fail($sformatf("read beside a write of 0x%08h to SCRATCH returned 0x%08h", pattern, data));
    end
  end
  u_axil.valid_delay_max = 2;
endtask
