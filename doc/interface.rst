.. ==========================================================================
.. interface.rst : ports, registers, commands and records of kg_top
.. ==========================================================================

=======================================
Kalgoorlie-GNSS Baseband: Interface
=======================================

1 Block overview
================

``kg_top`` is a GNSS baseband subsystem. It takes a complex 4-bit ADC pair
carrying L1/E1/G1 at quasi-zero IF and a real 4-bit ADC carrying L5/E5a at
low IF, forms three complex sub-bands, correlates up to 128 channels in
time-multiplexed engines, closes tracking loops, runs FFT acquisition and
writes its results to four rings in system memory over an AXI4 manager port.
Firmware configures it through an AXI4-Lite subordinate port.

Everything a test can observe is given in this document: the ports, the
arithmetic of the sample path, the channel commands and their statuses, the
record formats, the ring pointer rules and the registers. Where two requests
can meet on one address or resource, the outcome is stated, or the order is
stated to be free.

2 Ports
=======

2.1 Build parameters
--------------------

The block is built with the following parameters of ``kg_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_CHANNELS``
     - 128
     - 16 to 128
     - Channel contexts
   * - ``NUM_ENGINES``
     - 2
     - 1 to 4
     - Correlator engines
   * - ``NUM_LANES``
     - 8
     - 4 or 8
     - Lanes per engine (a 4-lane engine takes two cycles per eight-sample word)
   * - ``FFT_MAX_POINTS``
     - 16384
     - 4096 to 16384, power of two
     - Largest acquisition transform

2.2 Port list
-------------

All ports are flat. Every input is sampled on the rising edge of its clock,
and every output is driven from a flop of its clock domain. The AXI4-Lite
ready and valid outputs and the interrupt outputs are in addition gated by
``core_rst_n``, so that no handshake completes in the first cycle of a reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``adc_clk``
     - in
     - 1
     - 
     - ADC clock, 81.84 MHz
   * - ``adc_rst_n``
     - in
     - 1
     - adc_clk
     - Synchronous reset of the ADC domain, active low
   * - ``core_clk``
     - in
     - 1
     - 
     - Core clock, 575 MHz
   * - ``core_rst_n``
     - in
     - 1
     - core_clk
     - Synchronous reset of the core domain, active low
   * - ``adc_l1_i``
     - in
     - 4
     - adc_clk
     - L1/E1/G1 in-phase ADC code, offset binary
   * - ``adc_l1_q``
     - in
     - 4
     - adc_clk
     - L1/E1/G1 quadrature ADC code, offset binary
   * - ``adc_l5``
     - in
     - 4
     - adc_clk
     - L5/E5a ADC code, offset binary
   * - ``agc_l1_gain``
     - out
     - 8
     - adc_clk
     - Gain word for the L1/E1/G1 RF path
   * - ``agc_l5_gain``
     - out
     - 8
     - adc_clk
     - Gain word for the L5/E5a RF path
   * - ``event_in``
     - in
     - 1
     - async
     - External event, time-tagged on its rising edge
   * - ``pps_out``
     - out
     - 1
     - adc_clk
     - Pulse per second
   * - ``pps_qerr``
     - out
     - 32
     - adc_clk
     - Quantization error of the next PPS edge, unsigned fraction of one ADC period
   * - ``pps_qerr_valid``
     - out
     - 1
     - adc_clk
     - ``pps_qerr`` holds the error of the next edge
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - core_clk
     - AXI4-Lite write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - core_clk
     - Byte address, bits [1:0] ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - core_clk
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - core_clk
     - Write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - core_clk
     - Write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - core_clk
     - Write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``, ``s_axil_arprot``
     - in, out, in, in
     - 1, 1, 16, 3
     - core_clk
     - Read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - core_clk
     - Read data and response
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - core_clk
     - AXI4 write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 4, 40, 8, 3, 2
     - core_clk
     - Write address, length, size (always 4, 16 bytes) and burst (always INCR)
   * - ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``, ``m_axi_awqos``
     - out
     - 1, 4, 3, 4
     - core_clk
     - Constant 0, 0011, 000 and 0000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - core_clk
     - Write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - core_clk
     - Write data (strobes always all ones) and last beat
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid``, ``m_axi_bresp``
     - in, out, in, in
     - 1, 1, 4, 2
     - core_clk
     - Write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - core_clk
     - Read address handshake
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 4, 40, 8, 3, 2
     - core_clk
     - Read address, as for writes
   * - ``m_axi_arlock``, ``m_axi_arcache``, ``m_axi_arprot``, ``m_axi_arqos``
     - out
     - 1, 4, 3, 4
     - core_clk
     - Constant 0, 0011, 000 and 0000
   * - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in, out, in, in, in, in
     - 1, 1, 4, 128, 2, 1
     - core_clk
     - Read data
   * - ``irq_ring``
     - out
     - 1
     - core_clk
     - Level interrupt, ring sources
   * - ``irq_acq``
     - out
     - 1
     - core_clk
     - Level interrupt, acquisition sources
   * - ``irq_time``
     - out
     - 1
     - core_clk
     - Level interrupt, TIC, event and PPS sources
   * - ``irq_error``
     - out
     - 1
     - core_clk
     - Level interrupt, error sources

The manager uses one ID per stream. Write IDs are 0 (dump ring), 1
(measurement ring), 2 (acquisition ring) and 3 (snapshot ring). Read IDs are 0
(code-memory load) and 1 (snapshot load).

2.3 Resets
----------

Each clock domain has its own synchronous reset. A reset of one domain alone
is allowed at any time, including in the middle of an AXI transfer, and has
the effects in the following table.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``core_rst_n`` asserted
     - Every register returns to its reset value, every channel and job is
       dropped without records, the command queue is emptied and the ring
       write pointers return to zero. No AXI4-Lite handshake is accepted
       (``awready``, ``wready``, ``arready`` low) and no response is driven
       (``bvalid``, ``rvalid`` low) while the reset is asserted. The AXI4
       manager drives ``awvalid``, ``wvalid`` and ``arvalid`` low and
       ``bready`` and ``rready`` high, so it takes and discards any response
       still owed by the interconnect. Interrupt outputs are low.
   * - ``core_rst_n`` released
     - The first AXI4-Lite transfer can start on the first rising edge after
       release and completes normally. The sample path stays closed until the
       restart handshake of section 3.3 completes, which needs about eight
       ADC clock periods after the ADC clock runs.
   * - ``adc_rst_n`` asserted
     - The receiver count returns to zero, the ADC inputs are ignored, the AGC
       gain words go to zero and ``pps_out`` and ``pps_qerr_valid`` go low.
       The core side sees a timebase restart (section 3.3).
   * - ``adc_rst_n`` released
     - The receiver count starts at zero with the first sample after release,
       and the restart handshake runs again.

Note that the AXI4 manager can abandon a burst in the middle when the core is
reset. The interconnect must accept that a manager under reset stops driving
``wvalid``, and it must return every response still owed before
``core_rst_n`` is released, because the block cannot tell such a response
from one to a new request.

3 Sample path
=============

3.1 ADC codes
-------------

Each ADC code ``c`` (0 to 15) is offset binary and stands for the odd level
``2c - 15`` (from -15 to +15). The complex pair carries L1/E1 and G1 as
``adc_l1_i + j adc_l1_q``. The real ADC carries L5/E5a.

3.2 Receiver count
------------------

The ADC clock period must be at least six core clock periods (10.43 ns at
575 MHz), because the front end takes at most one sample every six core
cycles. The receiver count is a 64-bit count of ``adc_clk`` rising edges. The sample
on the ADC inputs at the first rising edge after ``adc_rst_n`` is released
has count 0, and the count goes up by one each edge. A stopped ADC clock
stops the count, so the samples of one timebase are always contiguous.

3.3 Timebase restart
--------------------

A timebase restart happens after either reset is released and whenever
``SAMPLE_CTRL.ENABLE`` is set. In the restart, the core side holds its
request low until the ADC side has acknowledged it, clears the sample
FIFO, then raises the request. The ADC side answers with the count of the
first sample it forwards. This sample (count ``C0``, the restart count) is
the first sample of the new timebase, and every later sample has the next
count. A reset of any length, even shorter than one ADC period, causes a
restart.

At a restart the core side:

* stops every channel with the stop reason TIMEBASE (section 4.1),
* invalidates every ring block (section 3.8),
* aborts a running acquisition job with the status TIMEBASE,
* clears the front-end filter and mitigation state,
* writes a timebase record to the measurement ring (section 7.6),
* sets ``INT_STATUS.TIMEBASE``.

``SAMPLE_STATUS.RESTART_COUNT`` then holds ``C0``. While
``SAMPLE_CTRL.ENABLE`` is clear, samples are discarded and the timebase is
closed. With both clocks running, the timebase opens within 16 ADC clock
periods of the later of the reset release and the setting of ``ENABLE``.

3.4 Clock loss and ADC monitors
-------------------------------

The clock-stop watchdog runs while ``SAMPLE_CTRL.ENABLE`` is set, open or
not, and counts core cycles since the last sample (or since ``ENABLE`` was
set). ``SAMPLE_STATUS.CLOCK_LOST`` is set, and ``INT_STATUS.CLOCK_LOST``
raised, between ``STOP_TIMEOUT`` and ``STOP_TIMEOUT + 4`` core cycles after
that (``SAMPLE_TIMEOUT`` register, default 1,000 cycles). When samples arrive
again, or ``ENABLE`` is cleared, ``CLOCK_LOST`` clears. The receiver count
continues from where it stopped and no restart takes place. Channels keep
running and simply wait for samples.

Each of the three converters (L1 I, L1 Q, L5) has a histogram of its 16 codes
over a window of ``2^HIST_LOG2`` samples (``HIST_LOG2`` from 10 to 24,
values outside are clamped). Windows start at receiver counts that are
multiples of the window length, and a window that began before the restart
count is not reported. Within 8 core cycles of the last sample of a window, the 48 bin counts are
copied to the ``HIST`` registers, ``HIST_SEQUENCE`` increments and
``INT_STATUS.HISTOGRAM`` is raised. A change of ``HIST_LOG2`` while the
timebase is open drops the window in progress. A read of the histogram registers during
an update can return bins of two windows; firmware compares ``HIST_SEQUENCE``
before and after.

3.5 Automatic gain control
--------------------------

There is one AGC gain word per RF path: L1 (using the I and Q histograms) and
L5. In loop mode the word is updated at the end of each reported histogram
window, so a partial window after a restart changes nothing. Histograms and
the loop run only while the timebase is open. Let
``o`` be the number of outer codes of the path in the window (codes 0 to 3
and 12 to 15, counted over both converters for L1) and ``n`` the number of
samples counted (``2^HIST_LOG2``, twice that for L1). Then:

* if ``o * 2^16 > AGC_HIGH * n``, the gain decreases by ``AGC_STEP``, not
  below 0,
* else if ``o * 2^16 < AGC_LOW * n``, the gain increases by ``AGC_STEP``,
  not above 255,
* else the gain is unchanged.

In manual mode the word is ``AGC_MANUAL`` and the loop value holds.
``AGC_GAIN`` follows the word within 16 core cycles. A new gain word reaches the
``agc_*_gain`` port within 16 ADC clock periods. The reset value of the gain
words is 0 on the ports and 128 in the loop.

3.6 Front end
-------------

The front end forms three sub-bands from the ADC codes. The arithmetic in
this section is exact: a model that follows it reproduces every sub-band
sample bit for bit.

**Mixer.** Each sub-band has a 32-bit NCO with frequency word ``F_b``
(``FE_NCO_L1``, ``FE_NCO_G1``, ``FE_NCO_L5``). Its phase is 0 at the restart
count and advances by ``F_b`` (modulo 2^32) for each later sample, so the
phase of sample ``C`` is ``phi = (C - C0) * F_b mod 2^32``. The top six bits
``k = phi[31:26]`` select

* ``cos_k = round(127 cos(2 pi k / 64))`` and
* ``sin_k = round(127 sin(2 pi k / 64))``,

rounded to the nearest integer (no value is a tie). With input levels ``x_i``
and ``x_q``, the mixer output is

* complex input: ``m_i = x_i cos_k + x_q sin_k`` and
  ``m_q = x_q cos_k - x_i sin_k``,
* real input (L5/E5a): ``m_i = x cos_k`` and ``m_q = -x sin_k``,

which are 13-bit signed values.

**Half-band decimators.** Every decimation stage uses the same 11-tap
half-band filter with the coefficients

``h = (3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3)``

and scale 2^-9. A stage keeps the samples of its input stream, with samples
before the restart count equal to zero. It produces an output for each input
sample ``x[j]`` whose receiver count is a multiple of ``2^s``, where ``s`` is
the stage number counted from 1:

``y = sat14((sum over k = 0..10 of h[k] x[j - k] + 256) >> 9)``

where ``>>`` is an arithmetic shift (floor) and ``sat14`` limits to -8,192 to
+8,191. I and Q are filtered alike. The stages are as in the following
table.

.. list-table::
   :header-rows: 1

   * - Sub-band
     - Mixer input
     - Stages
     - Output rate
     - Sample ``n`` at receiver count
     - Group delay (ADC periods)
   * - L1/E1
     - ``adc_l1_i``, ``adc_l1_q``
     - 2
     - 20.46 Msps
     - ``4n``
     - 15
   * - G1
     - ``adc_l1_i``, ``adc_l1_q``
     - 3
     - 10.23 Msps
     - ``8n``
     - 35
   * - L5/E5a
     - ``adc_l5``
     - 1
     - 40.92 Msps
     - ``2n``
     - 5

A sub-band sample ``n`` is formed from the input sample at receiver count
``n * D_b`` (``D_b`` is 4, 8 or 2) and the samples before it. The first
sub-band sample after a restart is the first ``n`` with ``n * D_b >= C0``.
The frequency words are read at each restart. Writes while the timebase is
open take effect at the next restart.

3.7 Interference mitigation
---------------------------

Each sub-band passes through the pulse blanker, two adaptive notches and the
requantizer, in that order, with the settings of its own ``MIT_*``
registers.

**Pulse blanker.** The magnitude estimate of a 14-bit sample is
``a = max(|i|, |q|) + (min(|i|, |q|) >> 1)``. A sample exceeds when
``a > BLANK_THRESHOLD``. With ``h`` the hold count left after the previous
sample (0 after a restart), a sample is blanked when it exceeds or ``h > 0``,
and the count is then set to ``BLANK_HOLD`` if the sample exceeds, else
reduced by one, not below zero. A blanked sample becomes zero. With
``BLANK_ENABLE`` clear nothing is blanked and the hold count stays at zero.

**Adaptive notches.** Not built yet. Each notch passes its input unchanged,
and ``MIT_NOTCH_FREQ`` reads zero.

**Requantizer.** Each 14-bit component ``v`` becomes the 4-bit signed value

``s = sat7((v * S + 4096) >> 13)``

where ``S`` is the 12-bit scale and ``sat7`` limits to -7 to +7. The value -8
is never produced. Sub-band samples are 4-bit two's complement values of
I and Q, with zero as a level.

In fixed mode ``S`` is ``MIT_SCALE.SCALE``. In adaptive mode ``S`` starts at
``MIT_SCALE.SCALE`` at the restart and is updated at the end of each window
of 1,024 sub-band samples (windows are aligned so that the sample index of
their first sample is a multiple of 1,024). Let ``c`` be the number of
components (I and Q of all 1,024 samples) with ``|s| >= 5``. Then

* if ``c > SCALE_HIGH``, ``S`` becomes ``max(1, S - ((S >> 4) | 1))``,
* else if ``c < SCALE_LOW``, ``S`` becomes ``min(4095, S + ((S >> 4) | 1))``,

and the new scale applies from the first sample of the next window. A window
that began before the first sample of the timebase counts only the samples it
saw.

**Statistics.** At the end of each window the unit latches, per sub-band:

* ``POWER_IN``: the sum of ``i^2 + q^2`` of the 14-bit blanker inputs over
  the window, shifted right by 10,
* ``POWER_OUT``: the sum of ``i^2 + q^2`` of the 4-bit outputs,
* ``BLANK_COUNT``: the number of blanked samples,
* ``SCALE``: the scale used in the window,

and increments ``WINDOW_SEQUENCE``. Settings written while the timebase is
open take effect at a window boundary. Which window is not specified, so a
test changes them only while the timebase is closed.

3.8 Sample rings
----------------

Each sub-band has a ring of 8,192 samples, held as 1,024 words of eight
samples. Sample ``n`` is in word ``(n >> 3) mod 1024``, lane ``n mod 8``. A
block is the 1,024 samples from ``1024 k`` to ``1024 k + 1023``, and its
index is ``k``. Lane ``l`` of a word occupies bits ``[8l + 7 : 8l]``, with I in
the low nibble and Q in the high nibble.

A block is complete when all of its samples have been written since the
last restart. The first block of a timebase is the first whose first sample
came at or after the restart, so a partial block at the restart is never
complete. With ``B`` the newest complete block of a sub-band, the blocks
from ``B - 6`` to ``B`` that completed in the current timebase are intact. Block ``B + 1`` is arriving into the slot that held block
``B - 7``. A channel whose next block is older than ``B - 6`` has lost
samples and is stopped with the reason OVERRUN (section 4.11).

4 Channels
==========

4.1 Life cycle
--------------

Each of the ``NUM_CHANNELS`` channels is idle or active. An idle channel is
configured through the channel window (section 8.6) and becomes active when
a START command is accepted for it. An active channel is tied to one
sub-band and correlates every sample of it from its start sample on, in
order, whatever engine serves it. It returns to idle when it stops, for one
of the reasons in the following table, after its channel-stop record has been
queued.

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Cause
   * - COMMAND
     - 1
     - A STOP command reached its epoch
   * - OVERRUN
     - 2
     - Samples the channel still needed were overwritten in the ring
   * - TIMEBASE
     - 3
     - Timebase restart (section 3.3)
   * - CONFIG
     - 5
     - The configuration was found invalid at the start (section 4.2)

A core reset drops every channel without records.

4.2 Configuration
-----------------

The configuration words of a channel are written while it is idle. A write
to the window of an active channel returns SLVERR and changes nothing. The
words are listed in the following table (word index within the channel
window). Reserved bits read as zero and must be written as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Bits
     - Field
   * - 0
     - ``CH_CTRL``
     - [1:0] ``BAND`` (0 L1/E1, 1 G1, 2 L5/E5a), [2] ``PILOT_SOURCE``
       (0 LFSR, 1 memory), [3] ``DATA_SOURCE``, [4] ``DATA_ENABLE``,
       [6:5] ``MODULATION`` (0 BPSK, 1 BOC(1,1), 2 CBOC(6,1,1/11)),
       [8:7] ``LOOP_MODE`` (0 open, 1 tracking, 2 Tong, 3 bypass),
       [9] ``DUMP_ENABLE``, [23:16] ``BANDWIDTH`` (table entry)
     -
   * - 1
     - ``CH_CODE``
     - [13:0] ``LENGTH`` (primary length ``L``, 1 to 16,383 chips),
       [23:16] ``PERIODS`` (``M``, primary periods per epoch, 1 to 255)
     -
   * - 2
     - ``CH_SECONDARY``
     - [7:0] ``PILOT_LENGTH`` (``Ls``, 1 to 128, 1 means none),
       [15:8] ``DATA_LENGTH``, [27:16] ``PILOT_WORD`` (code-memory word of
       the pilot secondary code)
     -
   * - 3
     - ``CH_SECONDARY_DATA``
     - [11:0] ``DATA_WORD``
     -
   * - 4, 6
     - ``CH_PILOT_LFSR1``, ``CH_PILOT_LFSR2``
     - [13:0] ``FEEDBACK`` mask, [29:16] ``OUTPUT`` mask
     -
   * - 5, 7
     - ``CH_PILOT_INIT1``, ``CH_PILOT_INIT2``
     - [13:0] initial state
     -
   * - 8, 10
     - ``CH_DATA_LFSR1``, ``CH_DATA_LFSR2``
     - as words 4 and 6, for the data component
     -
   * - 9, 11
     - ``CH_DATA_INIT1``, ``CH_DATA_INIT2``
     - as words 5 and 7
     -
   * - 12, 13
     - ``CH_PILOT_BASE``, ``CH_DATA_BASE``
     - [18:0] code-memory bit address of chip 0 of a memory code
     -
   * - 14
     - ``CH_TAPS_EARLY``
     - [15:0] very-early offset, [31:16] early offset
     -
   * - 15
     - ``CH_TAPS_LATE``
     - [15:0] late offset, [31:16] very-late offset
     -
   * - 16
     - ``CH_START_FRACTION``
     - [31:0] code phase fraction at the start sample
     -
   * - 17
     - ``CH_START_CHIP``
     - [13:0] chip index ``j``, [22:16] secondary index ``k``,
       [31:24] period ``m`` within the epoch
     -
   * - 18
     - ``CH_START_CARRIER``
     - [31:0] carrier phase at the start sample
     -
   * - 19
     - ``CH_START_CYCLES``
     - [31:0] signed whole carrier cycles at the start sample
     -
   * - 20
     - ``CH_START_CODE_RATE``
     - [31:0] code rate, unsigned, chips per sample times 2^32
     -
   * - 21
     - ``CH_START_CARRIER_RATE``
     - [31:0] carrier rate, signed, cycles per sample times 2^32
     -
   * - 22
     - ``CH_AIDING``
     - [31:0] code-to-carrier rate ratio, unsigned, times 2^32
     -
   * - 23
     - ``CH_TONG``
     - [7:0] initial count, [15:8] detection count, [31:16] signed step
       in 1/256 chip
     -
   * - 24
     - ``CH_TONG_THRESHOLD``
     - [31:0] prompt power threshold
     -
   * - 25
     - ``CH_BUMP``
     - [7:0] bump-jump count limit
     -

Tap offsets are signed 16-bit values in units of 1/256 chip, from -2,048 to
+2,048 (8 chips either way). A START or TAP_OFFSETS command with an offset
outside that range is refused with BAD_FIELD. The channel
status words in the following table are read-only and can be read at any
time. A read of an active channel returns values from some moment between
the request and the response.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Field
   * - 32
     - ``CH_STATE``
     - [0] active, [3:1] last stop reason, [15:8] overrun stops (saturating),
       [23:16] C/N0 estimate in dB-Hz, [24] phase lock, [25] C/N0 lock
   * - 33
     - ``CH_EPOCH``
     - Epoch number of the newest dump
   * - 34
     - ``CH_CODE_RATE``
     - Code rate in use
   * - 35
     - ``CH_CARRIER_RATE``
     - Carrier rate in use

A START is refused with the status BAD_FIELD when ``LENGTH`` or
``PERIODS`` is zero, ``BAND`` is 3, ``MODULATION`` is 3, a secondary
length is zero or above 128, the start chip, period or secondary index is
not below its length, or the start code rate is above the sub-band's
largest code rate. The largest code rate is 0.5 chip per sample
(2^31) on L1/E1 and L5/E5a and 0.25 chip per sample (2^30) on G1. An epoch
(``M * L`` chips) must be at least the sub-band's minimum epoch length (512
chips on L1/E1 and L5/E5a, 256 chips on G1), or the START is refused with
BAD_FIELD. Together these make every epoch at least 1,024 samples long.

4.3 Codes
---------

Each channel has a pilot and a data component. Each has a primary code of
``L`` chips (the same ``L`` for both) and an optional secondary code.

**LFSR codes.** A component with ``SOURCE = 0`` uses two 14-bit registers
``r1`` and ``r2``. Chip 0 is formed from the initial states. Chip ``j`` of
the primary code is

``c(j) = parity(r1 & OUTPUT1) xor parity(r2 & OUTPUT2)``

and each register steps to ``{r[12:0], parity(r & FEEDBACK)}`` for the next
chip. After chip ``L - 1`` both registers return to their initial states.
A register of ``n < 14`` stages is made by masks that use only bits
``[n-1:0]``. The GPS C/A code, for example, has ``FEEDBACK1 = 0x204``,
``OUTPUT1 = 0x200``, ``FEEDBACK2 = 0x3A6``, and ``OUTPUT2`` with the two
bits of the satellite's phase selector.

**Memory codes.** A component with ``SOURCE = 1`` takes chip ``j`` from bit
``(BASE + j) mod 2^19`` of the code memory. Bit ``b`` of the code memory is
bit ``b mod 128`` of word ``b >> 7``.

**Secondary codes.** Secondary chip ``k`` (0 to ``Ls - 1``) of a component is
bit ``k`` of code-memory word ``WORD``. The secondary index moves by one at
each wrap of the primary code. A length of 1 means chip 0 of the word is
used throughout, so the word must have bit 0 clear for no secondary code.

The code value of a component at chip ``j`` and secondary index ``k`` is
``(-1)^(c(j) xor s(k))``.

4.4 Code phase and epochs
-------------------------

The code phase of a channel at sample ``n`` is the tuple of epoch number
``e``, period ``m`` (0 to ``M - 1``), chip index ``j`` (0 to ``L - 1``),
secondary index ``k`` and 32-bit fraction ``f``. The position within the
epoch is ``u = m L + j + f / 2^32`` chips. From each sample to the next, the
position advances by the code rate ``R / 2^32`` chips. When the fraction
carries, ``j`` increments. When ``j`` reaches ``L``, it returns to 0, ``k``
increments modulo ``Ls`` (for each component with its own length) and ``m``
increments. When ``m`` reaches ``M``, it returns to 0 and ``e``
increments: that sample is the first sample of the next epoch.

Every sample belongs to the epoch of its own code phase. The dump of an epoch
sums exactly the samples of that epoch. An epoch ends on any sample, so it
can end on any lane of an eight-sample word. Because the code rate is at most
0.5 chip per sample and an epoch is at least 512 chips (256 on G1, at 0.25),
an epoch spans at least 1,024 samples.

4.5 Tap replicas and modulation
-------------------------------

The six taps are very early (VE), early (E), prompt (P), late (L) and very
late (VL) on the pilot, and data prompt (DP) on the data component. Tap
``t`` looks at the code phase shifted by its offset ``d_t`` (1/256 chip
units; ``d_P = d_DP = 0``): the tap position is ``u + d_t / 256`` chips. The
chip it reads is taken from the periodic extension of the current code
sequence, so a tap position before the epoch start or past the epoch end
reads the chips of the neighbouring periods as if no slew or epoch boundary
intervened, with the secondary index moved by the number of primary wraps
crossed, modulo ``Ls``.

With ``g`` the tap's 32-bit fractional chip phase, the subcarriers are

* ``sc1 = +1`` if ``g < 2^31``, else ``-1``,
* ``sc6 = +1`` if ``floor(12 g / 2^32)`` is even, else ``-1``,

and the replica value of the tap is the code value times

* 1 for BPSK,
* ``sc1`` for BOC(1,1),
* ``3 sc1 - sc6`` on pilot taps and ``3 sc1 + sc6`` on the data tap for
  CBOC(6,1,1/11).

With ``DATA_ENABLE`` clear the data-prompt replica is zero.

4.6 Carrier and correlation
---------------------------

The carrier phase is a 64-bit value ``Phi`` of signed whole cycles (upper 32
bits) and a 32-bit fraction ``theta``. From each sample to the next it
advances by the signed carrier rate (sign-extended to 64 bits). The top six
bits ``k = theta[31:26]`` select

* ``cos_k = round(31 cos(2 pi k / 64))`` and
* ``sin_k = round(31 sin(2 pi k / 64))``.

With the sub-band sample ``s = s_i + j s_q``, the wiped sample is

* ``w_i = s_i cos_k + s_q sin_k``,
* ``w_q = s_q cos_k - s_i sin_k``,

and each tap accumulates ``w_i r_t`` into its I accumulator and ``w_q r_t``
into its Q accumulator, where ``r_t`` is the replica value of the tap. The
twelve accumulators are 32-bit two's complement and wrap. They cannot wrap
while an epoch is at most 2^20 samples long, which firmware must respect.

4.7 Start
---------

A START command names the channel, its start sample ``n0`` (payload) and the
number ``e0`` of its first epoch (epoch field). The channel's code phase at
``n0`` is ``e = e0`` with ``m``, ``j``, ``k`` and ``f`` from ``CH_START_CHIP`` and
``CH_START_FRACTION`` (the data secondary index is that ``k`` modulo the data
secondary length), its carrier phase comes from ``CH_START_CYCLES`` and
``CH_START_CARRIER``, and its rates from ``CH_START_CODE_RATE`` and
``CH_START_CARRIER_RATE``. The rates apply from ``n0`` to ``n0 + 1`` on. The
first correlated sample is ``n0``, on any lane of any word. The first epoch can
be short, and its dump carries the FIRST flag. If its remaining length
``M L - (m L + j)`` chips is below the sub-band's minimum epoch length, it is
lengthened by one epoch length as after a slew (section 4.9), so that no
epoch shorter than the minimum is ever dumped.

A START is applied when it reaches the head of the channel's queue, and its
status is written then. The sample ``n0`` can lie in the future (the channel
waits) or in the past within the ring's intact window. If sample ``n0`` is
older than the intact window when the channel is first dispatched, the
channel stops with OVERRUN.

4.8 Epoch boundary updates
--------------------------

Commands that name epoch ``e`` are applied together at the first sample of
epoch ``e``, whose position is found with the old state. At that sample:

* a rate applies to the advance from it to the next sample, so the phases at
  the first sample itself are unchanged,
* tap offsets apply to the first sample,
* a code slew moves the code phase before the first sample is correlated
  (section 4.9),
* a loop mode or bandwidth entry applies to the loop update that uses the
  dump of epoch ``e``.

When several commands of one type name the same epoch, the one pushed last
wins, and each of them reports APPLIED. A START is itself an epoch boundary:
commands that name ``e0`` and were pushed after the START apply at ``n0``.

4.9 Code slew
-------------

A slew of ``S`` (signed, in 1/256 chip) is applied at the first sample of its
epoch, where ``m = 0``, ``j = 0`` and ``f`` is below the code rate. Let
``S = 256 s + s_f`` with ``0 <= s_f < 256``, and ``s = q L + r`` with
``0 <= r < L``. At the first sample of the epoch:

* the chip index becomes ``r`` and the period ``m`` becomes
  ``(s mod M L) div L``,
* each secondary index moves by ``q`` modulo its own length,
* the fraction becomes ``f + s_f 2^24``, and if that carries, the fraction is
  reduced modulo 2^32 and the code advances one chip in the usual way
  (section 4.4).

Let ``R = M L - (s mod M L)``. If ``R`` is at least the sub-band's minimum
epoch length, the epoch ends when ``m`` reaches ``M`` as usual. Otherwise the
epoch is lengthened by one epoch length: ``m`` counts on to ``2M - 1`` and
the epoch ends when ``m`` reaches ``2M``. The epoch number does not change.
The dump of a slewed epoch carries the SLEW flag.

A slew that names the start epoch applies at ``n0`` with ``s`` added to the
start position ``m L + j`` instead of to zero.

Epoch boundaries therefore stay on the grid of the code sequence after slews
in either direction. For example, a slew of -1 chip with ``M = 20`` gives
``q = -1``, ``r = L - 1``, ``s mod M L = 20 L - 1``, ``m = 19`` and
``R = 1``. The epoch is lengthened and ends ``20 L + 1`` chips after the
slew, on the data-bit grid, and later epochs stay there. Here ``mod`` and
``div`` round toward minus infinity, so ``s mod M L`` is never negative.

4.10 Stop
---------

A STOP names epoch ``e``. The channel correlates up to the last sample of
epoch ``e - 1``. The dump of ``e - 1`` carries the FINAL flag and is followed
by the channel-stop record (reason COMMAND). If ``e`` is the start epoch, the
channel stops at its start sample without dumps.

When a channel stops for any reason, each command still queued for it is
retired with the status STOPPED, in queue order, after its channel-stop
record. The channel is then idle, and a new START restarts the epoch-order
check.

4.11 Overrun
------------

A channel is stopped with the reason OVERRUN when its next block is older
than the ring's intact window when it is dispatched, or when the block it was
correlating was overwritten while it was read. The epoch in progress is not
dumped. The channel-stop record names the epoch in progress, the per-channel
overrun count in ``CH_STATE`` and the global ``OVERRUN_COUNT`` increment. No
other channel is affected. The dumps a channel wrote before its overrun are
complete and correct.

4.12 Ordering
-------------

The dumps of one channel leave in epoch order, and the sample counts of a
channel's dumps add up to the samples elapsed from its start sample to the end
of its last dumped epoch. Records of different channels can interleave in any
order. A command's APPLIED status record enters the dump ring after the dump
of the epoch before the one it names and before the dump of the epoch it names.

5 Commands
==========

5.1 Format
----------

A command is four 32-bit words written to ``CMD_WORD0`` to ``CMD_WORD3``. The
write to ``CMD_WORD3`` pushes the command. If the queue is full, that write
returns SLVERR, the command is not queued, no status record is written and
``CMD_REFUSED`` increments. Otherwise the write returns OKAY. The fields are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - Opcode
   * - 0
     - [7:4]
     - Argument
   * - 0
     - [14:8]
     - Channel
   * - 0
     - [31:24]
     - Tag, returned in the status record
   * - 1
     - [31:0]
     - Epoch number ``e``
   * - 2
     - [31:0]
     - Payload, low word
   * - 3
     - [31:0]
     - Payload, high word

The opcodes are listed in the following table. A field outside its range
gives the status BAD_FIELD.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Argument
     - Payload
   * - 1
     - START
     - 0
     - Start sample ``n0`` (64 bits)
   * - 2
     - STOP
     - 0
     - 0
   * - 3
     - CODE_RATE
     - 0
     - Low word: code rate (at most the sub-band's largest)
   * - 4
     - CARRIER_RATE
     - 0
     - Low word: signed carrier rate
   * - 5
     - SLEW
     - 0
     - Low word: signed slew ``S`` in 1/256 chip
   * - 6
     - TAP_OFFSETS
     - 0
     - Low word as ``CH_TAPS_EARLY``, high word as ``CH_TAPS_LATE``
   * - 7
     - LOOP_MODE
     - Mode, 0 to 3
     - 0
   * - 8
     - BANDWIDTH
     - 0
     - Low word [7:0]: bandwidth table entry, 0 to 15

5.2 Checks on entry
-------------------

A pushed command is checked at once, in the order of the following table. A
command that fails is not queued and its status record is written at once.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Condition
   * - BAD_CHANNEL
     - 1
     - Channel at or above ``NUM_CHANNELS``
   * - BAD_FIELD
     - 2
     - Unknown opcode, a non-zero argument where none is defined, or a field
       out of range
   * - NOT_IDLE
     - 6
     - START for a channel that is active or has a START queued
   * - OUT_OF_ORDER
     - 3
     - Epoch below the epoch of the channel's previous accepted command since
       its last START, or any command other than START for a channel that is
       idle with no START queued

5.3 Outcome
-----------

Every accepted command ends in exactly one status record, as in the
following table.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - When
   * - APPLIED
     - 0
     - Applied at the first sample of its epoch. A START is applied when it
       is accepted, because an idle channel has nothing else queued.
   * - LATE
     - 4
     - Its epoch had already begun when it was due to be staged
   * - STOPPED
     - 5
     - The channel stopped with the command queued
   * - CONFIG
     - 2
     - A START refused by the configuration checks of section 4.2, with the
       code of BAD_FIELD. The status record is followed by a channel-stop
       record with the reason CONFIG, epoch ``e0`` and next sample ``n0``.

Let ``c`` be the epoch of the newest sample the channel had correlated when
the push completed (its write response), or ``e0 - 1`` before its first
sample. A command that names an epoch of at
least ``c + 2`` is never late. A command that names ``c`` or ``c + 1`` is
either applied or late, and which one is not specified. A command that names
an epoch below ``c`` is late. Because the order check rejects decreasing
epochs, a late command can be followed by an applied one for a later epoch.
A LATE status record is written when the command is found late, and its
order against the channel's dumps is free.

5.4 Queue
---------

The queue holds 256 commands for all channels. ``CMD_LEVEL`` reads the
number of queued commands. A command leaves the queue when its status record
is written. Entry checks and the queue-full test use the state after every
earlier push, so two pushes are handled in the order of their write
responses.

6 Loop engine
=============

The loop engine is not built yet. This section states its behaviour at the
ports. Its fixed-point arithmetic will be specified when it is designed, and
until then a test of tracking mode compares only with the double-precision
reference.

In tracking mode, the dump of epoch ``e`` produces a carrier rate and a code
rate that apply at epoch ``e + 2``, as if a CARRIER_RATE and a CODE_RATE
command had named ``e + 2``. A command that names the same epoch overrides
the loop's value for that field. The loop's values apply only when the mode in
force at that epoch, after its commands, is tracking or Tong search. Bypass
leaves the rates to commands.

The discriminators are the Costas and four-quadrant arctangent PLL, the
cross-dot FLL and the normalized early-minus-late DLL. The arctangent is
within 2^-12 cycle of the double-precision atan2. The carrier loop is a
third-order PLL aided by a second-order FLL, and the code loop a DLL aided by
the carrier rate times ``CH_AIDING``. The bandwidth table (section 8.7) holds
16 entries of coefficients, and the entry in use follows the C/N0 estimate,
from ``CH_CTRL.BANDWIDTH`` as the starting entry.

The bump-jump monitor counts epochs in which the very-early or very-late
magnitude exceeds the prompt magnitude, and on reaching ``CH_BUMP`` it issues a
slew of the very-early (or very-late) offset, rounded to whole 1/256 chips,
at epoch ``e + 2``.

In Tong mode, a dump whose prompt power exceeds ``CH_TONG_THRESHOLD`` raises
the counter, and one that does not lowers it. At the detection count the mode
switches to tracking. At zero the cell is dismissed: a slew of the Tong step
is issued for epoch ``e + 2``, the counter returns to the initial count, and
dumps are ignored by the counter until the first epoch that ran wholly after
that slew.

7 Rings and records
===================

7.1 Ring pointers
-----------------

The block writes four rings in system memory, as listed in the following
table. Every record of a ring has the ring's record size, so a record never
wraps and is never split.

.. list-table::
   :header-rows: 1

   * - Ring
     - Index
     - Write ID
     - Record size
     - Contents
   * - Dump
     - 0
     - 0
     - 64 bytes
     - Dumps, command statuses, channel stops
   * - Measurement
     - 1
     - 1
     - 64 bytes
     - TIC latches and completions, event tags, PPS and timebase records
   * - Acquisition
     - 2
     - 2
     - 64 bytes
     - Acquisition bin and summary records
   * - Snapshot
     - 3
     - 3
     - 256 bytes
     - Snapshot sample data

Each ring has a 40-bit base address aligned to its size, a size of
``2^RING_SIZE_LOG2`` bytes (from the record size up to 2^24), a write
pointer that the block advances and a read pointer that firmware writes.
Pointers are byte offsets into the ring, from 0 to size minus one. The ring
is empty when the two are equal and full when the write pointer plus one
record equals the read pointer modulo the size, so one record slot is never
used.

A record is written with one INCR burst of 16-byte beats (four beats, or
sixteen for a snapshot record). The write pointer advances past a record only when every write up to
and including it has had an OKAY response, so firmware never reads a record
before it is in memory. When the ring is full, its writer waits, and no record
is dropped. A ring whose writer waits holds back its sources (for the dump
ring, the engines stall, and channels can then overrun).

A SLVERR or DECERR response disables the ring (``RING_CTRL.ENABLE`` reads 0),
sets ``RING_STATUS.ERROR`` and raises ``INT_STATUS.RING_ERROR``. From then on
the ring's records are discarded and counted in ``RING_DISCARDED`` until
firmware sets ``ENABLE`` again. The write pointer stays after the last record
whose writes all had OKAY responses. A record in flight at the error is
discarded as well.

``RING_DISCARDED`` counts every accepted record that did not land because of
the error: the failed record, those in flight or queued, and those taken while
the ring was disabled. Only a core reset clears it. The ring leaves the error
state when firmware sets ``ENABLE`` again. It then waits until every write
still owed a response has returned and carries on at its write pointer.
While firmware keeps a ring disabled, its writer waits as it does for a full
ring. ``RING_STATUS.FULL`` is set when no record slot is free, counting records
already accepted but not yet written. Setting ``ENABLE`` on a disabled ring
leaves the pointers unchanged.
Firmware writes the read pointer at any time, as a record-aligned value, to
free the records it has consumed.

7.2 Interrupt coalescing
------------------------

Each ring raises its bit of ``INT_STATUS`` when ``RING_IRQ_COUNT`` records
have been completed since the bit was last cleared, or when at least one
record has been completed and ``RING_IRQ_TIMEOUT`` core cycles have passed
since the first of them. A count of zero raises the bit for every record.

7.3 Record header
-----------------

Every 64-byte record starts with the header in the following table. Beats
are 16 bytes, little-endian, and beat 0 holds bits [127:0].

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [3:0]
     - Kind (section 7.4 onwards)
   * - [5:4]
     - Sub-band where it applies, else 0
   * - [12:6]
     - Channel where it applies, else 0
   * - [15:13]
     - Reserved, 0
   * - [23:16]
     - Flags or status, per kind

7.4 Dump record (kind 1)
------------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:16]
     - Flags: [0] FIRST, [1] SLEW, [2] RATE (a rate changed at the start of
       the epoch), [3] reserved (the rings keep no blanking mark, so
       blanking is seen in ``MIT_WINDOW`` only),
       [4] LOOP (the loop set a rate of this epoch), [5] PHASE_LOCK,
       [6] FINAL, [7] reserved
   * - [31:24]
     - Reserved, 0
   * - [63:32]
     - Epoch number
   * - [87:64]
     - Sample count of the epoch
   * - [127:88]
     - Bits [39:0] of the index of the last sample of the epoch
   * - [159:128], [191:160]
     - VE I, VE Q
   * - [223:192], [255:224]
     - E I, E Q
   * - [287:256], [319:288]
     - P I, P Q
   * - [351:320], [383:352]
     - L I, L Q
   * - [415:384], [447:416]
     - VL I, VL Q
   * - [479:448], [511:480]
     - DP I, DP Q

A channel with ``DUMP_ENABLE`` clear writes no dump records. Its loops still
run.

7.5 Command status and channel-stop records (kinds 2 and 3)
-----------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Command status (kind 2)
     - Channel stop (kind 3)
   * - [23:16]
     - Status code
     - Stop reason
   * - [27:24]
     - Opcode
     - 0
   * - [31:28]
     - Reserved
     - Reserved
   * - [39:32]
     - Tag
     - 0
   * - [95:64]
     - Epoch named by the command
     - Epoch in progress (OVERRUN, TIMEBASE) or named by the STOP
   * - [159:96]
     - Low and high payload words
     - Index of the channel's next uncorrelated sample

Other bits are zero.

7.6 Measurement records (kinds 4 to 7 and 11)
---------------------------------------------

A TIC latch (kind 4) is written for every channel that latches. Its fields
are given in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:16]
     - TIC number, modulo 256
   * - [95:32]
     - TIC receiver count ``T`` (a multiple of 8)
   * - [127:96]
     - Epoch number
   * - [136:128]
     - Period ``m``
   * - [151:138]
     - Chip index ``j``
   * - [158:152]
     - Pilot secondary index ``k``
   * - [191:160]
     - Code fraction ``f``
   * - [223:192]
     - Carrier fraction ``theta``
   * - [255:224]
     - Carrier whole cycles
   * - [287:256]
     - Code rate
   * - [319:288]
     - Carrier rate

A TIC completion (kind 5) has the TIC number in [23:16], ``T`` in [95:32] and in
[103:96] a flag that is 1 when some pending channel stopped before it latched.
A channel that stops before latching writes a TIC latch record with bit 0 of
[31:24] set and the phase fields zero ('not latched').

An event tag (kind 6) has the event number modulo 256 in [23:16] and the
receiver count of the edge in [95:32]. A PPS record (kind 7) has the PPS number
modulo 256 in [23:16], the receiver count of the edge in [95:32] and the
quantization error in [127:96]. A timebase record (kind 11) has the restart
count ``C0`` in [95:32] and the number of restarts modulo 256 in [23:16].

7.7 Acquisition records (kinds 8 and 9)
---------------------------------------

A bin record (kind 8), written for each Doppler bin when
``ACQ_CTRL.BIN_RECORDS`` is set, and the summary record (kind 9) at the end of
a job have the fields in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:16]
     - Status: 0 done, 1 aborted by TIMEBASE, 2 aborted by firmware,
       3 saturation occurred
   * - [31:24]
     - Job number modulo 256
   * - [39:32]
     - Doppler index of the peak (summary) or of the bin
   * - [63:48]
     - Code phase of the peak, in decimated samples
   * - [95:64]
     - Peak value
   * - [127:96]
     - Second peak value
   * - [159:128]
     - Noise floor
   * - [167:160]
     - Common exponent of the three values
   * - [231:168]
     - Receiver count of the first snapshot sample

7.8 Snapshot data (ring 3)
--------------------------

Snapshot data is written in 256-byte records of 16 beats. Each beat holds
sixteen 8-bit samples, sample ``p`` in bits ``[8p + 7 : 8p]``, in capture
order. A raw sample of the L1/E1/G1 pair is ``{adc_l1_q, adc_l1_i}``, a
raw L5/E5a sample is ``{4'b0, adc_l5}`` and a ring sample is ``{q, i}``. A snapshot job whose length is not a multiple of 256 samples is
padded with zero samples.

8 Registers
===========

8.1 Access rules
----------------

Registers are 32 bits wide at word-aligned byte addresses. The subordinate
serves one transaction at a time. When a read and a write are presented in
the same cycle, the write is served first. A read issued after a write's
response returns the written value. Byte strobes are honoured on RW fields of
configuration registers. On W1C, W1S and command registers a write with any
strobe clear is ignored and returns OKAY, except ``CMD_WORD3``, which then
returns SLVERR. An access to an address not in the map returns SLVERR and
reads 0. Bits not named in a register read 0, and a register whose reset
value is not stated resets to 0. A ``CMD_WORD3`` write refused for a clear
strobe is not counted in ``CMD_REFUSED``. The access types are RW (read and write), RO (read only, writes
ignored with OKAY), W1C (write one to clear), W1S (write one to start, reads
0) and WO (write only, reads 0).

8.2 Global and sample path
--------------------------

The global and sample-path registers are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4B470100
     - Block identifier and version
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - [7:0] ``NUM_CHANNELS`` (128 reads 0x80), [10:8] ``NUM_ENGINES``,
       [15:12] ``NUM_LANES``, [19:16] log2 ``FFT_MAX_POINTS``
   * - 0x0008
     - ``SCRATCH``
     - RW
     - 0
     - Free for firmware
   * - 0x0100
     - ``SAMPLE_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x0104
     - ``SAMPLE_TIMEOUT``
     - RW
     - 1000
     - [23:0] ``STOP_TIMEOUT`` in core cycles
   * - 0x0108
     - ``SAMPLE_STATUS``
     - RO
     - 0
     - [0] ``OPEN``, [1] ``CLOCK_LOST``, [31:16] restarts
   * - 0x010C, 0x0110
     - ``RESTART_COUNT_LO``, ``_HI``
     - RO
     - 0
     - Restart count ``C0``
   * - 0x0114, 0x0118
     - ``LATEST_COUNT_LO``, ``_HI``
     - RO
     - 0
     - Count of the newest sample. A read of ``_LO`` latches ``_HI``.
   * - 0x0120
     - ``HIST_CTRL``
     - RW
     - 16
     - [4:0] ``HIST_LOG2``
   * - 0x0124
     - ``HIST_SEQUENCE``
     - RO
     - 0
     - [15:0] completed windows
   * - 0x0128
     - ``AGC_CTRL``
     - RW
     - 0x80800100
     - [0] L1 loop, [1] L5 loop, [11:8] ``AGC_STEP``,
       [23:16] L1 ``AGC_MANUAL``, [31:24] L5 ``AGC_MANUAL``
   * - 0x012C
     - ``AGC_THRESHOLD``
     - RW
     - 0x40002000
     - [15:0] ``AGC_LOW``, [31:16] ``AGC_HIGH``
   * - 0x0130
     - ``AGC_GAIN``
     - RO
     - 0x8080
     - [7:0] L1 gain, [15:8] L5 gain
   * - 0x0140 + 4 c
     - ``HIST_L1_I[c]``
     - RO
     - 0
     - [24:0] count of code ``c`` (0 to 15)
   * - 0x0180 + 4 c
     - ``HIST_L1_Q[c]``
     - RO
     - 0
     - as above
   * - 0x01C0 + 4 c
     - ``HIST_L5[c]``
     - RO
     - 0
     - as above

8.3 Front end and mitigation
----------------------------

The front-end frequency words are at 0x0200 (``FE_NCO_L1``), 0x0204
(``FE_NCO_G1``) and 0x0208 (``FE_NCO_L5``), RW, reset 0. Each sub-band ``b``
(0 L1/E1, 1 G1, 2 L5/E5a) has the mitigation registers in the following
table at ``0x0240 + 0x40 b``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``MIT_BLANK``
     - RW
     - 0x00107FFF
     - [14:0] ``BLANK_THRESHOLD``, [15] ``BLANK_ENABLE``, [25:16] ``BLANK_HOLD``
   * - 0x04
     - ``MIT_NOTCH``
     - RW
     - 0x00000040
     - [1:0] notch enables, [7:4] adaptation shift
   * - 0x08
     - ``MIT_SCALE``
     - RW
     - 0x00000200
     - [11:0] ``SCALE``, [12] ``ADAPTIVE``
   * - 0x0C
     - ``MIT_SCALE_LIMITS``
     - RW
     - 0x01000040
     - [10:0] ``SCALE_LOW``, [26:16] ``SCALE_HIGH``
   * - 0x10
     - ``MIT_POWER_IN``
     - RO
     - 0
     - Window statistic
   * - 0x14
     - ``MIT_POWER_OUT``
     - RO
     - 0
     - Window statistic
   * - 0x18
     - ``MIT_WINDOW``
     - RO
     - 0
     - [10:0] ``BLANK_COUNT``, [27:16] scale used
   * - 0x1C
     - ``MIT_SEQUENCE``
     - RO
     - 0
     - [15:0] ``WINDOW_SEQUENCE``
   * - 0x20
     - ``MIT_NOTCH_FREQ``
     - RO
     - 0
     - [15:0] notch 0, [31:16] notch 1

8.4 Scheduler and engines
-------------------------

The scheduler and engine registers are listed in the following table. Engine
``e`` has its counters at ``0x0320 + 0x10 e``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0300, 0x0304, 0x0308
     - ``RING_NEWEST[b]``
     - RO
     - 0
     - Low 32 bits of the newest complete block of sub-band ``b``
   * - 0x0310
     - ``OVERRUN_COUNT``
     - RO
     - 0
     - Channels stopped with OVERRUN
   * - 0x0314
     - ``ACTIVE_CHANNELS``
     - RO
     - 0
     - [7:0] active channels
   * - 0x0320 + 0x10 e
     - ``ENG_BUSY_LO``
     - RO
     - 0
     - Cycles the engine processed words. A read latches the other three.
   * - 0x0324 + 0x10 e
     - ``ENG_BUSY_HI``
     - RO
     - 0
     - [15:0] upper bits of the 48-bit count
   * - 0x0328 + 0x10 e
     - ``ENG_TOTAL_LO``
     - RO
     - 0
     - Cycles counted since the last clear
   * - 0x032C + 0x10 e
     - ``ENG_TOTAL_HI``
     - RO
     - 0
     - [15:0] upper bits
   * - 0x0360
     - ``ENG_CLEAR``
     - W1S
     - 0
     - [0] clears every engine counter

An engine counts a busy cycle for each cycle in which it holds a channel,
including its switch and split cycles and stalls. Occupancy is busy over
total.

8.5 Commands
------------

The command registers are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0400 to 0x040C
     - ``CMD_WORD0`` to ``CMD_WORD3``
     - WO
     - 0
     - Command words. The write to ``CMD_WORD3`` pushes.
   * - 0x0410
     - ``CMD_LEVEL``
     - RO
     - 0
     - [8:0] queued commands
   * - 0x0414
     - ``CMD_REFUSED``
     - RO
     - 0
     - Pushes refused because the queue was full

8.6 Channel window
------------------

``CH_SELECT`` (0x0500, RW, [6:0]) selects a channel and ``CH_WORD`` (0x0504,
RW, [5:0]) a word of section 4.2. ``CH_DATA`` (0x0508) reads or writes that
word, after which ``CH_WORD`` increments (modulo 64). A write to a status
word or a reserved word is ignored with OKAY. A write to an active channel
returns SLVERR. A channel counts as active from the acceptance of its START.

8.7 Loop bandwidth table
------------------------

``BW_SELECT`` (0x0600, RW) selects entry [3:0] and word [6:4], and
``BW_DATA`` (0x0604, RW) reads or writes it, after which the word
increments, wrapping within the entry. Each of the 16 entries has eight words of loop coefficients and
C/N0 switching thresholds, whose format is given with the loop engine.

8.8 Acquisition
---------------

The acquisition registers are listed in the following table. A write to
any of them other than ``ACQ_CTRL`` while a job runs is ignored with OKAY.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Fields
   * - 0x0700
     - ``ACQ_CTRL``
     - RW, W1S
     - [0] ``START`` (W1S), [1] ``ABORT`` (W1S), [2] ``BIN_RECORDS``,
       [6:4] job: 0 capture, 1 search, 2 spectrum build, 3 snapshot to
       memory, 4 snapshot from memory, [9:8] source: 0 to 2 sub-band ring,
       3 raw ADC, [10] raw path (0 L1/E1/G1 pair, 1 L5/E5a)
   * - 0x0704
     - ``ACQ_STATUS``
     - RO
     - [0] busy, [15:8] job number
   * - 0x0708
     - ``ACQ_SIZE``
     - RW
     - [3:0] log2 ``N`` (10 to log2 ``FFT_MAX_POINTS``), [11:8] noncoherent
       blocks ``K`` (1 to 15), [21:16] Doppler bins (1 to 64)
   * - 0x070C
     - ``ACQ_MIXER``
     - RW
     - Capture mixer frequency word, cycles per sample times 2^32
   * - 0x0710
     - ``ACQ_DECIM``
     - RW
     - Decimator step, input samples per output sample times 2^16
   * - 0x0714
     - ``ACQ_LENGTH``
     - RW
     - [16:0] samples to capture or transfer
   * - 0x0718
     - ``ACQ_CACHE``
     - RW
     - [3:0] spectrum slot used or built
   * - 0x071C
     - ``ACQ_WINDOW``
     - RW
     - [13:0] second-peak exclusion window in samples
   * - 0x0720, 0x0724
     - ``ACQ_ADDR_LO``, ``_HI``
     - RW
     - Memory address of a snapshot load
   * - 0x0740
     - ``DOPPLER_INDEX``
     - RW
     - [5:0] Doppler list entry
   * - 0x0744
     - ``DOPPLER_DATA``
     - RW
     - Frequency word of the entry. The index increments after each read or
       write.
   * - 0x0760 to 0x077C
     - ``ACQ_CODE[0..7]``
     - RW
     - Replica of a spectrum build, as channel words 0, 1, 4, 5, 6, 7, 12
       and 2

8.9 Time
--------

The time registers are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Fields
   * - 0x0800
     - ``TIC_CTRL``
     - RW, W1S
     - [0] periodic, [1] ``TIC_NOW`` (W1S)
   * - 0x0804
     - ``TIC_PERIOD``
     - RW
     - Receiver counts between periodic TICs (rounded up to a multiple of 8)
   * - 0x0808, 0x080C
     - ``TIC_NEXT_LO``, ``_HI``
     - RW
     - Count of the next TIC. A write of ``_HI`` arms a one-shot TIC.
   * - 0x0810
     - ``TIC_STATUS``
     - RO
     - [1:0] pending TICs, [15:8] TIC number, [16] a TIC was refused
   * - 0x0820
     - ``EVENT_CTRL``
     - RW
     - [0] enable
   * - 0x0830
     - ``PPS_CTRL``
     - RW
     - [0] enable
   * - 0x0834, 0x0838
     - ``PPS_PERIOD``, ``PPS_FRACTION``
     - RW
     - Period in whole receiver counts and in 2^-32 counts
   * - 0x083C
     - ``PPS_STEP``
     - WO
     - Signed one-shot phase step in receiver counts
   * - 0x0840
     - ``PPS_WIDTH``
     - RW
     - Pulse width in receiver counts
   * - 0x0844, 0x0848
     - ``PPS_START_LO``, ``_HI``
     - RW
     - Count of the first edge. A write of ``_HI`` arms it.

8.10 DMA
--------

Ring ``r`` has the registers in the following table at ``0x0900 + 0x40 r``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``RING_BASE_LO``
     - RW
     - 0
     - Base address bits [31:0]
   * - 0x04
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] base address bits [39:32]
   * - 0x08
     - ``RING_SIZE``
     - RW
     - 12
     - [4:0] ``RING_SIZE_LOG2``
   * - 0x0C
     - ``RING_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x10
     - ``RING_WRITE``
     - RO
     - 0
     - Write pointer
   * - 0x14
     - ``RING_READ``
     - RW
     - 0
     - Read pointer
   * - 0x18
     - ``RING_STATUS``
     - RO, W1C
     - 0
     - [0] ``ERROR`` (W1C), [1] full, [3:2] response of the error
   * - 0x1C
     - ``RING_DISCARDED``
     - RO
     - 0
     - Records discarded while disabled by an error
   * - 0x20
     - ``RING_IRQ_COUNT``
     - RW
     - 1
     - [15:0] records per interrupt
   * - 0x24
     - ``RING_IRQ_TIMEOUT``
     - RW
     - 0
     - [23:0] cycles, 0 for none

Base and size are written while the ring is disabled. The
transfer registers for code-memory and snapshot loads are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Fields
   * - 0x0A00, 0x0A04
     - ``LOAD_ADDR_LO``, ``_HI``
     - RW
     - Source address in memory, 16-byte aligned
   * - 0x0A08
     - ``LOAD_WORDS``
     - RW
     - [13:0] number of 128-bit words
   * - 0x0A0C
     - ``LOAD_TARGET``
     - RW
     - [12:0] first word in the target memory
   * - 0x0A10
     - ``LOAD_CTRL``
     - W1S
     - [0] start, [1] target (0 code memory, 1 snapshot RAM)
   * - 0x0A14
     - ``LOAD_STATUS``
     - RO, W1C
     - [0] busy, [1] ``ERROR`` (W1C)

A load whose read returns SLVERR or DECERR stops, sets ``ERROR`` and raises
``INT_STATUS.LOAD_ERROR``. Words already written stay written. A start while
busy is ignored.

9 Interrupts
============

``INT_STATUS`` (0x0B00, W1C) holds the sources in the following table.
``INT_MASK`` (0x0B04, RW, reset 0) enables them. Each output is high while
any enabled source of its group is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Output
   * - 0 to 3
     - ``RING0`` to ``RING3``, coalesced ring progress
     - ``irq_ring``
   * - 4
     - ``ACQ_DONE``
     - ``irq_acq``
   * - 5
     - ``TIC_DONE``
     - ``irq_time``
   * - 6
     - ``EVENT``
     - ``irq_time``
   * - 7
     - ``PPS``
     - ``irq_time``
   * - 8
     - ``HISTOGRAM``
     - ``irq_time``
   * - 9
     - ``RING_ERROR``
     - ``irq_error``
   * - 10
     - ``OVERRUN``
     - ``irq_error``
   * - 11
     - ``CLOCK_LOST``
     - ``irq_error``
   * - 12
     - ``TIMEBASE``
     - ``irq_error``
   * - 13
     - ``CMD_REFUSED``
     - ``irq_error``
   * - 14
     - ``LOAD_ERROR``
     - ``irq_error``

A source that fires in the same cycle as a W1C of its bit stays set.

10 Acquisition
==============

The acquisition engine is not built yet. It captures into the snapshot RAM
(``4 FFT_MAX_POINTS`` samples), either from a sub-band ring or from the raw
ADC codes. A capture starts with the first block that completes after the
start, and ``ACQ_LENGTH`` samples are taken.

A search job passes the capture through the mixer at ``ACQ_MIXER`` and the
decimator at ``ACQ_DECIM``, then for each Doppler bin of the list (entries 0
to bins minus 1) and each of the ``K`` blocks of ``N`` decimated samples,
it mixes by the Doppler word, transforms, multiplies by the conjugate of the
cached spectrum in slot ``ACQ_CACHE``, transforms back and adds the squared
magnitudes. It writes a bin record per bin if enabled and a summary record,
sets ``ACQ_DONE`` and clears busy. The peak is the largest cell, the second
peak is the largest cell more than ``ACQ_WINDOW`` cells from it (circularly),
and the noise floor is the mean of the other cells. A 41-bin, 16,384-point
search of four blocks sustains at least 1.8 samples per cycle. The
fixed-point arithmetic of the transform and block floating point will be
specified with the unit.

A TIMEBASE restart aborts a job with status 1 and ``ABORT`` with status 2.
Both write the summary record.

11 Measurement and time
=======================

11.1 TIC
--------

A TIC is a receiver count ``T``, rounded up to a multiple of 8 when it is
set, so that every sub-band has a sample exactly at it (index ``T / D_b``).
A TIC earlier than the newest captured sample plus 64 is moved to the first
multiple of 8 at or after that. Periodic TICs follow each other by
``TIC_PERIOD`` rounded up to a multiple of 8. ``TIC_NOW`` sets a TIC at the
newest captured sample plus 64, rounded up. At most two TICs are pending. A
third is refused, setting ``TIC_STATUS`` bit 16 (a periodic TIC is then
skipped).

When a TIC is set, every active channel whose start sample is at or before
``T / D_b`` of its sub-band is pending. Each pending channel writes a TIC
latch record with its code phase, carrier phase and rates as they stand at
sample ``T / D_b`` before that sample is correlated. A pending channel that
stops first writes a 'not latched' record. The TIC completion record
follows the last of them, and ``TIC_DONE`` is raised.

11.2 Events
-----------

A rising edge of ``event_in`` is tagged with the receiver count of the first
ADC clock edge at which it is sampled high, or the one after (the input is
asynchronous). An input that changes at least 2 ns away from the ADC clock
edge and stays for two ADC periods is tagged exactly. Each tag becomes an
event record, and ``EVENT`` is raised. Tags cross through a FIFO of eight
entries. An event that finds the FIFO full is counted and dropped.

11.3 PPS
--------

The PPS generator runs on the receiver count. Once armed by ``PPS_START``, the
ideal edge times are ``t_k = t_0 + k P + (sum of steps)``, where ``P`` is
``PPS_PERIOD + PPS_FRACTION / 2^32`` counts and ``t_0`` is ``PPS_START``.
``pps_out`` rises at the first count at or after ``t_k`` and stays high for
``PPS_WIDTH`` counts. ``pps_qerr`` holds the fraction by which that count is
later than ``t_k``, in 2^-32 counts, and ``pps_qerr_valid`` is high from at
least one PPS period minus 16 counts before the edge until the edge. A
``PPS_STEP`` write moves every later edge. Each edge writes a PPS record and
raises ``PPS``.

12 Where requests meet
======================

The outcome of requests that meet on one resource is given in the following
table.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A command for epoch ``c`` or ``c + 1`` (section 5.3)
     - APPLIED or LATE; which is not specified. A test follows the status.
   * - Push to a full queue
     - SLVERR, no record, ``CMD_REFUSED`` increments
   * - Two pushes for one channel
     - Checked and queued in the order of their write responses
   * - A channel stops with commands queued
     - Each retired with STOPPED after the channel-stop record, in queue order
   * - Full ring
     - Writer waits, nothing is dropped, sources are held back
   * - AXI error on a ring write
     - Ring disabled, later records discarded and counted (section 7.1)
   * - Core reset during an AXI4 burst
     - Burst abandoned, no response awaited (section 2.3)
   * - ADC reset or ``SAMPLE_CTRL.ENABLE`` cleared while channels run
     - Channels stopped with TIMEBASE after the restart, acquisition aborted
   * - Channel-window write to an active channel
     - SLVERR, nothing written
   * - Code-memory load into words an active channel uses
     - Chips read by that channel during the load are those before or after
       the load, word by word. The order is free.
   * - A read and a write of the same register in one cycle
     - The write is served first
   * - A source event and the W1C of its bit in one cycle
     - The bit stays set
   * - A TIC with two TICs pending
     - Refused, ``TIC_STATUS`` bit 16 set
   * - A channel starts after a TIC sample
     - Not pending for that TIC
   * - A pending channel stops before latching
     - 'Not latched' record, and the TIC still completes
