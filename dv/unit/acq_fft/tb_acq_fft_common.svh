// ============================================================================
// tb_acq_fft_common.svh : clock, transforms and drivers of the FFT testbenches
// ============================================================================

// ==========================================================================
// Clock, reset and watchdog
// ==========================================================================

logic clk = 1'b0;
logic rst_n = 1'b0;
logic clear = 1'b0;
int   cycle = 0;
int   errors = 0;
int   size_log2 = 10;

always #1 clk = !clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > CYCLE_BUDGET) begin
    $display("FAIL %s: cycle budget of %0d spent (watchdog)", TB_NAME, CYCLE_BUDGET);
    $fatal(1, "watchdog");
  end
end

function automatic void fail(input string message);
  errors++;
  if (errors <= ERRORS_SHOWN) $error("%0d: %s", cycle, message);
endfunction

// ==========================================================================
// Transforms
// ==========================================================================

kg_if_acq_frame forward_in ();
kg_if_acq_frame forward_out ();
kg_if_acq_frame inverse_in ();
kg_if_acq_frame inverse_out ();

logic forward_idle;
logic inverse_idle;

localparam int FFT_GROUPS = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS);

kg_acq_fft_forward #(
    .FFT_MAX_POINTS(FFT_MAX_POINTS)
) dut_forward (
    .clk        (clk),
    .group_rst_n({FFT_GROUPS{rst_n}}),
    .group_clear({FFT_GROUPS{clear}}),
    .in         (forward_in),
    .out        (forward_out),
    .idle       (forward_idle)
);

kg_acq_fft_inverse #(
    .FFT_MAX_POINTS(FFT_MAX_POINTS)
) dut_inverse (
    .clk        (clk),
    .group_rst_n({FFT_GROUPS{rst_n}}),
    .group_clear({FFT_GROUPS{clear}}),
    .in         (inverse_in),
    .out        (inverse_out),
    .idle       (inverse_idle)
);

// ==========================================================================
// Drivers
// ==========================================================================

typedef struct packed {
  logic                       valid;
  logic                       first;
  logic                       last;
  logic                       train;
  logic [ACQ_SIZE_W-1:0]      size_log2;
  logic [ACQ_FRAME_TAG_W-1:0] tag;
  logic [ACQ_EXP_W-1:0]       exponent;
  acq_pair_t sample;
} drive_t;

drive_t forward_drive = '0;
drive_t inverse_drive = '0;
bit     chain = 1'b0;

assign forward_in.valid     = forward_drive.valid;
assign forward_in.first     = forward_drive.first;
assign forward_in.last      = forward_drive.last;
assign forward_in.train     = forward_drive.train;
assign forward_in.size_log2 = forward_drive.size_log2;
assign forward_in.tag       = forward_drive.tag;
assign forward_in.exponent  = forward_drive.exponent;
assign forward_in.saturated = 1'b0;
assign forward_in.sample    = forward_drive.sample;

assign inverse_in.valid     = chain ? forward_out.valid : inverse_drive.valid;
assign inverse_in.first     = chain ? forward_out.first : inverse_drive.first;
assign inverse_in.last      = chain ? forward_out.last : inverse_drive.last;
assign inverse_in.train     = chain ? forward_out.train : inverse_drive.train;
assign inverse_in.size_log2 = chain ? forward_out.size_log2 : inverse_drive.size_log2;
assign inverse_in.tag       = chain ? forward_out.tag : inverse_drive.tag;
assign inverse_in.exponent  = chain ? forward_out.exponent : inverse_drive.exponent;
assign inverse_in.saturated = chain ? forward_out.saturated : 1'b0;
assign inverse_in.sample    = chain ? forward_out.sample : inverse_drive.sample;

function automatic int reverse_bits(input int value, input int width);
  int result = 0;
  for (int b = 0; b < width; b++) begin
    if (value[b]) result |= 1 << (width - 1 - b);
  end
  return result;
endfunction

// Both transforms idle and every expected frame out
task automatic wait_idle();
  int limit = cycle + 4 * (1 << size_log2) + 2000;
  do begin
    @(negedge clk);
    if (cycle > limit) begin
      fail("transforms did not empty");
      return;
    end
  end while (!(forward_idle && inverse_idle && nothing_expected() && !forward_out.valid &&
               !inverse_out.valid));
endtask
