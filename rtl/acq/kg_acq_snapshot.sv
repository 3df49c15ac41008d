// ============================================================================
// kg_acq_snapshot.sv : snapshot RAM with job slot and load writes
// ============================================================================

module kg_acq_snapshot
  import kg_pkg::*;
#(
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS,
    localparam int WORDS = 4 * FFT_MAX_POINTS / LANES_PER_WORD,
    localparam int WORD_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Job port, one access every fourth cycle, data two cycles after a read
    input  logic                   job_valid,
    output logic                   job_ready,
    input  logic                   job_write,
    input  logic [WORD_ADDR_W-1:0] job_word,
    input  logic [     WORD_W-1:0] job_wdata,
    output logic                   job_rsp_valid,
    output logic [     WORD_W-1:0] job_rsp_data,

    // Loads from memory, 16 samples a beat
    input  logic              load_valid,
    output logic              load_ready,
    input  logic [      12:0] load_word,
    input  logic [BEAT_W-1:0] load_data,
    output logic              load_taken
);

  localparam int SLOT_W = 2;
  localparam int BEAT_ADDR_W = WORD_ADDR_W - 1;
  localparam int LOAD_WORD_W = 13;

  // ==========================================================================
  // Slot
  // ==========================================================================

  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign job_ready = rst_n && slot_q == '0;

  logic job_access;

  assign job_access = job_valid && job_ready;

  // ==========================================================================
  // Load beats
  // ==========================================================================

  // A beat is held while its two halves are written in cycles the job does
  // not take, and the next is taken after it, so ready comes from a flop.
  // Beats past the end of the RAM are taken and dropped.
  logic                   beat_valid_q;
  logic                   beat_high_q;
  logic [BEAT_ADDR_W-1:0] beat_word_q;
  logic [     BEAT_W-1:0] beat_data_q;
  logic                   load_write;
  logic                   beat_done;
  logic                   beat_inside;

  assign load_write = beat_valid_q && !job_access;
  assign beat_done  = load_write && beat_high_q;
  assign load_ready = rst_n && !beat_valid_q;
  assign load_taken = load_valid && load_ready;

  if (LOAD_WORD_W > BEAT_ADDR_W) begin : gen_range
    assign beat_inside = load_word[LOAD_WORD_W-1:BEAT_ADDR_W] == '0;
  end else begin : gen_whole
    assign beat_inside = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_high_q  <= 1'b0;
    end else begin
      if (load_taken) begin
        beat_valid_q <= beat_inside;
        beat_high_q  <= 1'b0;
      end else if (beat_done) begin
        beat_valid_q <= 1'b0;
      end else if (load_write) begin
        beat_high_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_taken) begin
      beat_word_q <= load_word[BEAT_ADDR_W-1:0];
      beat_data_q <= load_data;
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic                   ram_enable;
  logic                   ram_write;
  logic [WORD_ADDR_W-1:0] ram_address;
  logic [     WORD_W-1:0] ram_wdata;
  logic [     WORD_W-1:0] ram_rdata;

  always_comb begin
    if (job_access) begin
      ram_enable  = 1'b1;
      ram_write   = job_write;
      ram_address = job_word;
      ram_wdata   = job_wdata;
    end else begin
      ram_enable  = load_write;
      ram_write   = 1'b1;
      ram_address = {beat_word_q, beat_high_q};
      ram_wdata   = beat_high_q ? beat_data_q[BEAT_W-1-:WORD_W] : beat_data_q[WORD_W-1:0];
    end
  end

  kg_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) snapshot_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic read_issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      job_rsp_valid <= 1'b0;
    end else begin
      read_issued_q <= job_access && !job_write;
      job_rsp_valid <= read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued_q) begin
      job_rsp_data <= ram_rdata;
    end
  end

endmodule
