// ============================================================================
// kg_regs_decode.sv : registered address decode of the register file
// ============================================================================

module kg_regs_decode
  import kg_pkg::*;
  import kg_regs_pkg::*;
#(
    parameter int NUM_ENGINES = DEFAULT_ENGINES
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       access_valid,
    input  logic                       access_write,
    input  logic     [AXIL_ADDR_W-1:0] access_address,
    input  logic     [           31:0] access_wdata,
    input  logic     [            3:0] access_strobe,
    output logic                       decode_valid,
    output logic                       decode_write,
    output logic     [           31:0] decode_wdata,
    output logic     [            3:0] decode_strobe,
    output logic     [   RW_COUNT-1:0] rw_hit,
    output special_e                   special,
    output logic     [            5:0] index
);


  special_e                special_d;
  logic     [         5:0] index_d;
  logic     [RW_COUNT-1:0] rw_hit_d;
  logic     [         3:0] region;
  logic     [         5:0] offset;
  logic                    in_map;

  assign region = access_address[11:8];
  assign offset = access_address[7:2];
  assign in_map = (access_address[AXIL_ADDR_W-1:12] == '0);

  always_comb begin
    for (int i = 0; i < RW_COUNT; i++) begin
      rw_hit_d[i] = in_map && (access_address[11:2] == RW_MAP[i].address[11:2]);
    end
  end

  always_comb begin
    special_d = SPECIAL_NONE;
    index_d   = '0;

    if (in_map) begin
      unique case (region)
        REGION_GLOBAL: begin
          if (offset == 6'd0) special_d = SPECIAL_ID;
          if (offset == 6'd1) special_d = SPECIAL_BUILD;
        end

        REGION_SAMPLE: begin
          unique case (offset)
            6'd2:    special_d = SPECIAL_SAMPLE_STATUS;
            6'd3:    special_d = SPECIAL_RESTART_LO;
            6'd4:    special_d = SPECIAL_RESTART_HI;
            6'd5:    special_d = SPECIAL_LATEST_LO;
            6'd6:    special_d = SPECIAL_LATEST_HI;
            6'd9:    special_d = SPECIAL_HIST_SEQUENCE;
            6'd12:   special_d = SPECIAL_AGC_GAIN;
            default: ;
          endcase
          if (offset[5:4] != 2'd0) begin
            special_d = SPECIAL_HISTOGRAM;
            index_d   = {offset[5:4] - 2'd1, offset[3:0]};
          end
        end

        REGION_FRONT_END: begin
          index_d = {4'd0, offset[5:4] - 2'd1};
          if (offset[5:4] != 2'd0) begin
            unique case (offset[3:0])
              4'd4:    special_d = SPECIAL_MIT_POWER_IN;
              4'd5:    special_d = SPECIAL_MIT_POWER_OUT;
              4'd6:    special_d = SPECIAL_MIT_WINDOW;
              4'd7:    special_d = SPECIAL_MIT_SEQUENCE;
              4'd8:    special_d = SPECIAL_MIT_NOTCH_FREQ;
              default: ;
            endcase
          end
        end

        REGION_SCHEDULER: begin
          index_d = {4'd0, offset[1:0]};
          unique case (offset)
            6'd0, 6'd1, 6'd2: special_d = SPECIAL_RING_NEWEST;
            6'd4:             special_d = SPECIAL_OVERRUN_COUNT;
            6'd5:             special_d = SPECIAL_ACTIVE_CHANNELS;
            6'd24:            special_d = SPECIAL_ENG_CLEAR;
            default:          ;
          endcase
          if (offset >= 6'd8 && offset < 6'(8 + 4 * NUM_ENGINES)) begin
            index_d = {4'd0, offset[3:2] - 2'd2};
            unique case (offset[1:0])
              2'd0: special_d = SPECIAL_ENG_BUSY_LO;
              2'd1: special_d = SPECIAL_ENG_BUSY_HI;
              2'd2: special_d = SPECIAL_ENG_TOTAL_LO;
              2'd3: special_d = SPECIAL_ENG_TOTAL_HI;
            endcase
          end
        end

        REGION_COMMAND: begin
          index_d = {4'd0, offset[1:0]};
          unique case (offset)
            6'd0, 6'd1, 6'd2, 6'd3: special_d = SPECIAL_CMD_WORD;
            6'd4:                   special_d = SPECIAL_CMD_LEVEL;
            6'd5:                   special_d = SPECIAL_CMD_REFUSED;
            default:                ;
          endcase
        end

        REGION_CHANNEL: begin
          if (offset == 6'd1) special_d = SPECIAL_CH_WORD;
          if (offset == 6'd2) special_d = SPECIAL_CH_DATA;
        end

        REGION_BANDWIDTH: begin
          if (offset == 6'd0) special_d = SPECIAL_BW_SELECT;
          if (offset == 6'd1) special_d = SPECIAL_BW_DATA;
        end

        REGION_ACQ: begin
          if (offset == 6'd1) special_d = SPECIAL_ACQ_STATUS;
          if (offset == 6'd11) special_d = SPECIAL_ACQ_CYCLES;
          if (offset == 6'd12) special_d = SPECIAL_ACQ_FIRST_LO;
          if (offset == 6'd13) special_d = SPECIAL_ACQ_FIRST_HI;
          if (offset == 6'd16) special_d = SPECIAL_DOPPLER_INDEX;
          if (offset == 6'd17) special_d = SPECIAL_DOPPLER_DATA;
        end

        REGION_TIME: begin
          if (offset == 6'd4) special_d = SPECIAL_TIC_STATUS;
          if (offset == 6'd10) special_d = SPECIAL_EVENT_STATUS;
          if (offset == 6'd15) special_d = SPECIAL_PPS_STEP;
        end

        REGION_RING: begin
          index_d = {4'd0, offset[5:4]};
          unique case (offset[3:0])
            4'd4:    special_d = SPECIAL_RING_WRITE;
            4'd6:    special_d = SPECIAL_RING_STATUS;
            4'd7:    special_d = SPECIAL_RING_DISCARDED;
            default: ;
          endcase
        end

        REGION_LOAD: begin
          if (offset == 6'd4) special_d = SPECIAL_LOAD_CTRL;
          if (offset == 6'd5) special_d = SPECIAL_LOAD_STATUS;
        end

        REGION_INTERRUPT: begin
          if (offset == 6'd0) special_d = SPECIAL_INT_STATUS;
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Decode register
  // ==========================================================================

  logic                    decode_valid_q;
  logic                    decode_write_q;
  logic     [        31:0] decode_wdata_q;
  logic     [         3:0] decode_strobe_q;
  logic     [RW_COUNT-1:0] rw_hit_q;
  special_e                special_q;
  logic     [         5:0] index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      decode_write_q  <= access_write;
      decode_wdata_q  <= access_wdata;
      decode_strobe_q <= access_strobe;
      rw_hit_q        <= rw_hit_d;
      special_q       <= special_d;
      index_q         <= index_d;
    end
  end

  assign decode_valid  = decode_valid_q;
  assign decode_write  = decode_write_q;
  assign decode_wdata  = decode_wdata_q;
  assign decode_strobe = decode_strobe_q;
  assign rw_hit        = rw_hit_q;
  assign special       = special_q;
  assign index         = index_q;

  // Byte lanes within a word are selected by the strobes
  logic unused;
  assign unused = ^access_address[1:0];

endmodule
