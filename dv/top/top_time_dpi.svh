// ============================================================================
// top_time_dpi.svh : DPI-C imports of the measurement and time model
// ============================================================================

// Set-up and records
import "DPI-C" function void kgt_reset(input int num_channels);
import "DPI-C" function int kgt_record(input int unsigned words16[16]);
import "DPI-C" function void kgt_service();
import "DPI-C" function int kgt_finish(input longint unsigned latest);
import "DPI-C" function int kgt_errors();
import "DPI-C" function int kgt_records(input int kind);

// TIC
import "DPI-C" function int kgt_tic_latest(
  input longint unsigned low,
  input longint unsigned high
);

import "DPI-C" function int kgt_tic_now(
  input longint unsigned low,
  input longint unsigned high
);

import "DPI-C" function void kgt_tic_outcome(input int set);
import "DPI-C" function int kgt_tic_open_number();
import "DPI-C" function int kgt_tic_number();

import "DPI-C" function int kgt_tic_channel(
  input int number,
  input int channel
);

import "DPI-C" function void kgt_tic_arm(
  input longint unsigned next,
  input longint unsigned low,
  input longint unsigned high
);

import "DPI-C" function void kgt_tic_periodic(input int on);
import "DPI-C" function void kgt_tic_period(input int unsigned period);

import "DPI-C" function void kgt_tic_status(
  output int armed,
  output int number,
  output int pending_low,
  output int pending_high
);

import "DPI-C" function void kgt_tic_close();

import "DPI-C" function void kgt_timebase_restart(
  input longint unsigned c0,
  input int              restarts
);

import "DPI-C" function void kgt_core_reset();

import "DPI-C" function void kgt_channel_start(
  input int              channel,
  input longint unsigned count
);

import "DPI-C" function void kgt_channel_stop_seen(
  input int              channel,
  input longint unsigned count
);

// Event tags
import "DPI-C" function void kgt_event_enable(
  input int              on,
  input longint unsigned count
);

import "DPI-C" function void kgt_event_edge(
  input longint unsigned low,
  input longint unsigned high
);

import "DPI-C" function void kgt_event_adc_reset(input int high_at_release);
import "DPI-C" function void kgt_event_core_reset(input longint unsigned count);
import "DPI-C" function int kgt_event_dropped_check(input int unsigned value);

// PPS
import "DPI-C" function void kgt_pps_write(
  input int              register_index,
  input int unsigned     value,
  input longint unsigned count
);

import "DPI-C" function int kgt_pps_port(
  input longint unsigned count,
  input int              out,
  input int              valid,
  input int unsigned     qerr
);

import "DPI-C" function void kgt_pps_sync(input longint unsigned count);
import "DPI-C" function void kgt_pps_adc_reset();
import "DPI-C" function void kgt_pps_core_reset(input longint unsigned count);
import "DPI-C" function void kgt_pps_core_release(input longint unsigned count);
import "DPI-C" function int kgt_pps_edges();
import "DPI-C" function int kgt_pps_checked();

import "DPI-C" function int kgt_pps_next(
  output longint unsigned count,
  output int unsigned     qerr
);

import "DPI-C" function int kgt_pps_dropped_check(input int unsigned value);

// Channel state at a TIC, from the channel model
import "DPI-C" function int kgm_chan_tic_state(
  input  int              channel,
  input  longint unsigned tic_count,
  output int unsigned     fields16 [16]
);

// Notch model and swept jammers
import "DPI-C" function void kgn_reset();

import "DPI-C" function void kgn_config(
  input int          band,
  input int unsigned value
);

import "DPI-C" function int kgn_windows(input int band);

import "DPI-C" function int unsigned kgn_window_frequency(
  input int band,
  input int window
);

import "DPI-C" function int unsigned kgn_frequency(
  input int band,
  input int notch
);

import "DPI-C" function void kgm_sig_jammer_sweep(
  input int  jammer,
  input real rate_hz_s
);
