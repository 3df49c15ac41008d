// ============================================================================
// kg_sched_context.sv : channel context RAMs and their read port
// ============================================================================

module kg_sched_context
  import kg_pkg::*;
  import kg_sched_pkg::*;
#(
    parameter int NUM_CHANNELS = 128
) (
    input logic clk,
    input logic rst_n,

    // Reads
    input  logic                            restart,
    input  logic                            pick_valid,
    input  logic [$clog2(NUM_CHANNELS)-1:0] pick_channel,
    input  logic                            control_read_valid,
    input  logic [$clog2(NUM_CHANNELS)-1:0] control_read_channel,
    input  logic                            window_read_valid,
    input  logic [$clog2(NUM_CHANNELS)-1:0] window_read_channel,
    output logic                            control_read_grant,
    output logic                            window_read_grant,
    output logic                            side_request,

    output cfg_words_t     cfg_rdata,
    output chan_state_t    state_rdata,
    output chan_update_t   command_rdata,
    output chan_update_t   loop_rdata,
    output slew_position_t slew_command_rdata,
    output slew_position_t slew_loop_rdata,

    // Writes
    input logic                                      cfg_write_valid,
    input logic           [           CHANNEL_W-1:0] cfg_write_channel,
    input cfg_words_t                                cfg_write_data,
    input logic                                      state_write_enable,
    input logic           [$clog2(NUM_CHANNELS)-1:0] state_write_address,
    input chan_state_t                               state_write_data,
    input logic                                      answer_valid,
    input logic           [$clog2(NUM_CHANNELS)-1:0] answer_index,
    input chan_update_t                              answer_update,
    input logic                                      loop_valid,
    input logic           [$clog2(NUM_CHANNELS)-1:0] loop_index,
    input chan_update_t                              loop_update,
    input logic                                      slew_write_valid,
    input logic                                      slew_write_loop,
    input logic           [$clog2(NUM_CHANNELS)-1:0] slew_write_channel,
    input slew_position_t                            slew_write_data,

    output logic [NUM_CHANNELS-1:0][BAND_W-1:0] channel_band
);

  localparam int CH_W = $clog2(NUM_CHANNELS);
  localparam int STATE_W = $bits(chan_state_t);
  localparam int UPDATE_W = $bits(chan_update_t);
  localparam int SLEW_W = $bits(slew_position_t);

  // ==========================================================================
  // Context read arbitration
  // ==========================================================================

  // The dispatch pipeline reads every context RAM in stage C. A side read
  // of the sequencer or the window blocks the pick while it is requested,
  // so it is launched into the address registers in a cycle without a pick
  // and read in the next, which is also the cycle of its grant. The data
  // follows the grant by one cycle, as for stage C.
  logic            side_launch;
  logic            side_read_q;
  logic            side_control_q;
  logic [CH_W-1:0] side_address;

  assign side_request       = control_read_valid || window_read_valid;
  assign side_launch        = side_request && !side_read_q;
  assign side_address       = control_read_valid ? control_read_channel : window_read_channel;
  assign control_read_grant = side_read_q && side_control_q;
  assign window_read_grant  = side_read_q && !side_control_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      side_read_q <= 1'b0;
    end else begin
      side_read_q <= side_launch;
    end
  end

  always_ff @(posedge clk) begin
    if (side_launch) begin
      side_control_q <= control_read_valid;
    end
  end

  // ==========================================================================
  // Context RAMs
  // ==========================================================================

  // Band of every channel, for the command queue's rate check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_band <= '0;
    end else if (cfg_write_valid && int'(cfg_write_channel) < NUM_CHANNELS) begin
      channel_band[cfg_write_channel] <= cfg_write_data[0][BAND_W-1:0];
    end
  end

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CFG_W)
  ) cfg_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (cfg_write_valid),
      .wr_addr     (CH_W'(cfg_write_channel)),
      .wr_data     (cfg_write_data),
      .rd_data     (cfg_rdata)
  );

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) state_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (state_write_enable),
      .wr_addr     (state_write_address),
      .wr_data     (state_write_data),
      .rd_data     (state_rdata)
  );

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) command_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (answer_valid && rst_n),
      .wr_addr     (answer_index),
      .wr_data     (answer_update),
      .rd_data     (command_rdata)
  );

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) loop_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (loop_valid && rst_n),
      .wr_addr     (loop_index),
      .wr_data     (loop_update),
      .rd_data     (loop_rdata)
  );

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SLEW_W)
  ) slew_command_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (slew_write_valid && !slew_write_loop),
      .wr_addr     (slew_write_channel),
      .wr_data     (slew_write_data),
      .rd_data     (slew_command_rdata)
  );

  kg_sched_context_ram #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SLEW_W)
  ) slew_loop_ram_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .pick_valid  (pick_valid),
      .pick_address(pick_channel),
      .side_launch (side_launch),
      .side_address(side_address),
      .wr_en       (slew_write_valid && slew_write_loop),
      .wr_addr     (slew_write_channel),
      .wr_data     (slew_write_data),
      .rd_data     (slew_loop_rdata)
  );

endmodule
