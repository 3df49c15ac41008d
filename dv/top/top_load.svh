// ============================================================================
// top_load.svh : code-memory loads through the LOAD registers
// ============================================================================

localparam int AXI_BURST_BEATS_MAX = 256;
localparam int LOAD_POLLS = 2000;

// ============================================================================
// Read channel monitor
// ============================================================================

typedef struct {
  logic [AXI_ID_W-1:0]   id;
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned           beats;
  longint unsigned       cycle;
} read_burst_t;

read_burst_t     load_bursts            [$];
int unsigned     load_beats = 0;
int unsigned     load_error_beats = 0;
int unsigned     load_open = 0;
int unsigned     load_open_peak = 0;
longint unsigned load_last_ar_cycle = 0;

always @(posedge core_clk) begin
  if (core_rst_n) begin
    if (m_axi_arvalid && m_axi_arready) begin
      read_burst_t burst;

      burst.id = m_axi_arid;
      burst.addr = m_axi_araddr;
      burst.beats = int'(m_axi_arlen) + 1;
      burst.cycle = u_watchdog.cycles;
      load_bursts.push_back(burst);
      load_open++;
      load_last_ar_cycle = u_watchdog.cycles;
    end
    if (m_axi_rvalid && m_axi_rready) begin
      load_beats++;
      if (m_axi_rresp != RESP_OKAY) load_error_beats++;
      if (m_axi_rlast && load_open != 0) load_open--;
    end
    if (load_open > load_open_peak) load_open_peak = load_open;
  end
end

function automatic void clear_load_monitor();
  load_bursts.delete();
  load_beats = 0;
  load_error_beats = 0;
  load_open_peak = load_open;
endfunction

// ============================================================================
// Checks
// ============================================================================

// Every beat of the load is read exactly once, by bursts of ID 0 that stay
// inside a 4 KB page
function automatic void check_load_bursts(
    input logic [AXI_ADDR_W-1:0] addr, input int unsigned words, input bit complete,
    input string what, input logic [AXI_ID_W-1:0] id = READ_ID_CODE_LOAD);
  int unsigned seen[int unsigned];
  logic [AXI_ADDR_W-1:0] first;
  logic [AXI_ADDR_W-1:0] last;
  longint unsigned offset;

  foreach (load_bursts[k]) begin
    first = load_bursts[k].addr;
    last  = first + AXI_ADDR_W'(16 * load_bursts[k].beats - 1);
    if (load_bursts[k].id !== id) begin
      fail($sformatf("%s: read burst at 0x%010h has ID %0d", what, first, load_bursts[k].id));
    end
    if (first[3:0] != 4'h0 || first[AXI_ADDR_W-1:12] != last[AXI_ADDR_W-1:12] ||
        load_bursts[k].beats > AXI_BURST_BEATS_MAX) begin
      fail($sformatf("%s: read burst at 0x%010h of %0d beats", what, first, load_bursts[k].beats));
    end
    for (int beat = 0; beat < load_bursts[k].beats; beat++) begin
      offset = longint'(first) + 16 * beat - longint'(addr);
      if (longint'(first) + 16 * beat < longint'(addr) || offset >= 16 * longint'(words)) begin
        fail($sformatf(
             "%s: read of 0x%010h outside the load of %0d words at 0x%010h",
             what,
             first + AXI_ADDR_W'(16 * beat),
             words,
             addr
             ));
        break;
      end
      if (seen.exists(int'(offset / 16))) begin
        fail($sformatf("%s: word %0d of the load read twice", what, offset / 16));
      end
      seen[int'(offset/16)] = 1;
    end
  end
  if (complete && seen.num() != words) begin
    fail($sformatf("%s: %0d of %0d words read", what, seen.num(), words));
  end
endfunction

// Starts a load and follows LOAD_STATUS until busy clears
task automatic run_load(input logic [AXI_ADDR_W-1:0] addr, input int unsigned words,
                        input int unsigned target, input string what, output logic [31:0] status,
                        input bit snapshot = 1'b0);
  logic [31:0] data;
  longint unsigned busy_cleared;
  int unsigned bursts_before;

  u_axil.write(REG_LOAD_ADDR_LO, addr[31:0]);
  u_axil.write(REG_LOAD_ADDR_HI, {24'd0, addr[39:32]});
  u_axil.write(REG_LOAD_WORDS, 32'(words));
  u_axil.write(REG_LOAD_TARGET, 32'(target));
  clear_load_monitor();
  u_axil.write(REG_LOAD_CTRL, {30'd0, snapshot, 1'b1});
  if (words >= 64) begin
    u_axil.read_expect(REG_LOAD_STATUS, 32'h1, 32'h1);

    // A second start while busy is ignored
    u_axil.write(REG_LOAD_CTRL, {30'd0, snapshot, 1'b1});
  end

  status = 32'h1;
  for (int poll = 0; poll < LOAD_POLLS && status[LOAD_STATUS_BUSY]; poll++) begin
    wait_core(8);
    u_axil.read(REG_LOAD_STATUS, status);
  end
  busy_cleared = u_watchdog.cycles;
  if (status[LOAD_STATUS_BUSY]) fail($sformatf("%s: LOAD_STATUS still busy", what));

  // Nothing more is read once busy has cleared
  bursts_before = load_bursts.size();
  wait_core(1000);
  if (load_bursts.size() != bursts_before) begin
    fail($sformatf(
         "%s: %0d read bursts after busy cleared", what, load_bursts.size() - bursts_before));
  end
  if (load_open != 0)
    fail($sformatf("%s: %0d reads still open after busy cleared", what, load_open));
  $display("tb_top: %s: %0d words at 0x%010h in %0d bursts, %0d beats, peak %0d open, status 0x%0h",
           what, words, addr, load_bursts.size(), load_beats, load_open_peak, status);
  if (load_open_peak > AXI_READS_MAX) begin
    fail($sformatf("%s: %0d reads open at once", what, load_open_peak));
  end
endtask

task automatic check_load_error_cleared(input string what);
  u_axil.write(REG_LOAD_STATUS, 32'h2, 4'b1110);
  u_axil.read_expect(REG_LOAD_STATUS, 32'h2, 32'h3);
  u_axil.write(REG_LOAD_STATUS, 32'h2);
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);
  u_axil.read_expect(REG_INT_STATUS, 32'(1) << INT_LOAD_ERROR, 32'(1) << INT_LOAD_ERROR);
  u_axil.write(REG_INT_STATUS, 32'(1) << INT_LOAD_ERROR);
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_LOAD_ERROR);
  wait_core(8);
  if (irq_error !== 1'b0) fail($sformatf("%s: irq_error high after the clear", what));
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_load();
  logic [31:0] status;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_ADDR_W-1:0] error_low;
  int unsigned words;
  int unsigned target;
  string what;

  fork
    reset_core(20);
    reset_adc(6);
  join
  wait_core(10);
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);

  // ==========================================================================
  // Loads that complete, under changing memory timing
  // ==========================================================================

  for (int load = 0; load < 8; load++) begin
    case (load)
      0:       words = 1;
      1:       words = 17;
      2:       words = CODE_MEMORY_WORDS;
      default: words = 2 + $urandom_range(700);
    endcase
    target = $urandom_range(CODE_MEMORY_WORDS - words);

    // Starts a few words before a 4 KB page boundary, in a 40-bit space
    addr = {8'($urandom), 20'($urandom), 12'h000} - AXI_ADDR_W'(16 * $urandom_range(40));
    u_memory.latency_min = 1 + $urandom_range(4);
    u_memory.latency_max = u_memory.latency_min + $urandom_range(load < 4 ? 40 : 250);
    u_memory.ready_percent = 30 + $urandom_range(70);
    u_memory.valid_percent = 30 + $urandom_range(70);
    u_memory.reorder = 1'b1;
    what = $sformatf("load %0d", load);
    run_load(addr, words, target, what, status);
    if (status[1:0] != 2'b00) fail($sformatf("%s: LOAD_STATUS 0x%0h at the end", what, status));
    if (load_beats != words)
      fail($sformatf("%s: %0d beats returned for %0d words", what, load_beats, words));
    check_load_bursts(addr, words, 1'b1, what);
  end
  u_axil.read_expect(REG_INT_STATUS, 32'h0, 32'(1) << INT_LOAD_ERROR);
  if (irq_error !== 1'b0) fail("irq_error high after loads without error");

  // A start with a byte strobe clear is ignored
  clear_load_monitor();
  u_axil.write(REG_LOAD_CTRL, 32'h1, 4'b0111);
  wait_core(500);
  if (load_bursts.size() != 0) fail("a start with a strobe clear began a load");
  u_axil.read_expect(REG_LOAD_STATUS, 32'h0, 32'h3);

  // ==========================================================================
  // Loads that meet SLVERR and DECERR
  // ==========================================================================

  for (int load = 0; load < 2; load++) begin
    logic [1:0] resp = (load == 0) ? RESP_SLVERR : RESP_DECERR;

    what = $sformatf("load with %s", load == 0 ? "SLVERR" : "DECERR");
    words = 300 + $urandom_range(300);
    addr = {8'($urandom), 20'($urandom), 12'h000} + AXI_ADDR_W'(16 * $urandom_range(200));
    error_low = addr + AXI_ADDR_W'(16 * (100 + $urandom_range(150)));
    u_memory.clear_error_ranges();
    u_memory.add_error_range(error_low, error_low + 15, resp, 1'b1, 1'b0);

    // The interrupt is masked for the first and enabled for the second
    u_axil.write(REG_INT_MASK, (load == 0) ? 32'h0 : 32'(1) << INT_LOAD_ERROR);
    run_load(addr, words, 0, what, status);
    u_memory.clear_error_ranges();
    if (status[1:0] != 2'b10) fail($sformatf("%s: LOAD_STATUS 0x%0h at the end", what, status));
    if (load_error_beats == 0) fail($sformatf("%s: the error was never returned", what));
    check_load_bursts(addr, words, 1'b0, what);
    if (irq_error !== (load == 1)) begin
      fail($sformatf(
           "%s: irq_error %0b with the mask %s", what, irq_error, load == 1 ? "set" : "clear"));
    end
    check_load_error_cleared(what);
  end
  u_axil.write(REG_INT_MASK, 32'h0);

  // A load after the errors runs to its end
  addr = {8'($urandom), 20'($urandom), 12'h000};
  run_load(addr, 200, 100, "load after the errors", status);
  if (status[1:0] != 2'b00) fail($sformatf("load after the errors: LOAD_STATUS 0x%0h", status));
  check_load_bursts(addr, 200, 1'b1, "load after the errors");

  // A snapshot load reads with its own ID
  addr = {8'($urandom), 20'($urandom), 12'h000} - AXI_ADDR_W'(16 * $urandom_range(40));
  run_load(addr, 300, 0, "snapshot load", status, 1'b1);
  if (status[1:0] != 2'b00) fail($sformatf("snapshot load: LOAD_STATUS 0x%0h", status));
  check_load_bursts(addr, 300, 1'b1, "snapshot load", READ_ID_SNAPSHOT_LOAD);
  $display("tb_top: no code memory or snapshot RAM at the top, loaded words not read back");
endtask
