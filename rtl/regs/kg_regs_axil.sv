// ============================================================================
// kg_regs_axil.sv : AXI4-Lite subordinate, one access at a time
// ============================================================================

module kg_regs_axil
  import kg_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
           kg_if_axil.subordinate                   axil,
    output logic                                    access_valid,
    output logic                                    access_write,
    output logic                  [AXIL_ADDR_W-1:0] access_address,
    output logic                  [           31:0] access_wdata,
    output logic                  [            3:0] access_strobe,
    input  logic                                    access_done,
    input  logic                                    access_error,
    input  logic                  [           31:0] access_rdata
);

  typedef enum logic [2:0] {
    STATE_IDLE           = 3'd0,
    STATE_WRITE_ACCEPT   = 3'd1,
    STATE_READ_ACCEPT    = 3'd2,
    STATE_BUSY           = 3'd3,
    STATE_WRITE_RESPONSE = 3'd4,
    STATE_READ_RESPONSE  = 3'd5
  } state_e;

  state_e                   state_q;
  logic                     awready_q;
  logic                     wready_q;
  logic                     arready_q;
  logic                     bvalid_q;
  logic                     rvalid_q;
  logic                     address_taken_q;
  logic                     data_taken_q;
  logic                     access_valid_q;
  logic                     access_write_q;
  logic   [            1:0] response_q;
  logic   [           31:0] rdata_q;
  logic   [AXIL_ADDR_W-1:0] address_q;
  logic   [           31:0] wdata_q;
  logic   [            3:0] strobe_q;

  logic                     aw_fire;
  logic                     w_fire;
  logic                     ar_fire;
  logic                     address_held;
  logic                     data_held;

  assign aw_fire      = axil.awvalid && awready_q;
  assign w_fire       = axil.wvalid && wready_q;
  assign ar_fire      = axil.arvalid && arready_q;
  assign address_held = address_taken_q || aw_fire;
  assign data_held    = data_taken_q || w_fire;

  // ==========================================================================
  // Transaction sequence
  // ==========================================================================

  // A write offered in the same cycle as a read is taken first. The readies
  // rise only the cycle after a valid is seen, so the choice is made before
  // any handshake can complete.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      awready_q       <= 1'b0;
      wready_q        <= 1'b0;
      arready_q       <= 1'b0;
      bvalid_q        <= 1'b0;
      rvalid_q        <= 1'b0;
      address_taken_q <= 1'b0;
      data_taken_q    <= 1'b0;
      access_valid_q  <= 1'b0;
      access_write_q  <= 1'b0;
      response_q      <= RESP_OKAY;
      rdata_q         <= '0;
    end else begin
      access_valid_q <= 1'b0;

      unique case (state_q)
        STATE_IDLE: begin
          if (axil.awvalid || axil.wvalid) begin
            state_q   <= STATE_WRITE_ACCEPT;
            awready_q <= 1'b1;
            wready_q  <= 1'b1;
          end else if (axil.arvalid) begin
            state_q   <= STATE_READ_ACCEPT;
            arready_q <= 1'b1;
          end
        end

        STATE_WRITE_ACCEPT: begin
          if (aw_fire) begin
            awready_q       <= 1'b0;
            address_taken_q <= 1'b1;
          end
          if (w_fire) begin
            wready_q     <= 1'b0;
            data_taken_q <= 1'b1;
          end
          if (address_held && data_held) begin
            state_q         <= STATE_BUSY;
            address_taken_q <= 1'b0;
            data_taken_q    <= 1'b0;
            access_valid_q  <= 1'b1;
            access_write_q  <= 1'b1;
          end
        end

        STATE_READ_ACCEPT: begin
          if (ar_fire) begin
            state_q        <= STATE_BUSY;
            arready_q      <= 1'b0;
            access_valid_q <= 1'b1;
            access_write_q <= 1'b0;
          end
        end

        STATE_BUSY: begin
          if (access_done) begin
            response_q <= access_error ? RESP_SLVERR : RESP_OKAY;
            if (access_write_q) begin
              state_q  <= STATE_WRITE_RESPONSE;
              bvalid_q <= 1'b1;
            end else begin
              state_q  <= STATE_READ_RESPONSE;
              rvalid_q <= 1'b1;
              rdata_q  <= access_error ? '0 : access_rdata;
            end
          end
        end

        STATE_WRITE_RESPONSE: begin
          if (axil.bready) begin
            state_q  <= STATE_IDLE;
            bvalid_q <= 1'b0;
          end
        end

        STATE_READ_RESPONSE: begin
          if (axil.rready) begin
            state_q  <= STATE_IDLE;
            rvalid_q <= 1'b0;
          end
        end

        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Request payload
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      address_q <= axil.awaddr;
    end else if (ar_fire) begin
      address_q <= axil.araddr;
    end
    if (w_fire) begin
      wdata_q  <= axil.wdata;
      strobe_q <= axil.wstrb;
    end
  end

  assign access_valid = access_valid_q;
  assign access_write = access_write_q;
  assign access_address = address_q;
  assign access_wdata = wdata_q;
  assign access_strobe = strobe_q;

  // ==========================================================================
  // Port outputs
  // ==========================================================================

  // Handshake outputs are gated by the reset. The flops only clear at the
  // first reset edge, and without the gate a ready or valid left over from
  // before the reset would complete a handshake at that edge.
  assign axil.awready = rst_n && awready_q;
  assign axil.wready = rst_n && wready_q;
  assign axil.arready = rst_n && arready_q;
  assign axil.bvalid = rst_n && bvalid_q;
  assign axil.rvalid = rst_n && rvalid_q;
  assign axil.bresp = response_q;
  assign axil.rresp = response_q;
  assign axil.rdata = rdata_q;

endmodule
