// ============================================================================
// tb_mitig_common.svh : kg_mitig instance, port views and sample checks
// ============================================================================

typedef struct {
  index_t index;
  logic   first;
  byte    i4;
  byte    q4;
  byte    blanked;
} sample_record_t;

logic                      clk = 1'b0;
logic                      rst_n = 1'b0;
mitig_cfg_t                cfg;
mitig_status_t             status;
logic          [BANDS-1:0] window_done;

kg_if_timebase timebase ();
kg_if_band_sample #(.WIDTH(DFE_W)) l1_in ();
kg_if_band_sample #(.WIDTH(DFE_W)) g1_in ();
kg_if_band_sample #(.WIDTH(DFE_W)) l5_in ();
kg_if_band_sample #(.WIDTH(CODE_W)) l1_out ();
kg_if_band_sample #(.WIDTH(CODE_W)) g1_out ();
kg_if_band_sample #(.WIDTH(CODE_W)) l5_out ();

kg_mitig u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .status     (status),
    .window_done(window_done),
    .timebase   (timebase),
    .l1_in      (l1_in),
    .g1_in      (g1_in),
    .l5_in      (l5_in),
    .l1_out     (l1_out),
    .g1_out     (g1_out),
    .l5_out     (l5_out)
);

always #1 clk = ~clk;

// ==========================================================================
// Port views
// ==========================================================================

logic                    restart_drive = 1'b0;
logic        [BANDS-1:0] drive_valid = '0;
logic        [BANDS-1:0] drive_first = '0;
index_t                  drive_index          [BANDS];
logic signed [DFE_W-1:0] drive_i              [BANDS];
logic signed [DFE_W-1:0] drive_q              [BANDS];

assign timebase.restart     = restart_drive;
assign timebase.open        = open_drive;
assign timebase.first_count = '0;
assign timebase.count       = '0;

assign l1_in.valid          = drive_valid[BAND_L1];
assign l1_in.first          = drive_first[BAND_L1];
assign l1_in.index          = drive_index[BAND_L1];
assign l1_in.i              = drive_i[BAND_L1];
assign l1_in.q              = drive_q[BAND_L1];
assign l1_in.blanked        = 1'b0;
assign g1_in.valid          = drive_valid[BAND_G1];
assign g1_in.first          = drive_first[BAND_G1];
assign g1_in.index          = drive_index[BAND_G1];
assign g1_in.i              = drive_i[BAND_G1];
assign g1_in.q              = drive_q[BAND_G1];
assign g1_in.blanked        = 1'b0;
assign l5_in.valid          = drive_valid[BAND_L5];
assign l5_in.first          = drive_first[BAND_L5];
assign l5_in.index          = drive_index[BAND_L5];
assign l5_in.i              = drive_i[BAND_L5];
assign l5_in.q              = drive_q[BAND_L5];
assign l5_in.blanked        = 1'b0;

logic        [ BANDS-1:0] out_valid;
logic        [ BANDS-1:0] out_first;
logic        [ BANDS-1:0] out_blanked;
index_t                   out_index   [BANDS];
logic signed [CODE_W-1:0] out_i       [BANDS];
logic signed [CODE_W-1:0] out_q       [BANDS];

assign out_valid[BAND_L1]   = l1_out.valid;
assign out_first[BAND_L1]   = l1_out.first;
assign out_blanked[BAND_L1] = l1_out.blanked;
assign out_index[BAND_L1]   = l1_out.index;
assign out_i[BAND_L1]       = l1_out.i;
assign out_q[BAND_L1]       = l1_out.q;
assign out_valid[BAND_G1]   = g1_out.valid;
assign out_first[BAND_G1]   = g1_out.first;
assign out_blanked[BAND_G1] = g1_out.blanked;
assign out_index[BAND_G1]   = g1_out.index;
assign out_i[BAND_G1]       = g1_out.i;
assign out_q[BAND_G1]       = g1_out.q;
assign out_valid[BAND_L5]   = l5_out.valid;
assign out_first[BAND_L5]   = l5_out.first;
assign out_blanked[BAND_L5] = l5_out.blanked;
assign out_index[BAND_L5]   = l5_out.index;
assign out_i[BAND_L5]       = l5_out.i;
assign out_q[BAND_L5]       = l5_out.q;

sample_record_t          expected_samples     [BANDS] [$];
index_t                  next_index           [BANDS];
logic                    next_first           [BANDS];

// ==========================================================================
// Samples in and out
// ==========================================================================

task automatic drive_sample(input int band, input int i, input int q);
  drive_valid[band] <= 1'b1;
  drive_first[band] <= next_first[band];
  drive_index[band] <= next_index[band];
  drive_i[band]     <= DFE_W'(i);
  drive_q[band]     <= DFE_W'(q);
  next_first[band] = 1'b0;
  next_index[band] = next_index[band] + 1'b1;
endtask

task automatic drive_idle(input int band);
  drive_valid[band] <= 1'b0;
  drive_first[band] <= 1'bx;
  drive_index[band] <= 'x;
  drive_i[band]     <= 'x;
  drive_q[band]     <= 'x;
endtask

// Expected output of the input driven in this cycle
function automatic void expect_sample(input int band, input byte i4, input byte q4,
                                      input byte blanked);
  sample_record_t sample;
  sample.index = drive_index[band];
  sample.first = drive_first[band];
  sample.i4 = i4;
  sample.q4 = q4;
  sample.blanked = blanked;
  expected_samples[band].push_back(sample);
endfunction

// Compares an output with the oldest expected one, and returns 0 when none
// was expected
function automatic bit compare_output(input int band);
  sample_record_t expected;
  string          label;
  label = band_label(band);
  if (expected_samples[band].size() == 0) begin
    fail($sformatf("%s: output index %0d with none expected", label, out_index[band]));
    return 1'b0;
  end
  expected = expected_samples[band].pop_front();
  if (out_index[band] !== expected.index || out_first[band] !== expected.first
      || out_i[band] !== CODE_W'(expected.i4) || out_q[band] !== CODE_W'(expected.q4)
      || out_blanked[band] !== expected.blanked[0]) begin
    fail($sformatf(
         "%s: got index %0d first %0b i %0d q %0d blanked %0b, expected index %0d first %0b i %0d q %0d blanked %0d",
         label,
         out_index[band],
         out_first[band],
         out_i[band],
         out_q[band],
         out_blanked[band],
         expected.index,
         expected.first,
         expected.i4,
         expected.q4,
         expected.blanked
         ));
  end
  return 1'b1;
endfunction

// Outputs and window latches of the cycle that ends here
task automatic check_cycle_outputs();
  for (int band = 0; band < BANDS; band++) begin
    if (out_valid[band] === 1'b1 && (!rst_n || restart_drive)) begin
      fail($sformatf("%s: output valid in reset or restart", band_label(band)));
    end
    if (out_valid[band] === 1'b1) begin
      check_output(band);
    end else if (out_valid[band] !== 1'b0 && rst_n) begin
      fail($sformatf("%s: output valid unknown", band_label(band)));
    end
    if (window_done[band] === 1'b1) begin
      check_window(band);
    end
  end
endtask
