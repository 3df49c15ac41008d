// ============================================================================
// kg_codemem.sv : shared code memory with client arbitration
// ============================================================================

module kg_codemem #(
    parameter int NUM_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    kg_if_codemem.memory client[NUM_CLIENTS],
    kg_if_codemem.memory load
);
  import kg_pkg::*;

  localparam int PORTS = NUM_CLIENTS + 1;
  localparam int PORT_LOAD = NUM_CLIENTS;
  localparam int PORT_W = $clog2(PORTS);

  if (NUM_CLIENTS < 1) begin : gen_client_check
    $error("kg_codemem: NUM_CLIENTS must be 1 or more");
  end

  // ==========================================================================
  // Port unpacking
  // ==========================================================================

  logic [    PORTS-1:0]                     request_valid;
  logic [    PORTS-1:0]                     request_ready;
  logic [    PORTS-1:0]                     request_write;
  logic [    PORTS-1:0][CODEMEM_ADDR_W-1:0] request_addr;
  logic [    PORTS-1:0][     CODEMEM_W-1:0] request_wdata;
  logic [    PORTS-1:0]                     response_valid;
  logic [CODEMEM_W-1:0]                     response_data;

  for (genvar port = 0; port < NUM_CLIENTS; port++) begin : gen_client
    assign request_valid[port] = client[port].req_valid;
    assign request_write[port] = client[port].req_write;
    assign request_addr[port] = client[port].req_addr;
    assign request_wdata[port] = client[port].req_wdata;
    assign client[port].req_ready = request_ready[port];
    assign client[port].rsp_valid = response_valid[port];
    assign client[port].rsp_rdata = response_data;
  end

  assign request_valid[PORT_LOAD] = load.req_valid;
  assign request_write[PORT_LOAD] = load.req_write;
  assign request_addr[PORT_LOAD]  = load.req_addr;
  assign request_wdata[PORT_LOAD] = load.req_wdata;
  assign load.req_ready           = request_ready[PORT_LOAD];
  assign load.rsp_valid           = response_valid[PORT_LOAD];
  assign load.rsp_rdata           = response_data;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Loads win outright. The clients share the rest of the cycles in turn,
  // starting after the client served last.
  logic [NUM_CLIENTS-1:0] client_grant;
  logic [NUM_CLIENTS-1:0] last_grant_q;
  logic                   load_grant;

  assign load_grant = rst_n && request_valid[PORT_LOAD];

  always_comb begin
    logic [2*NUM_CLIENTS-1:0] doubled;
    logic [2*NUM_CLIENTS-1:0] mask;
    logic                     found;

    client_grant = '0;
    doubled      = {request_valid[NUM_CLIENTS-1:0], request_valid[NUM_CLIENTS-1:0]};
    mask         = '0;
    found        = 1'b0;
    for (int index = 0; index < NUM_CLIENTS; index++) begin
      if (last_grant_q[index]) begin
        mask = (2 * NUM_CLIENTS)'({NUM_CLIENTS{1'b1}}) << (index + 1);
      end
    end
    if (last_grant_q == '0) begin
      mask = {2 * NUM_CLIENTS{1'b1}};
    end
    doubled = doubled & mask;
    for (int index = 0; index < 2 * NUM_CLIENTS; index++) begin
      if (!found && doubled[index]) begin
        client_grant[index%NUM_CLIENTS] = 1'b1;
        found = 1'b1;
      end
    end
    if (!rst_n || load_grant) begin
      client_grant = '0;
    end
  end

  assign request_ready = {load_grant, client_grant};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant_q <= '0;
    end else if (client_grant != '0) begin
      last_grant_q <= client_grant;
    end
  end

  // ==========================================================================
  // Memory access
  // ==========================================================================

  // The granted request is registered before it reaches the macros, and the
  // read word is registered again, so every read answers three cycles after
  // its request was taken.
  logic                      access_valid_q;
  logic                      access_write_q;
  logic [CODEMEM_ADDR_W-1:0] access_addr_q;
  logic [     CODEMEM_W-1:0] access_wdata_q;
  logic [        PORT_W-1:0] access_port_q;
  logic                      read_valid_q;
  logic [        PORT_W-1:0] read_port_q;
  logic [         PORTS-1:0] response_valid_q;
  logic [     CODEMEM_W-1:0] response_data_q;
  logic [     CODEMEM_W-1:0] ram_rdata;
  logic [        PORT_W-1:0] grant_port;

  always_comb begin
    grant_port = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (request_ready[port]) begin
        grant_port = PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid_q   <= 1'b0;
      read_valid_q     <= 1'b0;
      response_valid_q <= '0;
    end else begin
      access_valid_q   <= (request_ready & request_valid) != '0;
      read_valid_q     <= access_valid_q && !access_write_q;
      response_valid_q <= '0;
      if (read_valid_q) begin
        response_valid_q[read_port_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    access_write_q <= request_write[grant_port];
    access_addr_q  <= request_addr[grant_port];
    access_wdata_q <= request_wdata[grant_port];
    access_port_q  <= grant_port;
    read_port_q    <= access_port_q;
    if (read_valid_q) begin
      response_data_q <= ram_rdata;
    end
  end

  kg_ram_sp #(
      .DEPTH(CODEMEM_WORDS),
      .WIDTH(CODEMEM_W)
  ) memory_inst (
      .clk  (clk),
      .en   (access_valid_q),
      .we   (access_write_q),
      .addr (access_addr_q),
      .wdata(access_wdata_q),
      .rdata(ram_rdata)
  );

  assign response_valid = response_valid_q;
  assign response_data  = response_data_q;

endmodule
