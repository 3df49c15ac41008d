// ============================================================================
// kg_acq_accum_pkg.sv : accumulator and peak types
// ============================================================================

package kg_acq_accum_pkg;
  import kg_pkg::*;

  localparam int CELL_W = ACQ_LOG2_MAX;  // code phase of a cell
  localparam int PAIR_W = ACQ_LOG2_MAX - 1;  // cycle of a frame, two cells
  localparam int POWER_W = 32;
  localparam int BIN_W = 6;
  localparam int BLOCK_W = 4;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef power_t [1:0] power_pair_t;

  // One frame cycle leaving the accumulator. New values feed the peak of a
  // bin's last block, old values the scan of the bin before.
  typedef struct packed {
    logic                 peak;
    logic                 scan;
    logic                 final_scan;
    logic                 pass_first;
    logic                 pass_last;
    logic [BIN_W-1:0]     bin;
    logic [PAIR_W-1:0]    pair;
    power_pair_t          new_value;
    logic                 new_odd_larger;  // new_value[1] > new_value[0]
    power_pair_t          old_value;
    logic [ACQ_EXP_W-1:0] exponent;
    logic                 saturated;       // bin so far, read with pass_last
  } acq_item_t;

  // Values of one bin, or of the best bin for the summary
  typedef struct packed {
    logic [BIN_W-1:0]     bin;
    logic [CELL_W-1:0]    code_phase;
    power_t               peak;
    power_t               second_peak;
    power_t               noise_floor;
    logic [ACQ_EXP_W-1:0] exponent;
    logic                 saturated;
  } acq_bin_result_t;

endpackage
