// ============================================================================
// top_loop_dpi.svh : DPI-C imports of the loop model
// ============================================================================

// Set-up and bandwidth table
import "DPI-C" function void kgl_reset();

import "DPI-C" function void kgl_bw_write(
  input int          entry,
  input int          word,
  input int unsigned value
);

import "DPI-C" function int unsigned kgl_bw_read(
  input int entry,
  input int word
);

// CORDIC
import "DPI-C" function int kgl_cordic_vector(
  input  int     x,
  input  int     y,
  output longint magnitude
);

import "DPI-C" function int kgl_cordic_linear(
  input longint y,
  input longint x
);

// Stream model
import "DPI-C" function void kgl_stream_config(
  input int          channel,
  input int          word,
  input int unsigned value
);

import "DPI-C" function void kgl_stream_command(
  input int channel,
  input int opcode,
  input int argument,
  input int tag
);

import "DPI-C" function int kgl_stream_record(input int unsigned words16[16]);

import "DPI-C" function int unsigned kgl_stream_state(input int channel);

// Figures of the channel model's dumps
import "DPI-C" function int kgl_state_after(
  input  int          channel,
  input  int unsigned epoch,
  output int unsigned state
);

import "DPI-C" function int kgl_dump_figures(
  input  int          channel,
  input  int unsigned epoch,
  output int          mode,
  output int          phase,
  output int          dll,
  output longint      prompt,
  output int          rates,
  output int          carrier_rate,
  output int unsigned code_rate,
  output int          slew_valid,
  output int          slew
);

import "DPI-C" function int kgl_cn0_figures(
  input  int  channel,
  output int  estimate,
  output real estimate_double
);

import "DPI-C" function real kgl_phase_error_worst();

import "DPI-C" function void kgl_rate_error_worst(
  output real carrier_hz,
  output real code_hz
);

import "DPI-C" function void kgl_clamp_counts(
  output int carrier,
  output int code_high,
  output int code_low
);

import "DPI-C" function void kgl_saturation_counts(
  output int a,
  output int v,
  output int c
);
