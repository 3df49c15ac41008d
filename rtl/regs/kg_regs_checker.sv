// ============================================================================
// kg_regs_checker.sv : AXI4-Lite and indirect request assertions
// ============================================================================

module kg_regs_checker
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [           31:0] wdata,
    input logic [            3:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic [           31:0] rdata,
    input logic [            1:0] rresp,

    input logic     command_req_valid,
    input logic     command_req_ready,
    input command_t command_req_command,
    input logic     command_rsp_valid,

    input logic                 window_req_valid,
    input logic                 window_req_ready,
    input logic                 window_req_write,
    input logic [CHANNEL_W-1:0] window_req_select,
    input logic [          5:0] window_req_word,
    input logic [         31:0] window_req_wdata,
    input logic                 window_rsp_valid
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic command_fire;
  logic window_fire;

  assign aw_fire      = awvalid && awready;
  assign w_fire       = wvalid && wready;
  assign b_fire       = bvalid && bready;
  assign ar_fire      = arvalid && arready;
  assign r_fire       = rvalid && rready;
  assign command_fire = command_req_valid && command_req_ready;
  assign window_fire  = window_req_valid && window_req_ready;

  // ==========================================================================
  // Open transactions
  // ==========================================================================

  logic address_open_q;
  logic data_open_q;
  logic read_open_q;
  logic command_open_q;
  logic window_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_open_q <= 1'b0;
      data_open_q    <= 1'b0;
      read_open_q    <= 1'b0;
      command_open_q <= 1'b0;
      window_open_q  <= 1'b0;
    end else begin
      if (aw_fire) address_open_q <= 1'b1;
      if (w_fire) data_open_q <= 1'b1;
      if (b_fire) begin
        address_open_q <= 1'b0;
        data_open_q    <= 1'b0;
      end
      if (ar_fire) read_open_q <= 1'b1;
      if (r_fire) read_open_q <= 1'b0;
      if (command_fire) command_open_q <= 1'b1;
      if (command_rsp_valid) command_open_q <= 1'b0;
      if (window_fire) window_open_q <= 1'b1;
      if (window_rsp_valid) window_open_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Manager side
  // ==========================================================================

  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("kg_regs_checker: awvalid dropped or awaddr changed before awready");

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("kg_regs_checker: wvalid dropped or wdata changed before wready");

  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("kg_regs_checker: arvalid dropped or araddr changed before arready");

  // ==========================================================================
  // Subordinate side
  // ==========================================================================

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("kg_regs_checker: bvalid dropped or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("kg_regs_checker: rvalid dropped or rdata changed before rready");

  a_response_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bvalid || bresp inside {RESP_OKAY, RESP_SLVERR}) &&
      (!rvalid || rresp inside {RESP_OKAY, RESP_SLVERR}))
  else $error("kg_regs_checker: response code %0d/%0d is neither OKAY nor SLVERR", bresp, rresp);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && rresp == RESP_SLVERR |-> rdata == '0)
  else $error("kg_regs_checker: SLVERR read returned %h", rdata);

  a_write_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> address_open_q && data_open_q)
  else $error("kg_regs_checker: write response before its address and data");

  a_read_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_open_q)
  else $error("kg_regs_checker: read response before its address");

  a_one_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !address_open_q)
  else $error("kg_regs_checker: second write address before the write response");

  a_one_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> !data_open_q)
  else $error("kg_regs_checker: second write data before the write response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_open_q)
  else $error("kg_regs_checker: second read address before the read response");

  a_one_transaction :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((address_open_q || data_open_q || aw_fire || w_fire) && (read_open_q || ar_fire)))
  else $error("kg_regs_checker: a read and a write in service together");

  // Checked inside the reset as well
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("kg_regs_checker: AXI4-Lite handshake signal high in reset");

  // ==========================================================================
  // Command and window requests
  // ==========================================================================

  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_req_valid && !command_req_ready |=> command_req_valid && $stable(
      command_req_command
  ))
  else $error("kg_regs_checker: command request dropped or changed before ready");

  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) command_req_valid |-> !command_open_q)
  else $error("kg_regs_checker: command request while one is unanswered");

  a_command_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_rsp_valid |-> command_open_q || command_fire)
  else $error("kg_regs_checker: command response without a request");

  a_command_before_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> !command_open_q && !command_req_valid)
  else $error("kg_regs_checker: write response while a command push is unanswered");

  a_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_req_valid && !window_req_ready |=> window_req_valid && $stable(
      window_req_write
  ) && $stable(
      window_req_select
  ) && $stable(
      window_req_word
  ) && $stable(
      window_req_wdata
  ))
  else $error("kg_regs_checker: window request dropped or changed before ready");

  a_window_single :
  assert property (@(posedge clk) disable iff (!rst_n) window_req_valid |-> !window_open_q)
  else $error("kg_regs_checker: window request while one is unanswered");

  a_window_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_rsp_valid |-> window_open_q || window_fire)
  else $error("kg_regs_checker: window response without a request");

  a_window_before_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid || rvalid |-> !window_open_q && !window_req_valid)
  else $error("kg_regs_checker: AXI4-Lite response while a window access is unanswered");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_address_with_data :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && w_fire);

  c_data_before_address :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !address_open_q && !aw_fire);

  c_address_before_data :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && !data_open_q && !w_fire);

  c_read_and_write_offered :
  cover property (@(posedge clk) disable iff (!rst_n)
      arvalid && awvalid && !address_open_q && !read_open_q);

  c_response_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) (bvalid && !bready) || (rvalid && !rready));

  c_command_refused_wait :
  cover property (@(posedge clk) disable iff (!rst_n) command_open_q [* 4]);

endmodule
