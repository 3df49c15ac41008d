// ============================================================================
// kg_regs_bind.sv : binds the register file checker
// ============================================================================

bind kg_regs kg_regs_checker u_regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .awvalid            (axil.awvalid),
    .awready            (axil.awready),
    .awaddr             (axil.awaddr),
    .wvalid             (axil.wvalid),
    .wready             (axil.wready),
    .wdata              (axil.wdata),
    .wstrb              (axil.wstrb),
    .bvalid             (axil.bvalid),
    .bready             (axil.bready),
    .bresp              (axil.bresp),
    .arvalid            (axil.arvalid),
    .arready            (axil.arready),
    .araddr             (axil.araddr),
    .rvalid             (axil.rvalid),
    .rready             (axil.rready),
    .rdata              (axil.rdata),
    .rresp              (axil.rresp),
    .command_req_valid  (command.req_valid),
    .command_req_ready  (command.req_ready),
    .command_req_command(command.req_command),
    .command_rsp_valid  (command.rsp_valid),
    .window_req_valid   (channel_window.req_valid),
    .window_req_ready   (channel_window.req_ready),
    .window_req_write   (channel_window.req_write),
    .window_req_select  (channel_window.req_select),
    .window_req_word    (channel_window.req_word),
    .window_req_wdata   (channel_window.req_wdata),
    .window_rsp_valid   (channel_window.rsp_valid)
);
