// ============================================================================
// tb_axi_memory.sv : AXI4 memory with latency, reordering and errors
// ============================================================================

module tb_axi_memory
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [          15:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int W_BUFFER_BEATS = 64;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned ready_percent = 70;  // awready, wready and arready
  int unsigned valid_percent = 80;  // rvalid and bvalid, once a beat is due
  bit          reorder = 1'b1;  // responses of different IDs in any order
  bit          drain_in_reset = 1'b1;  // owed responses go on during a reset

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic [1:0]            resp;
    bit                    on_read;
    bit                    on_write;
  } error_range_t;

  error_range_t error_ranges[$];

  // One-shot error on the next write burst of an ID, and where it went
  bit                    write_error_armed = 1'b0;
  logic [AXI_ID_W-1:0]   write_error_id;
  logic [           1:0] write_error_resp;
  logic [AXI_ADDR_W-1:0] write_error_addr;
  int unsigned           write_errors_injected = 0;

  // Stalls: a channel is held not ready (aw, w, ar) or withholds new beats
  // (b, r) until its cycle. A valid already raised stays up.
  localparam int STALL_CHANNELS = 5;

  longint unsigned stalled_until[STALL_CHANNELS] = '{default: 0};

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
    longint unsigned       due;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_ID_W-1:0]   id;
  } write_beat_t;

  logic [AXI_DATA_W-1:0] memory[logic [AXI_ADDR_W-5:0]];

  burst_t read_queue[IDS][$];
  burst_t write_queue[$];
  burst_t response_queue[IDS][$];
  logic [AXI_DATA_W-1:0] w_data_buffer[$];
  bit w_last_buffer[$];
  write_beat_t write_log[$];

  burst_t read_current;
  bit read_active = 1'b0;
  bit bvalid_owed = 1'b0;
  burst_t write_current;
  bit write_active = 1'b0;
  longint unsigned cycle = 0;

  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned error_responses = 0;
  int unsigned abandoned_bursts = 0;
  int unsigned protocol_errors = 0;

  // ==========================================================================
  // Test access
  // ==========================================================================

  function automatic void add_error_range(input logic [AXI_ADDR_W-1:0] low,
                                          input logic [AXI_ADDR_W-1:0] high, input logic [1:0] resp,
                                          input bit on_read = 1'b1, input bit on_write = 1'b1);
    error_range_t range;

    range.low = low;
    range.high = high;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    error_ranges.delete();
  endfunction

  function automatic void error_next_write(input logic [AXI_ID_W-1:0] id, input logic [1:0] resp);
    write_error_armed = 1'b1;
    write_error_id = id;
    write_error_resp = resp;
  endfunction

  function automatic int stall_index(input string channel);
    case (channel)
      "aw":    return 0;
      "w":     return 1;
      "ar":    return 2;
      "b":     return 3;
      "r":     return 4;
      default: return -1;
    endcase
  endfunction

  function automatic void stall(input string channel, input int unsigned cycles);
    int index = stall_index(channel);

    if (index < 0) protocol_error($sformatf("no channel named %s to stall", channel));
    else stalled_until[index] = cycle + longint'(cycles);
  endfunction

  function automatic bit stalled(input string channel);
    return cycle < stalled_until[stall_index(channel)];
  endfunction

  // Unwritten memory reads a pattern of its own address
  function automatic logic [AXI_DATA_W-1:0] peek(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-5:0] beat = addr[AXI_ADDR_W-1:4];

    if (memory.exists(beat)) return memory[beat];
    return {~32'(beat), 32'(beat), 32'hA5A5_0000 | 32'(beat[15:0]), 32'(beat)};
  endfunction

  function automatic void poke(input logic [AXI_ADDR_W-1:0] addr,
                               input logic [AXI_DATA_W-1:0] data);
    memory[addr[AXI_ADDR_W-1:4]] = data;
  endfunction

  function automatic bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_data_buffer.size() == 0;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [AXI_ADDR_W-1:0] beat_address(input burst_t burst,
                                                         input int unsigned beat);
    return {burst.addr[AXI_ADDR_W-1:4], 4'h0} + AXI_ADDR_W'(beat * AXI_BEAT_BYTES);
  endfunction

  function automatic logic [1:0] classify(input logic [AXI_ADDR_W-1:0] addr, input int unsigned len,
                                          input bit is_read);
    logic [AXI_ADDR_W-1:0] first = {addr[AXI_ADDR_W-1:4], 4'h0};
    logic [AXI_ADDR_W-1:0] last = first + AXI_ADDR_W'((len + 1) * AXI_BEAT_BYTES - 1);

    foreach (error_ranges[k]) begin
      if ((is_read ? error_ranges[k].on_read : error_ranges[k].on_write) &&
          first <= error_ranges[k].high && last >= error_ranges[k].low) begin
        return error_ranges[k].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic longint unsigned due_time();
    return cycle + longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Picks an ID whose oldest entry is due: at random, or the oldest of all
  function automatic int pick_due(input bit is_read);
    int candidates[$];
    longint unsigned oldest = 0;
    longint unsigned due;
    int choice = -1;

    for (int id = 0; id < IDS; id++) begin
      if (is_read ? (read_queue[id].size() != 0 && read_queue[id][0].due <= cycle)
                  : (response_queue[id].size() != 0 && response_queue[id][0].due <= cycle)) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    if (reorder) return candidates[$urandom_range(candidates.size()-1)];
    foreach (candidates[k]) begin
      due = is_read ? read_queue[candidates[k]][0].due : response_queue[candidates[k]][0].due;
      if (choice < 0 || due < oldest) begin
        choice = candidates[k];
        oldest = due;
      end
    end
    return choice;
  endfunction

  function automatic void protocol_error(input string message);
    protocol_errors++;
    $error("axi memory: %s", message);
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // A manager in reset abandons its write bursts, so their data never comes.
  function automatic void enter_reset();
    abandoned_bursts += write_queue.size() + int'(write_active);
    writes_outstanding -= write_queue.size() + int'(write_active);
    write_queue.delete();
    write_active = 1'b0;
    w_data_buffer.delete();
    w_last_buffer.delete();
    if (!drain_in_reset) drop_responses();
  endfunction

  function automatic void drop_responses();
    if (bvalid_owed) writes_outstanding--;
    bvalid_owed = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      reads_outstanding -= read_queue[id].size();
      writes_outstanding -= response_queue[id].size();
      read_queue[id].delete();
      response_queue[id].delete();
    end
    reads_outstanding -= int'(read_active);
    read_active = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  bit in_reset = 1'b0;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  always @(posedge clk) begin
    int pick;
    burst_t response;
    burst_t burst;
    logic [AXI_DATA_W-1:0] data;
    bit last;
    write_beat_t entry;

    cycle++;

    // Read address
    if (arvalid && arready) begin
      burst.id   = arid;
      burst.addr = araddr;
      burst.len  = arlen;
      burst.beat = 0;
      burst.due  = due_time();
      burst.resp = classify(araddr, arlen, 1'b1);
      read_queue[arid].push_back(burst);
      reads_outstanding++;
      read_bursts++;
    end

    // Read data
    if (rvalid && rready && read_active) begin
      if (read_current.beat == read_current.len) begin
        read_active = 1'b0;
        reads_outstanding--;
      end else begin
        read_current.beat++;
      end
    end

    // Write address
    if (awvalid && awready) begin
      burst.id   = awid;
      burst.addr = awaddr;
      burst.len  = awlen;
      burst.beat = 0;
      burst.due  = 0;
      burst.resp = classify(awaddr, awlen, 1'b0);
      if (write_error_armed && awid == write_error_id) begin
        burst.resp = write_error_resp;
        write_error_addr = awaddr;
        write_error_armed = 1'b0;
        write_errors_injected++;
      end
      write_queue.push_back(burst);
      writes_outstanding++;
      write_bursts++;
    end

    // Write data, which may come ahead of its address
    if (wvalid && wready) begin
      w_data_buffer.push_back(wdata);
      w_last_buffer.push_back(wlast);
    end

    // Match data to addresses in order
    while (w_data_buffer.size() != 0 && (write_active || write_queue.size() != 0)) begin
      if (!write_active) begin
        write_current = write_queue.pop_front();
        write_active  = 1'b1;
      end
      data = w_data_buffer.pop_front();
      last = w_last_buffer.pop_front();
      if (last != (write_current.beat == write_current.len)) begin
        protocol_error($sformatf(
                       "wlast %0d on beat %0d of a %0d-beat burst to 0x%010h",
                       last,
                       write_current.beat,
                       write_current.len + 1,
                       write_current.addr
                       ));
      end
      if (write_current.resp == RESP_OKAY) begin
        entry.addr = beat_address(write_current, write_current.beat);
        entry.data = data;
        entry.id   = write_current.id;
        poke(entry.addr, data);
        write_log.push_back(entry);
      end
      if (write_current.beat == write_current.len) begin
        write_current.due = due_time();
        response_queue[write_current.id].push_back(write_current);
        write_active = 1'b0;
      end else begin
        write_current.beat++;
      end
    end

    // Write response
    if (bvalid && bready && bvalid_owed) begin
      bvalid_owed = 1'b0;
      writes_outstanding--;
    end

    // Reset edges, after the handshakes of this edge
    if (!rst_n && !in_reset) enter_reset();
    if (rst_n && in_reset && drain_in_reset) drop_responses();
    in_reset = !rst_n;

    // Next outputs
    arready <= chance(ready_percent) && !stalled("ar");
    awready <= chance(ready_percent) && !stalled("aw");
    wready  <= w_data_buffer.size() < W_BUFFER_BEATS && chance(ready_percent) && !stalled("w");

    // A response dropped at a reset edge is withdrawn even if not accepted.
    if (!bvalid_owed) bvalid <= 1'b0;
    if (!read_active) rvalid <= 1'b0;

    if (!(bvalid && !bready && bvalid_owed)) begin
      pick = pick_due(1'b0);
      if (pick >= 0 && chance(valid_percent) && !stalled("b")) begin
        response = response_queue[pick].pop_front();
        bvalid <= 1'b1;
        bvalid_owed = 1'b1;
        bid   <= response.id;
        bresp <= response.resp;
        if (response.resp != RESP_OKAY) error_responses++;
      end else begin
        bvalid <= 1'b0;
      end
    end

    if (!(rvalid && !rready && read_active)) begin
      if (!read_active) begin
        pick = pick_due(1'b1);
        if (pick >= 0) begin
          read_current = read_queue[pick].pop_front();
          read_active  = 1'b1;
          if (read_current.resp != RESP_OKAY) error_responses++;
        end
      end
      if (read_active && chance(valid_percent) && !stalled("r")) begin
        rvalid <= 1'b1;
        rid <= read_current.id;
        rresp <= read_current.resp;
        rlast <= read_current.beat == read_current.len;
        if (read_current.resp == RESP_OKAY) begin
          rdata <= peek(beat_address(read_current, read_current.beat));
        end else begin
          rdata <= {4{32'hDEAD_BEEF}};
        end
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
    end
  end

endmodule
