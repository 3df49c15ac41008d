// ============================================================================
// kg_regs_tables.sv : loop bandwidth table and Doppler list
// ============================================================================

module kg_regs_tables
  import kg_pkg::*;
  import kg_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Execute stage
    input logic            decode_valid,
    input logic            decode_write,
    input logic            execute_read,
    input logic            execute_write,
    input special_e        special,
    input logic     [31:0] decode_wdata,
    input logic     [ 3:0] decode_strobe,
    input logic            acq_busy,

    // Bandwidth table
    output logic [$clog2(BANDWIDTH_ENTRIES)-1:0]                            bw_entry,
    output logic [  $clog2(BANDWIDTH_WORDS)-1:0]                            bw_word,
    output logic [                         31:0]                            bw_rdata,
    output logic [        BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table,

    // Doppler list
    output logic [$clog2(DOPPLER_BINS_MAX)-1:0]       doppler_index,
    output logic [                        31:0]       doppler_rdata,
    output logic [        DOPPLER_BINS_MAX-1:0][31:0] doppler_list
);

  localparam int BW_ENTRY_W = $clog2(BANDWIDTH_ENTRIES);
  localparam int BW_WORD_W = $clog2(BANDWIDTH_WORDS);
  localparam int DOPPLER_W = $clog2(DOPPLER_BINS_MAX);

  // ==========================================================================
  // Bandwidth table
  // ==========================================================================

  logic [       BW_ENTRY_W-1:0]                            bw_entry_q;
  logic [        BW_WORD_W-1:0]                            bw_word_q;
  logic [                 31:0]                            bw_read_q;
  logic                                                    bw_write_q;
  logic [       BW_ENTRY_W-1:0]                            bw_write_entry_q;
  logic [        BW_WORD_W-1:0]                            bw_write_word_q;
  logic [                 31:0]                            bw_write_data_q;
  logic [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_q;
  logic                                                    bw_access;
  logic                                                    bw_write;

  assign bw_access = decode_valid && special == SPECIAL_BW_DATA;
  assign bw_write  = bw_access && decode_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bw_entry_q <= '0;
      bw_word_q  <= '0;
      bw_write_q <= 1'b0;
    end else begin
      bw_write_q <= bw_write;
      if (execute_write && special == SPECIAL_BW_SELECT && decode_strobe[0]) begin
        bw_entry_q <= decode_wdata[BW_ENTRY_W-1:0];
        bw_word_q  <= decode_wdata[4+:BW_WORD_W];
      end
      if (bw_access) begin
        bw_word_q <= bw_word_q + 1'b1;
      end
    end
  end

  // Table writes take one more stage to keep the wide write decode off the
  // address decode. Accesses are at least six cycles apart, so the write
  // and the read-ahead below both land before the next access.
  always_ff @(posedge clk) begin
    if (bw_write) begin
      bw_write_entry_q <= bw_entry_q;
      bw_write_word_q  <= bw_word_q;
      bw_write_data_q  <= merge_bytes(bw_read_q, decode_wdata, decode_strobe);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bandwidth_q <= '0;
    end else if (bw_write_q) begin
      bandwidth_q[bw_write_entry_q][bw_write_word_q] <= bw_write_data_q;
    end
  end

  always_ff @(posedge clk) begin
    bw_read_q <= bandwidth_q[bw_entry_q][bw_word_q];
  end

  // ==========================================================================
  // Doppler list
  // ==========================================================================

  logic [       DOPPLER_W-1:0]       doppler_index_q;
  logic [                31:0]       doppler_read_q;
  logic                              doppler_write_q;
  logic [       DOPPLER_W-1:0]       doppler_write_index_q;
  logic [                31:0]       doppler_write_data_q;
  logic [DOPPLER_BINS_MAX-1:0][31:0] doppler_q;
  logic                              doppler_read;
  logic                              doppler_write;

  assign doppler_read  = execute_read && special == SPECIAL_DOPPLER_DATA;
  assign doppler_write = execute_write && special == SPECIAL_DOPPLER_DATA && !acq_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doppler_index_q <= '0;
      doppler_write_q <= 1'b0;
    end else begin
      doppler_write_q <= doppler_write;
      if (execute_write && special == SPECIAL_DOPPLER_INDEX && decode_strobe[0] && !acq_busy) begin
        doppler_index_q <= decode_wdata[DOPPLER_W-1:0];
      end
      if (doppler_read || doppler_write) begin
        doppler_index_q <= doppler_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (doppler_write) begin
      doppler_write_index_q <= doppler_index_q;
      doppler_write_data_q  <= merge_bytes(doppler_read_q, decode_wdata, decode_strobe);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doppler_q <= '0;
    end else if (doppler_write_q) begin
      doppler_q[doppler_write_index_q] <= doppler_write_data_q;
    end
  end

  always_ff @(posedge clk) begin
    doppler_read_q <= doppler_q[doppler_index_q];
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign bw_entry        = bw_entry_q;
  assign bw_word         = bw_word_q;
  assign bw_rdata        = bw_read_q;
  assign bandwidth_table = bandwidth_q;
  assign doppler_index   = doppler_index_q;
  assign doppler_rdata   = doppler_read_q;
  assign doppler_list    = doppler_q;

endmodule
