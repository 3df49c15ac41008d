// ============================================================================
// kg_channel_dpi.sv : DPI-C imports of the channel model
// ============================================================================

package kg_channel_dpi;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int KGC_RECORD_WORDS = 16;

  localparam int KGC_CMD_START = 1;
  localparam int KGC_CMD_STOP = 2;
  localparam int KGC_CMD_CODE_RATE = 3;
  localparam int KGC_CMD_CARRIER_RATE = 4;
  localparam int KGC_CMD_SLEW = 5;
  localparam int KGC_CMD_TAP_OFFSETS = 6;
  localparam int KGC_CMD_LOOP_MODE = 7;
  localparam int KGC_CMD_BANDWIDTH = 8;

  localparam int KGC_STOP_COMMAND = 1;
  localparam int KGC_STOP_OVERRUN = 2;
  localparam int KGC_STOP_TIMEBASE = 3;
  localparam int KGC_STOP_CONFIG = 5;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  import "DPI-C" function void kgm_chan_reset();
  import "DPI-C" function void kgm_chan_channels(input int count);

  import "DPI-C" function void kgm_codemem_write(
    input int          word,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  import "DPI-C" function void kgm_chan_config(
    input int          channel,
    input int          word,
    input int unsigned value
  );

  // ==========================================================================
  // Commands
  // ==========================================================================

  import "DPI-C" function int kgm_chan_push(
    input int          channel,
    input int          opcode,
    input int          argument,
    input int          tag,
    input int unsigned epoch,
    input int unsigned payload_low,
    input int unsigned payload_high
  );

  import "DPI-C" function void kgm_chan_resolve(
    input int channel,
    input int tag,
    input int applied
  );

  import "DPI-C" function int kgm_chan_queue_level();

  // ==========================================================================
  // Samples
  // ==========================================================================

  import "DPI-C" function void kgm_band_sample(
    input int              band,
    input longint unsigned index,
    input int              i,
    input int              q
  );

  import "DPI-C" function void kgm_band_sample_blanked(
    input int              band,
    input longint unsigned index,
    input int              i,
    input int              q,
    input int              blanked
  );

  import "DPI-C" function void kgm_chan_timebase();

  // ==========================================================================
  // Records
  // ==========================================================================

  import "DPI-C" function int kgm_record_pop(output int unsigned words16[KGC_RECORD_WORDS]);

  import "DPI-C" function int kgm_chan_record_pop(
    input  int          channel,
    output int unsigned words16[KGC_RECORD_WORDS]
  );

  import "DPI-C" function int kgm_chan_take_next(
    input  int          channel,
    output int unsigned words16    [KGC_RECORD_WORDS],
    output int          applied_tag
  );

  import "DPI-C" function int kgm_chan_take_status(
    input  int          channel,
    input  int          opcode,
    input  int          tag,
    input  int unsigned epoch,
    output int unsigned words16     [KGC_RECORD_WORDS],
    output int          ahead_kind,
    output int unsigned ahead_epoch
  );

  import "DPI-C" function void kgm_chan_prompt_double(
    input  int  channel,
    output real i,
    output real q
  );

  // ==========================================================================
  // Stops, TIC and status
  // ==========================================================================

  import "DPI-C" function void kgm_chan_stop(
    input int              channel,
    input int              reason,
    input longint unsigned next_index
  );

  import "DPI-C" function int kgm_chan_tic(
    input  int              channel,
    input  longint unsigned tic_count,
    output int unsigned     words16  [KGC_RECORD_WORDS]
  );

  import "DPI-C" function int kgm_chan_active(input int channel);

  import "DPI-C" function int kgm_chan_rates_in_use(
    input int              channel,
    input longint unsigned first,
    input longint unsigned last,
    input int unsigned     code_rate,
    input int unsigned     carrier_rate
  );

  import "DPI-C" function int kgm_chan_errors();

endpackage
