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
       While ``SAMPLE_CTRL.ENABLE`` is set, the core side sees a timebase
       restart (section 3.3).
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
``SAMPLE_CTRL.ENABLE`` is set. A restart takes place only while ``ENABLE`` is
set. After a reset released while ``ENABLE`` is clear, it follows when
``ENABLE`` is set. A write of ``ENABLE`` = 1 while it is set causes no
restart. In the restart, the core side holds its request low until the ADC
side has acknowledged it, clears the sample FIFO, then raises the request. The
ADC side answers with the count of the first sample it forwards. This sample
(count ``C0``, the restart count) is the first sample of the new timebase, and
every later sample has the next count. A reset of any length, even shorter
than one ADC period, causes a restart.

At a restart the core side:

* stops every channel with the stop reason TIMEBASE (section 4.1),
* invalidates every ring block (section 3.8),
* aborts a running acquisition job with the status TIMEBASE,
* clears the front-end filter and mitigation state,
* writes a timebase record to the measurement ring (section 7.6),
* sets ``INT_STATUS.TIMEBASE``.

A channel whose START has been pushed but not yet applied is stopped as
well. Its START comes back APPLIED before the channel-stop record or STOPPED
after it, which is not specified, and the channel-stop record names ``e0``
and ``n0``. This holds for a START whose ``CMD_WORD3`` write is answered
before the new timebase opens. A START whose write is issued after it opens
belongs to the new timebase, and one in between can end either way.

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
over a window of ``2^HIST_LOG2`` samples (``HIST_LOG2`` from 10 to 24, values
outside are clamped). Windows start at receiver counts that are multiples of
the window length, and a window that began before the restart count is not
reported. Within 8 core cycles of the last sample of a window, the 48 bin
counts are copied to the ``HIST`` registers, ``HIST_SEQUENCE`` increments and
``INT_STATUS.HISTOGRAM`` is raised. A change of ``HIST_LOG2`` while the
timebase is open drops the window in progress. After a change of
``HIST_LOG2``, the first window reported is the first that begins after the
change. A read of the histogram registers during an update can return bins of
two windows; firmware compares ``HIST_SEQUENCE`` before and after.

Times in this section count from a sample's arrival in the core, at most 12
core cycles after its ADC clock edge.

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

**Adaptive notches.** The two notches of a sub-band work side by side on
the blanker output and share one error signal, the notch output ``y``. Notch
``j`` (0 or 1) holds a complex tone amplitude ``A_j`` (two 27-bit signed
components in units of 2^-12), a phase ``P_j`` (24 bits, in units of 2^-24
cycle) and a frequency ``F_j`` (24-bit two's complement, in units of 2^-24
cycle per sample). It subtracts its tone estimate from the sample, and each
sample moves ``A_j`` toward the tone in ``y`` and ``F_j`` by one step toward
the strongest narrowband component near it. With ``F_j`` held, one notch
alone is the complex first-order notch

``H(z) = (1 - e^(j t) z^-1) / (1 - (15/16) e^(j t) z^-1)``, with
``t = 2 pi F_j / 2^24``,

and two notches place a zero on the unit circle at each frequency.

The notch table has 1,024 entries,

* ``ncos_p = round(2047 cos(2 pi p / 1024))`` and
* ``nsin_p = round(2047 sin(2 pi p / 1024))``, for ``p`` from 0 to 1023,

rounded to the nearest integer (no value is a tie). Each notch has the
settings ``NOTCH_ENABLE[j]`` and ``SHIFT`` of ``MIT_NOTCH``, and ``SHIFT``
is shared by both. Every sample ``x`` (14-bit I and Q) is processed in the
following steps, where ``>>`` is an arithmetic shift (floor), ``sgn(0)`` is
0 and ``sat27`` limits to -2^26 to 2^26 - 1.

1. Each notch takes ``p = P_j[23:14]``, ``u = ncos_p`` and ``w = nsin_p``.
2. ``B = A_j >> 8`` per component, so ``B`` has 19 bits.
3. ``v_i = B_i u - B_q w`` and ``v_q = B_i w + B_q u``, and the tone
   estimate is ``r_j = (v + 2^14) >> 15`` per component.
4. The output is ``y = sat14(x - r_0 - r_1)`` per component, or zero when
   the sample is blanked.
5. Each enabled notch, blanked sample or not, sets
   ``P_j = (P_j + F_j) mod 2^24``.
6. Each enabled notch, unless the sample is blanked, forms
   ``e_i = y_i u + y_q w`` and ``e_q = y_q u - y_i w``, sets
   ``A_j = sat27(A_j + ((e + 4) >> 3))`` per component, forms
   ``d = y_i r_jq - y_q r_ji`` and sets
   ``F_j = (F_j - sgn(d) 2^SHIFT) mod 2^24``.

A disabled notch holds its start state: ``A_j = 0``, ``P_j = 0``, and
``F_j = +2^22`` for notch 0 and ``-2^22`` for notch 1 (a quarter of the
sample rate above and below the band centre). Its tone estimate ``r_j`` is
then zero, so with both notches disabled ``y = x`` and the chain is the
same as without notches. The start frequencies differ because two notches
that see the same error and start alike would move together.

At a restart every notch returns to its start state. A notch that is
enabled at a window boundary starts from its start state with the first
sample of the window, and one that is disabled there drops its state. A
change of ``SHIFT`` keeps the state. A core reset disables both notches.

The notches delay no sample. Output sample ``n`` is formed from input
samples up to ``n``, so the sample index and the group delays of section
3.6 are unchanged. An enabled notch has the group delay of ``H(z)``, which
is 1/62 sample at the frequency opposite its centre and grows near the
centre. It is not compensated.

The notch requirements are given in the following table. They hold for
``SHIFT`` from 4 to 15, with each jammer a complex tone of magnitude 1,024
in independent Gaussian noise of standard deviation 32 per component,
rounded to integers
(27 dB above the noise). A jammer is locked from the sample after which the
frequency of some enabled notch stays within the readback bound of the
jammer's frequency, taken as a distance on the circle of frequencies. The
depth is ``20 log10(1024 / |m|)``, where ``m`` is the mean of
``y e^(-j psi)`` over the last 8,192 samples of a run that lasts at least
the lock bound and 8,192 samples more, and ``psi`` is the jammer's phase.
``D`` is the distance in cycles per sample from the start frequency of the
enabled notch to the jammer at the first sample of the run.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Condition
     - Target
     - Tests
   * - Lock time, CW jammer
     - One notch enabled
     - ``D 2^(24 - SHIFT) + 1,024`` samples or less
     - ``mitig_notch_cw_*``
   * - Lock time, swept jammer
     - One notch enabled, sweep rate up to ``2^(SHIFT - 26)`` cycle per
       sample per sample
     - ``(4/3) D 2^(24 - SHIFT) + 1,024`` samples or less
     - ``mitig_notch_sweep_*``
   * - Lock time, two CW jammers
     - Both notches enabled, jammers at least 0.1 cycle per sample apart,
       the second of magnitude 724
     - ``2^(23 - SHIFT) + 1,024`` samples or less for both
     - ``mitig_notch_pair_*``
   * - Frequency readback
     - Every window that ends after the lock
     - within ``2^(SHIFT - 4) + 16`` LSB of ``MIT_NOTCH_FREQ`` (units of
       2^-16 cycle per sample)
     - all of the above
   * - Suppression depth, CW
     - Each jammer, one or two
     - 40 dB or more
     - ``mitig_notch_cw_*``, ``mitig_notch_pair_*``
   * - Suppression depth, swept
     - One jammer
     - 30 dB or more
     - ``mitig_notch_sweep_*``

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
* ``NOTCH_FREQ``: ``F_j[23:8]`` of each notch after the window's last
  sample, or zero for a notch that was disabled in the window,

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
from ``B - 6`` to ``B`` that completed in the current timebase are intact.
Block ``B + 1`` is arriving into the slot that held block ``B - 7``. A
channel whose next block is not intact, because it is older than ``B - 6``
or came before the first block of the timebase, has lost samples and is
stopped with the reason OVERRUN (section 4.11).

A channel reads only complete blocks. It starts on its next block only after
that block is complete, and until then it waits, so it never correlates a
sample of a block that is still being written. A ring capture of the
acquisition engine follows the same rule (section 10.1).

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
words are not reset, and a START reads every one of them, so firmware must
write the whole window of a channel after a core reset before its first
START. The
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
     - [31:0] prompt magnitude threshold (section 6.8)
     -
   * - 25
     - ``CH_BUMP``
     - [7:0] bump-jump count limit
     -

Tap offsets are signed 16-bit values in units of 1/256 chip, from -2,048 to
+2,048 (8 chips either way). A TAP_OFFSETS payload with an offset outside that
range fails its entry check with BAD_FIELD (section 5.2). A START whose
``CH_TAPS_EARLY`` or ``CH_TAPS_LATE`` holds such an offset is refused by the
configuration checks. The channel status words in the following table are
read-only and can be read at any time. A read of an active channel returns
values from some moment between the request and the response.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Field
   * - 32
     - ``CH_STATE``
     - [0] active, [3:1] last stop reason, [15:8] overrun stops (saturating),
       [23:16] C/N0 estimate in dB-Hz, [24] phase lock, [25] C/N0 lock,
       [29:26] bandwidth entry in use (section 6)
   * - 33
     - ``CH_EPOCH``
     - Epoch number of the newest dump
   * - 34
     - ``CH_CODE_RATE``
     - Code rate in use
   * - 35
     - ``CH_CARRIER_RATE``
     - Carrier rate in use

A START is refused with the status BAD_FIELD when ``LENGTH`` or ``PERIODS`` is
zero, ``BAND`` is 3, ``MODULATION`` is 3, a secondary length is zero or above
128, the start chip, period or secondary index is not below its length, a tap
offset is outside -2,048 to +2,048, or the start code rate is above the
sub-band's largest code rate. The largest code rate is 0.5 chip per sample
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
increments: that sample is the first sample of the next epoch. Epoch
numbers are taken modulo 2^32, and two epochs are compared by the sign of
their 32-bit difference.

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
``M L - (m L + j)`` chips is below the sub-band's minimum epoch length, or
equals it while ``CH_START_FRACTION`` is not zero, it is lengthened by one
epoch length as after a slew (section 4.9), so that no epoch shorter than
the minimum is ever dumped.

STARTs are taken one at a time, in push order, each once the scheduler has
no stage answer waiting. A START is applied when its start chip has been
positioned, and its status record is emitted then. Each
waits for the code generator state of its start chip, which is stepped from
the initial state 16 chips a core cycle, so one START can take up to about
1,030 core cycles, and a START pushed behind others waits for theirs. While
status records wait for the dump ring, a START can wait to be taken. The
channel counts as active from the push (section 8.6) through this wait. The sample ``n0`` can lie in the future (the channel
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
* each secondary index moves by the number of primary wraps crossed,
  ``floor((m L + j + s) / L) - m``, modulo its length,
* the fraction becomes ``f + s_f 2^24``, and if that carries, the fraction is
  reduced modulo 2^32 and the code advances one chip in the usual way
  (section 4.4).

Let ``R = M L - (s mod M L)``. The epoch is lengthened by one epoch length
when ``R`` is below the sub-band's minimum epoch length, or equals it while
``s_f`` is not zero. It then ends when ``m`` reaches ``2M``, with ``m``
counting on to ``2M - 1``. Otherwise it ends when ``m`` reaches ``M`` as
usual. The epoch number does not change. The fraction is included because
its carry can start the epoch up to one chip late, which at the largest
code rate would leave fewer than 1,024 samples.
The dump of a slewed epoch carries the SLEW flag.

A slew that names the start epoch applies at ``n0`` with ``s`` added to the
start position ``m L + j`` instead of to zero. In the rule above, a nonzero
``CH_START_FRACTION`` then counts as a nonzero ``s_f``.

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
by the channel-stop record (reason COMMAND). The STOP's APPLIED status record
precedes the channel-stop record. Other commands that name the STOP's epoch
come back APPLIED. If ``e`` is the start epoch, the channel stops at its start
sample without dumps.

When a channel stops for any reason, each command still queued for it is
retired with the status STOPPED, in queue order, after its channel-stop
record. A channel stopped with OVERRUN or TIMEBASE on the first sample of an
epoch, before any sample of it was correlated, can have that epoch's
commands applied already. Each of them comes back APPLIED before the
channel-stop record or STOPPED after it, which is not specified. The channel is idle once that record has been queued, so a command
pushed for it from then on meets the entry checks of an idle channel at
once, while those STOPPED records may still be waiting. The status record of
a command that fails an entry check is formed at its push and can precede
them. A START accepted in that time restarts the epoch-order check, and its
status record and every later record of the channel follow them. A
channel-stop record enters the dump ring after every status
record of that channel emitted before it, except the CONFIG stop, which
precedes its START's status.

4.11 Overrun
------------

A channel is stopped with the reason OVERRUN when its next block is older than
the ring's intact window when it is dispatched, or when the block it was
correlating was overwritten while it was read. An overrun is found when the
channel is next dispatched or when its engine ends the read of the block. A
channel held behind a held ring therefore stays active during the hold and is
stopped when it ends. The epoch in progress is not dumped. The channel-stop
record names the epoch in progress, the per-channel overrun count in
``CH_STATE`` and the global ``OVERRUN_COUNT`` increment. No other channel is
affected. The dumps a channel wrote before its overrun are complete and
correct.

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
write to ``CMD_WORD3`` pushes the command, and it is answered whatever the
state of the rings. If the queue is full, that write returns SLVERR, the
command is not queued, no status record is written and ``CMD_REFUSED``
increments. Otherwise the write returns OKAY. The queue is full when
``CMD_LEVEL`` is 256 when the push is checked, after both its address and
its data have been accepted. The fields are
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
command that fails is not queued. Its status record is written in push order,
and the command counts in ``CMD_LEVEL`` until that record leaves for the
dump ring (section 5.4).
The queue-full test of section 5.1 comes before these checks. A push to a
full queue returns SLVERR and writes no status record, even when the command
would fail one of these checks.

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
     - Epoch before (section 4.4) the epoch of the channel's previous
       accepted command since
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
     - Applied at the first sample of its epoch. A START is applied when its
       start chip has been positioned (section 4.7).
   * - LATE
     - 4
     - Its epoch had already begun when it was due to be staged
   * - STOPPED
     - 5
     - The channel stopped with the command queued
   * - CONFIG
     - 2
     - A START refused by the configuration checks of section 4.2, with the
       code of BAD_FIELD. The records are written in this order: the
       channel-stop record (reason CONFIG, epoch ``e0``, next sample
       ``n0``), the START's status record, and the STOPPED records of the
       commands queued behind the START, in queue order.

Let ``c`` be the epoch of the newest sample the channel had correlated when
the push completed (its write response), or ``e0 - 1`` before its first
sample. The samples of a complete block count as correlated from the time
the channel has correlated every earlier sample of its own, so once the
block after the last one a channel has read is complete, ``c`` can be the
epoch of that block's last sample. A command that names an epoch of at
least ``c + 2`` is never late. A command that names ``c`` or ``c + 1`` is
either applied or late, and which one is not specified. A command that names
an epoch below ``c`` is late. Because the order check rejects decreasing
epochs, a late command can be followed by an applied one for a later epoch.
A LATE status record is written when the command is found late, and its
order against the channel's dumps is free.

5.4 Queue
---------

The queue holds 256 commands for all channels. ``CMD_LEVEL`` counts every
pushed command that was not refused, whether it was queued or failed its
entry checks, from its push until its status record leaves for the dump
ring. Behind a held dump ring, pushes therefore return SLVERR once 256
status records wait in the queue. Records that have already left wait in
the ring's writer and no longer count, so a held ring can be owed a few
more than 256. A status record that leaves during a push's write may or may not
count in that push's full test. Entry checks and the queue-full test use the state after every
earlier push, so two pushes are handled in the order of their write
responses.

6 Loop engine
=============

The loop engine sits between the ordered dump queue and the dump ring. It
reads every record of the dump ring's stream in order, processes each dump,
and passes every record on in the order it arrived. For the dump of epoch
``e`` of a channel in tracking or Tong mode it computes an update for epoch
``e + 2`` (modulo 2^32), which applies as described in section 6.11. It also
keeps the channel's C/N0 estimate and lock detectors, which are read in
``CH_STATE`` and in the PHASE_LOCK flag of the dump. All arithmetic in this
section is exact integer arithmetic, and a verifier can reproduce every
update, flag and status field from the records, the configuration, the
commands and the bandwidth table.

The notation of the following table is used throughout the section.

.. list-table::
   :header-rows: 1

   * - Notation
     - Meaning
   * - ``floor(a / 2^k)``
     - Division rounded toward minus infinity (an arithmetic right shift)
   * - ``T(w, x)``
     - The product of coefficient word ``w`` and signed value ``x``
       (section 6.5)
   * - ``wrap_k(a)``
     - ``a`` reduced to a ``k``-bit two's complement value
   * - ``clamp(a, lo, hi)``
     - ``a`` limited to the range ``lo`` to ``hi``
   * - ``sat_k(a)``
     - ``clamp(a, -2^(k-1), 2^(k-1) - 1)``, the ``k``-bit two's complement
       range
   * - ``bitlen(a)``
     - Number of bits of the unsigned value ``a`` without leading zeros
       (``bitlen(0) = 0``)

6.1 Records and order
---------------------

Records leave the loop engine in the order they entered it. A dump record
leaves with bit 5 of its flags (PHASE_LOCK) set to the phase-lock state of
section 6.6 after the dump has been processed, and every other bit unchanged.
Command status and channel-stop records pass unchanged, so they keep their
order relative to the dumps. The LOOP flag of a dump is set by the engine
that correlated it, when a rate of that epoch came from the loop.

The mode of a dump is the loop mode in force at its epoch: ``LOOP_MODE`` of
``CH_CTRL`` from the START, changed by LOOP_MODE commands and by the loop's
own switch from Tong to tracking (section 6.8), each from the epoch at which
it applies. A dump in tracking mode runs the loop filters (section 6.5) and
the bump-jump monitor (section 6.9). A dump in Tong mode runs the Tong
counter (section 6.8). Every dump, in any mode, runs the discriminators, the
C/N0 estimator and the lock detectors. A dump whose mode differs from the
mode of the channel's previous dump since its START, or that is the first
dump since its START, enters its mode. Entering tracking clears the
frequency-rate accumulator ``a`` and the bump-jump counters. Entering Tong
mode loads the Tong counter with the initial count and clears the detected
mark.

The engine accepts one record every 32 core cycles. Records of one channel
are taken at the same rate, except after a dump that closes a C/N0 window
(section 6.6). The close sets the bandwidth entry that the next dump of the
channel uses, so that record waits until the close is done. It is taken 127
cycles after the closing dump at the earliest (``loop_same_channel`` in
``make test``).

6.2 Channel loop state
----------------------

Each channel has the loop state in the following table. It is set up by the
APPLIED status record of the channel's START and changed by the later
records of the channel, in stream order.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Value at the START record
   * - ``v``, carrier frequency accumulator
     - 48, signed
     - ``CH_START_CARRIER_RATE * 2^16``
   * - ``a``, carrier frequency-rate accumulator
     - 48, signed
     - 0
   * - ``c``, code rate accumulator
     - 48, signed
     - ``sat_48(CH_START_CODE_RATE * 2^16 - A(CH_START_CARRIER_RATE))``
   * - ``p``, previous four-quadrant prompt phase
     - 16, signed, with a valid mark
     - Not valid
   * - ``m``, phase-lock metric
     - 16, unsigned
     - 16,384 (1/4 cycle)
   * - Tong counter ``k``, detected mark
     - 8, unsigned, and 1
     - Initial count of ``CH_TONG``, clear
   * - Bump-jump counters ``be``, ``bl``
     - 8 each, unsigned
     - 0
   * - Hold-off epoch ``h``, with a valid mark
     - 32
     - Not valid
   * - Very-early and very-late offsets ``d_VE``, ``d_VL``
     - 16 each, signed
     - From ``CH_TAPS_EARLY`` and ``CH_TAPS_LATE``
   * - Bandwidth entry ``b``
     - 4
     - ``CH_CTRL.BANDWIDTH[3:0]``
   * - C/N0 window: count ``wc``, shift ``g``, sums ``S2``, ``S4``
     - 6, 5, 29 and 53, unsigned
     - 0
   * - C/N0 estimate, phase lock, C/N0 lock
     - 8, 1, 1
     - 0

The aiding product is ``A(r) = floor(CH_AIDING * r / 2^16)`` for a signed
32-bit rate ``r``, with ``CH_AIDING`` unsigned, which gives a 48-bit value.
The start carrier rate is signed and the start code rate unsigned. The
configuration words are those of the channel at its START.

APPLIED status records of other commands change the state in stream order,
as listed in the following table. Their order in the stream is that of
section 4.12, so a command that names epoch ``x`` changes the state after the
dump of ``x - 1`` and before the dump of ``x`` is processed. Other status
records and other opcodes leave the state unchanged.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Change
   * - CARRIER_RATE (payload ``R``, signed)
     - ``v = R * 2^16``, ``a = 0``
   * - CODE_RATE (payload ``R``, unsigned)
     - ``c = sat_48(R * 2^16 - A(floor(v / 2^16)))``
   * - TAP_OFFSETS
     - ``d_VE`` and ``d_VL`` from the low and high payload words, as
       ``CH_TAPS_EARLY[15:0]`` and ``CH_TAPS_LATE[31:16]``
   * - BANDWIDTH
     - ``b`` = payload [3:0]

An APPLIED CARRIER_RATE or CODE_RATE record that names epoch ``x`` also
keeps the loop rate of its type out of epoch ``x + 1`` (section 6.11). The
update for ``x + 1`` comes from the dump of ``x - 1``, which is processed
before the record, so its rate was worked out from the state as it stood
before the command.

A channel-stop record clears the phase lock and C/N0 lock of the channel and
leaves the rest of its state. A new START sets the state up again.

6.3 CORDIC
----------

One pipelined CORDIC serves every discriminator. In circular vectoring mode
it turns a complex accumulator pair ``(X, Y)`` (I and Q, signed 32-bit) into
a four-quadrant phase and a magnitude. In linear mode it divides.

**Vectoring.** A pair with ``X = Y = 0`` gives phase 0 and magnitude 0.
Otherwise the steps are:

1. If ``X < 0``, then ``x0 = -X``, ``y0 = -Y`` and ``z0 = 2^23``. Otherwise
   ``x0 = X``, ``y0 = Y`` and ``z0 = 0``.
2. With ``A = max(x0, |y0|)`` and ``s = 32 - bitlen(A)``, so that
   ``A * 2^s`` lies in [2^31, 2^32): ``x = x0 * 2^s``, ``y = y0 * 2^s`` and
   ``z = z0``.
3. For ``i = 0`` to 15: if ``y >= 0``, then ``x' = x + floor(y / 2^i)``,
   ``y' = y - floor(x / 2^i)``, ``z' = z + α_i``. Otherwise
   ``x' = x - floor(y / 2^i)``, ``y' = y + floor(x / 2^i)``,
   ``z' = z - α_i``. Both use the old ``x`` and ``y``. ``x`` and ``y`` never
   exceed 35 bits, and ``z`` is kept as ``wrap_24``.
4. The phase is ``wrap_16(floor((z + 2^7) / 2^8))`` in units of 2^-16 cycle.
   The magnitude is ``M = floor((x + 2^(s-1)) / 2^s)`` for ``s > 0``, and
   ``M = x`` for ``s = 0``.

The angles ``α_i = round(2^24 atan(2^-i) / 2 pi)`` in units of 2^-24 cycle are
given in the following table.

.. list-table::
   :header-rows: 1

   * - ``i``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``α_i``
     - 2,097,152
     - 1,238,021
     - 654,136
     - 332,050
     - 166,669
     - 83,416
     - 41,718
     - 20,860
   * - ``i``
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - ``α_i``
     - 10,430
     - 5,215
     - 2,608
     - 1,304
     - 652
     - 326
     - 163
     - 81

The phase is within 2^-12 cycle of ``atan2(Y, X) / 2 pi`` in double
precision for every input pair. The magnitude keeps the CORDIC gain of about
1.64676, which is not removed, because every use of a magnitude is a ratio
or a comparison with a firmware threshold.

**Linear mode.** A quotient ``q = y / x`` with ``|y| <= x`` is formed from a
signed ``y`` and an unsigned ``x``. If ``x = 0``, ``q = 0``. Otherwise, with
``n = bitlen(x) - 32``, ``x`` and ``y`` become ``floor(x / 2^n)`` and
``floor(y / 2^n)`` when ``n > 0``, and ``x * 2^-n`` and ``y * 2^-n`` when
``n <= 0``, so that ``x`` lies in [2^31, 2^32). Then ``z = 0``. For ``i = 0``
to 15: if ``y >= 0``, then ``y = y - floor(x / 2^i)`` and
``z = z + 2^(15-i)``; otherwise ``y = y + floor(x / 2^i)`` and
``z = z - 2^(15-i)``. The quotient is ``clamp(z, -32767, 32767)`` in units
of 2^-15.

6.4 Discriminators
------------------

Each dump is vectored five times: pilot prompt ``P``, very early ``VE``,
early ``E``, late ``L`` and very late ``VL``. The results are the prompt
phase ``φ4`` and the magnitudes ``M_P``, ``M_VE``, ``M_E``, ``M_L`` and
``M_VL``. The data prompt is not used by the loop. The discriminators are
given in the following table, in units of 2^-16 cycle for the carrier and
2^-15 for the code.

.. list-table::
   :header-rows: 1

   * - Discriminator
     - ``DATA_ENABLE = 1`` (dataless pilot)
     - ``DATA_ENABLE = 0`` (pilot taps carry the data bits)
   * - PLL, ``φ``
     - ``φ4`` (four-quadrant arctangent)
     - ``wrap_15(φ4)``, the Costas two-quadrant arctangent of -1/4 to 1/4
       cycle
   * - FLL, ``f``
     - ``wrap_16(φ4 - p)``
     - ``wrap_15(φ4 - p)``
   * - DLL, ``D``
     - Linear-mode quotient of ``M_E - M_L`` by ``M_E + M_L``
     - As for ``DATA_ENABLE = 1``

The FLL is the cross-dot discriminator of consecutive prompts, ``atan2(cross,
dot)`` of the prompts of epochs ``e - 1`` and ``e``, formed as the difference
of their phases. It is 0 when ``p`` is not valid. After every dump ``p = φ4``
and ``p`` is valid. The DLL uses the early and late taps at the offsets that
``CH_TAPS_EARLY`` and ``CH_TAPS_LATE`` program. With the usual negative
early and positive late offsets, ``D`` is positive when the code phase leads
the signal.

6.5 Loop filters
----------------

The coefficients come from entry ``b`` of the bandwidth table (section 8.7).
A coefficient word holds an unsigned mantissa ``μ`` in [15:0] and a shift
``σ`` in [20:16], and its product with a signed 16-bit value ``x`` is

``T(w, x) = floor((μ x + ρ) / 2^σ)``, with ``ρ = 2^(σ-1)`` for ``σ > 0`` and
``ρ = 0`` for ``σ = 0``.

A dump in tracking mode updates the carrier and code loops in the order
below. Each sum is formed exactly and limited once, where a step says so.

1. ``a = sat_48(a + T(K3, φ) + T(F2, f))``
2. ``v = sat_48(v + a + T(K2, φ) + T(F1, f))``, with the new ``a``
3. ``o = v + T(K1, φ)``
4. carrier rate ``Rc = clamp(floor((o + 2^15) / 2^16), -2^31, 2^31 - 1)``
5. ``c = sat_48(c - T(D2, D))``
6. ``u = c - T(D1, D) + A(Rc)``
7. code rate ``Rk = clamp(floor((u + 2^15) / 2^16), 0, Rmax)``, where
   ``Rmax`` is the sub-band's largest code rate (section 4.2)

The accumulators therefore never wrap. ``o`` needs 49 bits and ``u`` 50
bits, and neither is kept. A code loop pushed upward at the largest code
rate holds ``c`` at its limit. ``Rk`` then stays at ``Rmax`` while ``A(Rc)``
is not negative, and otherwise at most about ``-A(Rc) / 2^16`` below it,
where a wrap would have given 0.

The carrier loop is thus a third-order PLL (``K1``, ``K2``, ``K3``) aided by
a second-order FLL (``F1``, ``F2``), and the code loop a DLL of first order
(``D1``) or second order (``D2`` non-zero) aided by the carrier rate times
``CH_AIDING``. The sub-band of the dump is taken from its header.

6.6 C/N0 estimate and lock detectors
------------------------------------

The C/N0 estimate is the moment (M2M4) estimate over windows of 32 dumps of
the prompt magnitude. Each dump, in any mode, does the following.

1. If ``wc = 0``, the window shift is ``g = max(0, bitlen(M_P) - 8)``.
2. ``q = min(4095, floor((M_P + ρ) / 2^g))``, with ``ρ = 2^(g-1)`` for
   ``g > 0`` and 0 otherwise.
3. ``S2 = S2 + q^2``, ``S4 = S4 + q^4``, ``wc = wc + 1``.
4. At ``wc = 32`` the window closes. ``Dm = 2 S2^2 - 32 S4``. If ``Dm <= 0``,
   the estimate is 0. Otherwise ``r = floor(sqrt(Dm))`` and ``n = S2 - r``.
   If ``n = 0`` the estimate is 255, and otherwise it is

   ``clamp(floor((771 C + 2^15) / 2^16), 0, 255)``, with
   ``C = L(r) - L(n) + F_band - L(N)``,

   where ``N`` is the sample count of the closing dump and ``F_band`` is
   6,217 for L1/E1, 5,961 for G1 and 6,473 for L5/E5a (256 log2 of the
   sub-band rate). The C/N0 lock is then set when the estimate is at least
   the ``CN0_LOCK`` threshold of entry ``b``, and cleared otherwise. The
   bandwidth entry is switched as in section 6.7. Then ``wc``, ``S2`` and
   ``S4`` return to 0.

The shift brings the first dump of a window to 128 to 256, so a later dump
can be 16 times larger before ``q`` is limited. A noise-dominated window
needs that headroom, because a limited ``q`` lowers ``S4`` and raises the
estimate.

The logarithm ``L(x)`` of an integer ``x >= 1`` is ``256 t + LOG[f]``, where
``t = bitlen(x) - 1`` and ``f`` is the six bits below the leading one
(``floor(x * 2^6 / 2^t) - 64``). ``LOG[f] = round(256 log2(1 + f / 64))``,
which runs 0, 6, 11, 17 and so on to 253 at ``f = 63``. The estimate is in
dB-Hz, the constant 771 being ``2^16 10 log10(2) / 256`` rounded.

The phase-lock detector filters the magnitude of the PLL discriminator:
``m = m + floor((|φ| - m) / 16)``. The phase lock is set when
``m < 64 PHASE_LOCK``, with the ``PHASE_LOCK`` threshold of entry ``b``, and
cleared otherwise. It is updated by every dump, after the loop filters, and
is the PHASE_LOCK flag of that dump.

6.7 Bandwidth switching
-----------------------

Each entry of the bandwidth table carries a C/N0 band, from ``CN0_LOW`` to
``CN0_HIGH``, and the entries to switch to below and above it. When a window
closes with estimate ``C``, ``b`` becomes ``DOWN`` of entry ``b`` if
``C < CN0_LOW``, or ``UP`` of entry ``b`` if ``C > CN0_HIGH``, and stays
otherwise. At most one switch is made per window. Everything a dump computes
uses the entry held before the dump, so the new entry applies from the next
dump of the channel.
Firmware gets hysteresis by making the bands of neighbouring entries overlap.

6.8 Tong search
---------------

A dump in Tong mode with the detected mark clear, and with ``h`` not valid or
its epoch at or after ``h`` (by the sign of the 32-bit difference), is
counted. If ``M_P`` exceeds ``CH_TONG_THRESHOLD``, ``k`` increments
(saturating at 255); otherwise ``k`` decrements if it is above 0. Then:

* if ``k`` is at least the detection count, the cell is detected. The
  update switches the mode to tracking at ``e + 2`` and the detected mark is
  set, so later Tong dumps give empty updates,
* otherwise if ``k = 0``, the cell is dismissed. The update slews by the
  Tong step at ``e + 2``, ``k`` returns to the initial count, and ``h`` becomes
  ``e + 2``, so dumps of epochs before the slew are not counted.

The step lengthens epoch ``e + 2`` by one epoch length whenever it leaves
``R`` below the minimum epoch length (section 4.9). A forward step does so on
an epoch shorter than the minimum plus the step, and a backward step always
does. Epoch ``e + 2`` is the first dwell counted after the dismissal, and its
prompt magnitude is held against the same ``CH_TONG_THRESHOLD`` as a dwell of
one epoch, which raises its false-alarm rate. With the threshold at three
times the noise standard deviation of one component, a 512-chip epoch and a
forward step of one chip, it rises from about 1.1% to 10.5%. Firmware
therefore runs Tong search with a forward step on epochs of at least twice
the minimum, or sets the threshold for the longer dwell.

6.9 Bump-jump
-------------

A dump in tracking mode with ``CH_BUMP`` non-zero, and with ``h`` not valid or
its epoch at or after ``h``, runs the bump-jump monitor. ``be`` increments if
``M_VE > M_P`` and otherwise decrements if above 0. ``bl`` does the same with
``M_VL``. Both saturate at 255. If ``be`` then equals or exceeds ``CH_BUMP``,
the update also slews by ``d_VE``. Otherwise if ``bl`` does, it slews by
``d_VL``. After a slew ``be = bl = 0`` and ``h = e + 2``.

6.10 Open and bypass modes
--------------------------

A dump in open or bypass mode runs the discriminators, the C/N0 estimator and
the lock detectors and gives no update. Bypass is meant for external vector
tracking, in which firmware sets the rates by CARRIER_RATE and CODE_RATE
commands. These commands also set ``v`` and ``c`` (section 6.2), so a later
switch to tracking continues from the rates firmware set.

6.11 Updates
------------

The update of a dump in tracking or Tong mode names epoch ``e + 2`` and holds
the fields in the following table. A dump in tracking mode always gives both
rates.

.. list-table::
   :header-rows: 1

   * - Field
     - Tracking
     - Tong
   * - Carrier rate
     - ``Rc``
     - None
   * - Code rate
     - ``Rk``
     - None
   * - Slew
     - ``d_VE`` or ``d_VL`` on a bump (section 6.9)
     - The Tong step on a dismissal
   * - Loop mode
     - None
     - Tracking on a detection

Each field applies at the first sample of epoch ``e + 2`` as if a command of
its type had named that epoch (sections 4.8 and 4.9), unless a command of the
same type names ``e + 2``, in which case the command's value applies. The
fields apply only when the mode in force at ``e + 2`` after its commands is
tracking or Tong.

A loop carrier rate is also dropped when a CARRIER_RATE command was applied
at epoch ``e + 1``, and a loop code rate when a CODE_RATE command was. The
channel then keeps the command's rate through ``e + 2``, and the loop rates
of ``e + 3`` onward come from dumps processed after the command. The other
fields of the update are not affected.

The dump of an epoch that used a loop rate carries the LOOP flag, so the dump
of ``e + 2`` carries it when either of its rates came from the loop. The
result is the same however the engines and the loop are timed, because a
channel with a loop update outstanding is not correlated past the boundary
it applies to.

6.12 Reset, stop and restart
----------------------------

A core reset clears the loop state, the ``CH_STATE`` loop fields and the
records inside the loop engine. A channel's stop, for any reason, clears its
lock flags (section 6.2), and its START sets its state up again, so nothing
carries over from one run to the next. A timebase restart acts through the
channel-stop records it causes. Overrun needs no other handling: the epoch in
progress is not dumped, and the dumps before it were processed as usual.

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
``2^RING_SIZE_LOG2`` bytes (at least two records, because one slot is never
used, and at most 2^24), a write pointer that the block advances and a read
pointer that firmware writes. Pointers are byte offsets into the ring, from 0
to size minus one. The ring is empty when the two are equal and full when the
write pointer plus one record equals the read pointer modulo the size, so one
record slot is never used.

A record is written with one INCR burst of 16-byte beats (four beats, or
sixteen for a snapshot record). The write pointer advances past a record only when every write up to
and including it has had an OKAY response, so firmware never reads a record
before it is in memory. When the ring is full, its writer waits, and no record
is dropped. A ring whose writer waits holds back its sources (for the dump
ring, the engines stall, and channels can then overrun).

A SLVERR or DECERR response puts the ring into its error state. It clears
``RING_CTRL.ENABLE``, sets ``RING_STATUS.ERROR`` and raises
``INT_STATUS.RING_ERROR``. The error state lasts until firmware sets
``ENABLE`` again, whatever firmware does with ``RING_STATUS.ERROR`` meanwhile.
In the error state the ring takes every record offered to it at once and
discards it, so an error never holds back the ring's sources. The write
pointer stays after the last record whose writes all had OKAY responses.
Records in flight or queued at the error are discarded as well.

``RING_DISCARDED`` counts every accepted record that did not land because of
the error: the failed record, those in flight or queued, and those taken in
the error state. Only a core reset clears it. When firmware sets ``ENABLE``
again, the ring waits until every write still owed a response has returned,
and then carries on at its write pointer. Its writer waits meanwhile.

A ring that firmware disables by clearing ``ENABLE`` outside the error state
holds its writer, as a full ring does, and drops nothing. Records it took
before the write are still written. ``RING_STATUS.FULL`` is set when no record
slot is free, counting records already accepted but not yet written. In the
error state, and until the ring carries on after ``ENABLE`` is set again,
only the records behind the write pointer hold slots, because the others are
discarded. Setting ``ENABLE`` on a disabled ring leaves the pointers
unchanged. Writing
``ENABLE`` = 1 to a ring that is already enabled has no effect: the ring is
not restarted, and its pointers, queued records and ``RING_DISCARDED`` are
unchanged.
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
     - Sub-band where it applies (section 7.5 for a command status record),
       else 0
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
     - Flags: [0] FIRST, [1] SLEW, [2] RATE, [3] reserved (the rings keep
       no blanking mark, so blanking is seen in ``MIT_WINDOW`` only),
       [4] LOOP (the loop set a rate of this epoch), [5] PHASE_LOCK,
       [6] FINAL, [7] reserved. RATE is set when a CODE_RATE or
       CARRIER_RATE command or a loop update gave a rate at the first sample
       of the epoch, whether or not the value changed. The start rates of a
       START do not set it.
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

In an OVERRUN or TIMEBASE record, the epoch in progress is the one after the
channel's newest dump, or ``e0`` before its first dump. The next sample is
the first sample of the block in which the channel stopped (``n0`` in its
first block), or the first sample of the epoch in progress if that epoch
began inside that block. Samples already correlated into the epoch in
progress are discarded.

Other bits are zero. The sub-band of a command status record is the
``BAND`` field in the channel's window when the record is formed, at the push
for a command that fails its entry checks, or 0 before any write since the
core reset. A ``BAND`` of 3 gives 0. A BAD_CHANNEL record has channel 0 and
sub-band 0.

7.6 Measurement records (kinds 4 to 7 and 11)
---------------------------------------------

The measurement ring carries the records of section 11 and the timebase
record. Their order is given in section 11.4. Bits not named in the tables
below are zero.

A TIC latch (kind 4) is written for every channel that is pending on a TIC
(section 11.2). It has the sub-band and channel in the header and the fields
in the following table. The phase fields are those with which the channel
correlates its TIC sample, as section 11.3 defines them.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:16]
     - TIC number, modulo 256
   * - [24]
     - NOT_LATCHED: the channel stopped before its TIC sample, and bits
       [319:96] are zero
   * - [95:32]
     - TIC receiver count ``T``
   * - [127:96]
     - Epoch number ``e``
   * - [136:128]
     - Period ``m`` (up to ``2M - 1`` in a lengthened epoch)
   * - [151:138]
     - Chip index ``j``
   * - [158:152]
     - Pilot secondary index ``k``
   * - [191:160]
     - Code fraction ``f``
   * - [223:192]
     - Carrier fraction ``theta``
   * - [255:224]
     - Carrier whole cycles, signed
   * - [287:256]
     - Code rate
   * - [319:288]
     - Carrier rate, signed

The TIC completion (kind 5), the event tag (kind 6), the PPS record (kind 7)
and the timebase record (kind 11) have the fields in the following table.
Their sub-band and channel fields are zero.

.. list-table::
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - 5
     - [23:16]
     - TIC number, modulo 256
   * - 5
     - [95:32]
     - TIC receiver count ``T``
   * - 5
     - [96]
     - A pending channel stopped before its TIC sample
   * - 5
     - [97]
     - The TIC was aborted by a timebase restart
   * - 5
     - [111:104]
     - Number of latch records of the TIC, including 'not latched' ones,
       modulo 256
   * - 6
     - [23:16]
     - Event number, modulo 256
   * - 6
     - [95:32]
     - Receiver count of the event edge
   * - 7
     - [23:16]
     - PPS edge number, modulo 256
   * - 7
     - [95:32]
     - Receiver count ``c_k`` of the edge
   * - 7
     - [127:96]
     - Quantization error ``q_k``
   * - 11
     - [23:16]
     - Restarts since the core reset, modulo 256
   * - 11
     - [95:32]
     - Restart count ``C0``

7.7 Acquisition records (kinds 8, 9 and 12)
-------------------------------------------

A bin record (kind 8), written for each Doppler bin when
``ACQ_CTRL.BIN_RECORDS`` is set, and the summary record (kind 9) at the end of
a job have the fields in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:16]
     - Status (section 10.7): 0 done, 1 aborted by TIMEBASE, 2 aborted by
       firmware, 3 saturation occurred (section 10.5), 4 spectrum slot
       refused (section 10.4), 6 bad setting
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
     - Common exponent ``E_b`` of the three values, unsigned: each value
       times 2^(E_b) is on the common power scale (section 10.5)
   * - [231:168]
     - Receiver count of the first snapshot sample

Every job other than a search ends with a job record (kind 12), which has
the fields in the following table. Other bits are zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [5:4]
     - Sub-band of a ring capture, else 0
   * - [23:16]
     - Status (section 10.7)
   * - [31:24]
     - Job number modulo 256
   * - [34:32]
     - Job code (section 10.1)
   * - [80:64]
     - Samples stored by a capture, sent by a snapshot-to-memory job
       (without padding), or loaded by a snapshot-from-memory job by the
       time it ended (16 per beat written), else 0
   * - [231:168]
     - Receiver count of the first snapshot sample after the job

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
     - [4:0] ``HIST_LOG2``, reads back as written, and a value outside 10
       to 24 is used clamped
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
     - [1:0] ``NOTCH_ENABLE`` (bit ``j`` for notch ``j``), [7:4] ``SHIFT``
       (frequency step ``2^SHIFT``, section 3.7)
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
     - [15:0] notch 0, [31:16] notch 1, ``NOTCH_FREQ`` of the latest window
       (two's complement, units of 2^-16 cycle per sample)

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
     - [8:0] queued commands and status records waiting (section 5.4)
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
increments, wrapping within the entry. The table resets to zero. Each of the
16 entries has the eight words in the following table. Coefficients have
their mantissa in [15:0] and their shift in [20:16] (section 6.5).

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [20:0], [31:24]
     - ``K1``, PLL proportional. ``PHASE_LOCK`` threshold in 2^-10 cycle
       (section 6.6)
   * - 1
     - [20:0]
     - ``K2``, PLL into the frequency accumulator
   * - 2
     - [20:0]
     - ``K3``, PLL into the frequency-rate accumulator
   * - 3
     - [20:0]
     - ``F1``, FLL into the frequency accumulator
   * - 4
     - [20:0]
     - ``F2``, FLL into the frequency-rate accumulator
   * - 5
     - [20:0]
     - ``D1``, DLL proportional
   * - 6
     - [20:0]
     - ``D2``, DLL into the code rate accumulator
   * - 7
     - [7:0], [15:8], [19:16], [23:20], [31:24]
     - ``CN0_LOW``, ``CN0_HIGH`` (dB-Hz), ``DOWN``, ``UP`` (entries),
       ``CN0_LOCK`` threshold (dB-Hz) (sections 6.6 and 6.7)

Other bits are reserved. A write to an entry that a channel uses applies from
one of the channel's next dumps, and which one is not specified.

8.8 Acquisition
---------------

The acquisition registers are listed in the following table. A write to
any of them other than ``ACQ_CTRL`` while a job runs is ignored with OKAY.
A write to ``ACQ_CTRL`` while a job runs can abort it, and its other fields
are kept for the next job.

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
       memory, 4 snapshot from memory, [9:8] ``SOURCE``: 0 to 2 sub-band
       ring, 3 raw ADC, [10] ``RAW_PATH`` (0 L1/E1/G1 pair, 1 L5/E5a)
   * - 0x0704
     - ``ACQ_STATUS``
     - RO
     - [0] ``BUSY``, [15:8] job number, [23:16] ``RESULT``, the status of
       the last finished job (section 10.7)
   * - 0x0708
     - ``ACQ_SIZE``
     - RW
     - [3:0] ``LOG2_N`` (10 to log2 ``FFT_MAX_POINTS``), [11:8]
       noncoherent blocks ``BLOCKS`` (1 to 15), [21:16] Doppler bins
       ``BINS`` (1 to 63, 0 is an empty list)
   * - 0x070C
     - ``ACQ_MIXER``
     - RW
     - Capture mixer frequency word, cycles per input sample times 2^32
   * - 0x0710
     - ``ACQ_DECIM``
     - RW
     - Decimator step, input samples per output sample times 2^16
       (2^16 to 2^24 - 1), or 0 for a direct capture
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
     - Memory address of a snapshot-from-memory job, bits [39:0]
   * - 0x072C
     - ``ACQ_CYCLES``
     - RO
     - Core cycles of the last finished job (section 10.1)
   * - 0x0730, 0x0734
     - ``ACQ_FIRST_LO``, ``_HI``
     - RO
     - Receiver count of the first snapshot sample (section 10.1)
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

The time registers are listed in the following table. Section 11 gives
their effect.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0800
     - ``TIC_CTRL``
     - RW, W1S
     - 0
     - [0] ``PERIODIC``, [1] ``TIC_NOW`` (W1S)
   * - 0x0804
     - ``TIC_PERIOD``
     - RW
     - 0
     - Receiver counts between periodic TICs
   * - 0x0808, 0x080C
     - ``TIC_NEXT_LO``, ``_HI``
     - RW
     - 0
     - Count ``A`` of the next TIC. A write of ``_HI`` arms it.
   * - 0x0810
     - ``TIC_STATUS``
     - RO, W1C
     - 0
     - [1:0] ``PENDING`` (TICs set and not completed), [2] ``ARMED``,
       [15:8] ``NUMBER`` (newest TIC set), [16] ``REFUSED`` (W1C)
   * - 0x0820
     - ``EVENT_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x0828
     - ``EVENT_STATUS``
     - RO
     - 0
     - [15:0] events dropped, [31:16] PPS records dropped, both saturating
   * - 0x0830
     - ``PPS_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x0834, 0x0838
     - ``PPS_PERIOD``, ``PPS_FRACTION``
     - RW
     - 0
     - Period in whole receiver counts and in 2^-32 counts
   * - 0x083C
     - ``PPS_STEP``
     - WO
     - 0
     - Signed one-shot step in receiver counts
   * - 0x0840
     - ``PPS_WIDTH``
     - RW
     - 0
     - Pulse width in receiver counts
   * - 0x0844, 0x0848
     - ``PPS_START_LO``, ``_HI``
     - RW
     - 0
     - Ideal time ``t_0`` of the first edge. A write of ``_HI`` arms the
       generator.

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

Base and size are written while the ring is disabled. A write of ``RING_SIZE``
takes the write pointer modulo the new size within two core cycles. Firmware
then writes ``RING_READ`` with a record-aligned value inside the ring. The transfer registers for
code-memory and snapshot loads are listed in the following table.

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

A load stops at the first beat whose read returns SLVERR or DECERR, sets
``ERROR`` and raises ``INT_STATUS.LOAD_ERROR``. Beats return in address
order, so the words written are those from ``LOAD_TARGET`` up to the word
before the failing beat, the earlier beats of the failing burst included.
The failing beat and every later beat, of that burst or of bursts already
requested, are dropped, and their words keep their old contents. A start
while busy is ignored.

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

The acquisition engine captures samples into the snapshot RAM and searches
them for satellites, one Doppler bin after another, by a streaming transform
of two samples per cycle. The snapshot RAM holds ``4 FFT_MAX_POINTS``
samples of 8 bits (65,536 in the default build). Firmware drives the engine
by jobs, one at a time: a capture fills the snapshot from a sub-band ring or
from the raw ADC codes, a search reads it, a spectrum build fills a slot of
the spectrum cache, and two transfer jobs copy the snapshot to the snapshot
ring or load it from memory.

A 41-bin, 16,384-point search of four blocks sustains at least 1.8 samples
per cycle, counted as in section 10.1.

10.1 Jobs and capture
---------------------

**Jobs.** A job starts when ``ACQ_CTRL`` is written with ``START`` set while
``ACQ_STATUS.BUSY`` is clear. The job takes its settings from the ``ACQ_*``
registers and the Doppler list as they stand at the start. Writes to them
during the job are ignored (section 8.8), except to ``ACQ_CTRL``, whose new
value applies to the next job only. The job types are given in the following
table.

.. list-table::
   :header-rows: 1

   * - Job
     - Code
     - Reads
     - Writes
     - Final record
   * - Capture
     - 0
     - A sub-band ring or the raw ADC codes
     - Snapshot samples 0 to ``ACQ_LENGTH`` - 1
     - Job record (kind 12)
   * - Search
     - 1
     - Snapshot, Doppler list, one cache slot
     - Bin records, if ``BIN_RECORDS`` is set
     - Summary record (kind 9)
   * - Spectrum build
     - 2
     - ``ACQ_CODE``, code memory
     - Cache slot ``ACQ_CACHE``
     - Job record
   * - Snapshot to memory
     - 3
     - Snapshot samples 0 to ``ACQ_LENGTH`` - 1
     - Snapshot ring (ring 3)
     - Job record
   * - Snapshot from memory
     - 4
     - Memory from ``ACQ_ADDR``
     - Snapshot samples from 0
     - Job record

At the start, ``BUSY`` is set and the job number in ``ACQ_STATUS``
increments (modulo 256, so the first job after a core reset is number 1).
Every job ends with exactly one final record in the acquisition ring, and a
search writes its bin records before it. When the ring writer has accepted
the final record, ``BUSY`` clears, ``ACQ_STATUS.RESULT`` takes the job's
status (section 10.7), ``ACQ_CYCLES`` takes the job's length in core cycles,
and ``INT_STATUS.ACQ_DONE`` is raised. A read of these registers after
``ACQ_DONE`` is seen returns the finished job's values. The record itself is
in memory once the ring's write pointer has passed it (section 7.1).

``ACQ_CYCLES`` counts the core cycles from the first cycle with ``BUSY`` set
to the cycle in which the final record is accepted, both included, and
saturates at 2^32 - 1. The throughput of a search is ``B K N /
ACQ_CYCLES`` samples per cycle, with ``B`` the number of bins. For 41 bins,
``N`` = 16,384 and ``K`` = 4 it must be at least 1.8, with the acquisition
ring able to take every record.

**Capture.** A capture takes samples from the source in
``ACQ_CTRL.SOURCE``: sub-band ring 0 (L1/E1), 1 (G1) or 2 (L5/E5a), or 3 for
the raw ADC codes, where ``RAW_PATH`` selects the L1/E1/G1 pair (0) or the
L5/E5a converter (1). Input samples are numbered ``m`` = 0, 1, 2 and so on
from the first sample of the capture. The capture is one of two kinds:

* Direct, when ``ACQ_DECIM`` is zero. Input sample ``m`` is stored unchanged
  as snapshot sample ``m``, in the 8-bit formats of section 7.8.
* Decimating, when ``ACQ_DECIM`` is not zero. The input samples pass through
  the mixer and decimator of section 10.2, and output ``j`` is stored as
  snapshot sample ``j``, with I in bits [3:0] and Q in bits [7:4], both
  two's complement.

The capture ends when ``ACQ_LENGTH`` snapshot samples have been stored. If
the last snapshot word of eight samples is not full, its remaining samples
are stored as zero.

A ring capture starts with the first block of its sub-band that completes
after the start (section 3.8). Its first input sample is sample ``1024 k``
of that block ``k``, and it reads whole blocks in order, each after it has
completed, through the acquisition read port. The port is served ahead of
engine 0, and the capture reads at most one word every eight core cycles.
After the last word of each block the capture checks, by the rule of
section 3.8, that no word of the block was overwritten while it was read.
A block that fails the check means that the capture fell behind its ring.
The capture then ends with the status OVERRUN, and its record counts only
the snapshot samples that were complete before the first sample of the
failing block was taken.

A raw capture starts with a raw sample that the core side receives after
the start, and takes every later sample. A sample that arrives within a few
core cycles of the write of START can be passed over, so the first sample is
not specified exactly, and firmware takes it from the first count below.
Raw samples arrive at the ADC rate, one every seven core cycles at
81.84 MHz. Both kinds of capture
wait for samples while the timebase is closed.

**First count.** The receiver count of input sample 0 is the first count of
the snapshot. It is ``1024 k D_b`` for a ring capture (``D_b`` as in
section 3.6) and the count of the first sample for a raw capture. The
job record, every later bin and summary record and ``ACQ_FIRST_LO`` and
``_HI`` report it until another capture or a snapshot-from-memory job,
which sets it to zero, replaces the snapshot. Decimated snapshot sample
``j`` is formed from the input samples from ``ceil(j D / 2^16)`` on, where
``D`` is ``ACQ_DECIM``. A code phase ``p`` found by a search is therefore at
receiver count ``first + ceil(p D / 2^16) D_b`` (``D_b`` = 1 for a raw
capture), from which firmware computes a channel's start.

**Search.** A search reads ``K`` blocks of ``N`` samples, block ``k``
being snapshot samples ``kN`` to ``kN + N - 1``. Each snapshot byte is read
as a sample with I in bits [3:0] and Q in bits [7:4], both two's complement,
so a search needs a decimating capture, a ring capture or a snapshot from
memory, not a direct raw capture. The engine streams frames of ``N``
samples, two samples per cycle with no gap between frames while the
acquisition ring takes records, into the search path of sections 10.3 to
10.5, in the following order:

#. the training frame, which is block 0 under Doppler entry 0 and whose
   result is discarded,
#. for each Doppler entry ``d`` from 0 to ``ACQ_SIZE.BINS`` - 1, blocks 0
   to ``K`` - 1 under entry ``d``.

When ``BIN_RECORDS`` is set, the bin record of entry ``d`` is written after
its last block has been accumulated, so bin records are in list order, and
the summary record follows the last of them. The search reads one snapshot
word of eight samples every four cycles.

The search path holds the results of up to five bins that the ring has not
yet taken. The first frame of entry ``d + 6`` therefore waits until the bin
result of entry ``d`` has been taken, whether or not ``BIN_RECORDS`` is set,
so a ring that stays full holds the search and no bin result is lost.

**Spectrum build.** A spectrum build streams two frames of ``N`` samples of
the acquisition replica through the forward transform, the first to find
the exponent and the second to store the spectrum in slot ``ACQ_CACHE``
(section 10.4). Its job record follows the store.

10.2 Mixer and decimator
------------------------

A decimating capture mixes every input sample to zero frequency by
``ACQ_MIXER`` and sums the mixed samples in intervals of ``ACQ_DECIM / 2^16``
input samples, so that exactly ``N`` outputs span the coherent interval. For
example, 1 ms of L1/E1 (20,460 samples) spans 16,384 outputs with
``ACQ_DECIM`` = 81,840, and 1 ms of G1 spans 8,192 outputs with the same
value. The software-set mixer also moves a G1 frequency channel to zero. The
arithmetic below is exact.

**Input levels.** Input sample ``m`` has the levels ``x_i`` and ``x_q``:

* ring source: the 4-bit two's complement components ``i`` and ``q``,
* raw L1/E1/G1 pair: ``x_i = 2 adc_l1_i - 15`` and ``x_q = 2 adc_l1_q - 15``,
* raw L5/E5a: ``x_i = 2 adc_l5 - 15`` and ``x_q = 0``.

**Mixer.** The mixer phase of input sample ``m`` is
``phi = m F mod 2^32``, where ``F`` is ``ACQ_MIXER``, so the phase is zero
at the first sample of every capture. The top six bits ``k = phi[31:26]``
select ``cos_k`` and ``sin_k`` as in section 3.6 (``round(127 cos(2 pi k /
64))`` and ``round(127 sin(2 pi k / 64))``), and the mixed sample is

* ``u_i = x_i cos_k + x_q sin_k``,
* ``u_q = x_q cos_k - x_i sin_k``.

This moves a tone at ``F / 2^32`` cycles per input sample to zero.

**Decimator.** Input sample ``m`` belongs to output
``j = floor(m 2^16 / D)``, where ``D`` is ``ACQ_DECIM`` (from 2^16 to
2^24 - 1). Each output sums the mixed samples that belong to it:

``S_j = sum of (u_i, u_q) over every m with floor(m 2^16 / D) = j``.

An output holds between ``floor(D / 2^16)`` and ``ceil(D / 2^16)`` input
samples, and is complete with its last one.

**Requantizer.** With ``h`` the position of the highest set bit of ``D``
(16 to 23), and ``r`` equal to 1 for a raw source and 0 for a ring source,
the shift is ``s = 7 + floor((h - 16) / 2) + r`` (7 to 12). Each component
of ``S_j`` becomes

``y = sat7((S + 2^(s-1)) >> s)``

where ``>>`` is an arithmetic shift (floor) and ``sat7`` limits to -7 to +7.
With ``ACQ_MIXER`` zero and ``ACQ_DECIM`` = 2^16, a ring capture therefore
stores every ring sample unchanged.

10.3 Transform and block floating point
---------------------------------------

The search path has two transforms, the forward transform
(``kg_acq_fft_forward``) and the inverse transform (``kg_acq_fft_inverse``).
Each is a streaming pipeline that takes and gives two complex points per
cycle, runs ``N`` from 1,024 to ``FFT_MAX_POINTS`` points, and takes frames
back to back without a gap.

**Frames and point order.** Every port of a transform carries frames on the
frame stream ``kg_if_acq_frame``, whose signals are listed in the following
table. A frame of ``N`` points takes ``N / 2`` consecutive cycles with
``valid`` set, and cycle ``t`` of the frame (``t`` from 0 to ``N / 2 - 1``)
carries two points of the frame's point order.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A cycle of a frame
   * - ``first``, ``last``
     - 1
     - Cycle 0 and cycle ``N / 2 - 1`` of the frame
   * - ``sample[0]``, ``sample[1]``
     - 2 x 2 x 16
     - Positions ``2t`` and ``2t + 1`` of the point order, each with I in
       bits [15:0] and Q in bits [31:16], two's complement
   * - ``size_log2``
     - 4
     - log2 ``N``, from 10 to log2 ``FFT_MAX_POINTS``
   * - ``exponent``
     - 8
     - Frame exponent ``e``, unsigned: a point ``x`` stands for the value
       ``x 2^e``
   * - ``train``
     - 1
     - Training frame
   * - ``tag``
     - 8
     - Carried unchanged from the input to the output of a transform
   * - ``saturated``
     - 1
     - Read with ``last``: a value of the frame saturated in this transform
       or before it

Every signal other than ``saturated`` holds its value for the whole frame.
There is no backpressure, so a consumer takes every cycle with ``valid``
set.

The point order at each port is given in the following table. In the
bit-reversed order, position ``q`` holds point ``r(q)``, where ``r``
reverses the ``log2 N`` bits of ``q``. Cycle ``t`` of a bit-reversed frame
therefore carries points ``k`` and ``k + N / 2`` with ``k = r'(t)``, where
``r'`` reverses the ``log2 N - 1`` bits of ``t``.

.. list-table::
   :header-rows: 1

   * - Port
     - Order
     - ``sample[0]`` in cycle ``t``
     - ``sample[1]`` in cycle ``t``
   * - Forward input
     - Natural
     - ``x(2t)``
     - ``x(2t + 1)``
   * - Forward output
     - Bit-reversed
     - ``X(k)``
     - ``X(k + N / 2)``
   * - Inverse input
     - Bit-reversed
     - ``Y(k)``
     - ``Y(k + N / 2)``
   * - Inverse output
     - Natural
     - ``y(2t)``
     - ``y(2t + 1)``

For ``N`` = 1,024, for example, cycle 1 of the forward output carries
``X(256)`` and ``X(768)``, and cycle 2 carries ``X(128)`` and ``X(640)``.

**Ports.** Each transform has the ports in the following table and the
build parameter ``FFT_MAX_POINTS``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - In
     - Core clock and its synchronous active-low reset
   * - ``clear``
     - In
     - Discards every frame in the transform, a frame that starts in the same
       cycle and the rest of a frame that it cuts
   * - ``in``
     - In
     - Frame stream, ``sink`` modport
   * - ``out``
     - Out
     - Frame stream, ``source`` modport
   * - ``idle``
     - Out
     - No frame is in the transform

A frame leaves a fixed number of cycles after it enters. The number depends
only on ``N`` and the build, and is at most ``N / 2 + 160``. Frames leave in
the order they entered, and a frame that enters while ``rst_n`` is low or
with ``clear`` is dropped. A frame of another size than the one before it
may enter only while ``idle`` is set. The first frame after a reset, after a
``clear`` and after a change of size must be a training frame. The engine
marks the first frame of every search and of every spectrum build as a
training frame.

**Arithmetic.** Every point is a complex value with 16-bit two's complement
components. Operations are exact on integers, and a value leaves each step
through ``sat``, which limits each component to -32,767 to +32,767 and
records a saturation when it changes a value. Note that -32,768 never leaves
a step, so the rotations below are always exact. The steps are the
following.

* Shift by ``s`` (0, 1 or 2): ``v' = sat(v)`` for ``s`` = 0, and
  ``v' = sat((v + 2^(s-1) - 1 + b_s) >> s)`` for ``s`` > 0, where ``b_s``
  is bit ``s`` of ``v`` and ``>>`` is an arithmetic shift (floor). This is
  rounding to nearest with ties to even, for each component.
* Butterfly of the point ``A`` at a position and the point ``B`` at a later
  position of the same lane: ``A' = sat(A + B)`` and ``B' = sat(A - B)``.
* Rotation by ``-j`` (forward): ``(i, q)`` becomes ``(q, -i)``. Rotation by
  ``+j`` (inverse): ``(i, q)`` becomes ``(-q, i)``.
* Twiddle ``m`` (0 to 16,383), with ``C = C(m)`` and ``S = S(m)``:

  * forward: ``i' = sat((i C + q S + 2^13) >> 14)`` and
    ``q' = sat((q C - i S + 2^13) >> 14)``,
  * inverse: ``i' = sat((i C - q S + 2^13) >> 14)`` and
    ``q' = sat((q C + i S + 2^13) >> 14)``.

The twiddle table has the entries ``C(m) = round(16384 cos(2 pi m /
16384))`` and ``S(m) = round(16384 sin(2 pi m / 16384))``, rounded to the
nearest integer (no entry is a tie), so ``C(0) = 16384`` and twiddle 0
leaves a point unchanged. It is the same in every build.

**Lanes.** Let ``L = log2 N``, ``M = L - 1`` and ``H = N / 2``. Inside a
transform, the points travel in two lanes of ``H`` positions, and position
``p`` is cycle ``p`` of the frame. Each lane is an ``H``-point radix-2^2
transform built from radix-2 stages numbered ``d`` = 0 to ``M - 1``. Stage
``d`` takes a butterfly on each pair of positions ``p`` and ``p + 2^d`` with
bit ``d`` of ``p`` clear. The stages form the pairs ``g`` = 0 to
``K - 1``, with ``K = floor(L / 2)``. Pair ``g`` holds stages ``2g + 1``
and ``2g``, except that pair ``K - 1`` holds only stage ``2g`` when ``L``
is even. In pair ``g``, with ``n = p mod 2^(2g)``, ``h1`` bit ``2g + 1``
and ``h0`` bit ``2g`` of ``p``:

* position ``p`` is rotated when ``h1`` and ``h0`` are both set,
* the twiddle of position ``p`` is ``m = n (h1 + 2 h0) 2^(12 - 2g)``, for
  ``g`` from 1 up. Pair 0 has no twiddle.

A lane is scaled once per pair, so a transform has ``K + 1`` scaling
stages, numbered ``j`` from 0 in the order the points pass them. Scaling
stage ``j`` shifts every point of both lanes by the frame's shift ``s_j``
before the other steps of its pair or cross stage. The transforms of ``L``
= 10 and 11 have 6 scaling stages, 12 and 13 have 7, and 14 has 8.

**Forward transform.** The forward transform is a decimation in frequency.
Lane 0 takes ``a(p) = x(2p)`` and lane 1 takes ``b(p) = x(2p + 1)``. Then
the following steps are applied in order:

#. For each pair ``g`` from ``K - 1`` down to 0 (scaling stage
   ``K - 1 - g``), in each lane: the shift, stage ``2g + 1`` if the pair
   has it, the rotation by ``-j``, stage ``2g``, and the twiddles.
#. The cross stage (scaling stage ``K``): the shift of both lanes, then the
   twiddle ``m = r'(p) 2^(14 - L)`` on lane 1, and a butterfly across the
   lanes, ``X(k) = sat(a(p) + b(p))`` and ``X(k + H) = sat(a(p) - b(p))``
   with ``k = r'(p)``.

The output is ``X(k)``, the discrete Fourier transform ``sum of x(n)
exp(-2 pi j n k / N)`` divided by ``2^(e_out - e_in)``, where ``e_in`` and
``e_out`` are the input and output frame exponents.

**Inverse transform.** The inverse transform is a decimation in time and
mirrors the forward transform. With ``k = r'(p)``, the following steps are
applied in order:

#. The cross stage (scaling stage 0): the shift of ``Y(k)`` and
   ``Y(k + H)``, then ``a(p) = sat(Y(k) + Y(k + H))`` and
   ``b(p) = sat(Y(k) - Y(k + H))``, then the inverse twiddle
   ``m = r'(p) 2^(14 - L)`` on ``b``.
#. For each pair ``g`` from 0 up to ``K - 1`` (scaling stage ``g + 1``), in
   each lane: the shift, the inverse twiddles, stage ``2g``, the rotation by
   ``+j``, and stage ``2g + 1`` if the pair has it.

The output is ``y(2p) = a(p)`` and ``y(2p + 1) = b(p)``, the sum ``sum of
Y(k) exp(2 pi j n k / N)`` without the factor ``1 / N``, divided by
``2^(e_out - e_in)``.

**Block floating point.** The shift of each scaling stage is chosen per
frame from the frame before it at the same stage. For frame ``f`` at
scaling stage ``j``:

* ``E_j`` is the exponent of the frame on entering the stage: its input
  exponent plus the shifts of stages 0 to ``j - 1``,
* the level ``b_j`` is the bit length of the largest of ``v`` (for
  ``v >= 0``) and ``-v - 1`` (for ``v < 0``) over both components of every
  point that enters the stage, before the shift (0 to 15, 0 for a frame of
  zeros),
* ``lambda_j = b_j + E_j`` is the level on the common scale.

A training frame takes ``s_j = 2`` at every stage. Any other frame ``f``
takes

``s_j = min(2, max(0, lambda_j(f - 1) - E_j(f) - 13))``

where ``f - 1`` is the frame that entered the transform just before it.
The rule aims at a level of 13 bits after the shift, which leaves room for
the growth by up to a factor of 4 in the two radix-2 stages of a pair. A
frame's levels are recorded whether it is a training frame or not. The
output exponent is ``e_out = e_in + s_0 + ... + s_K``, and it must stay
below 256.

**Saturation.** When ``sat`` changes a value of a frame anywhere in the
transform, the frame leaves with ``saturated`` set on its last cycle. The
flag of the input is passed on as well. The values of such a frame are
limited, not wrapped.

**Error bound.** For a frame whose ``saturated`` flag is clear, the output
differs from the exact transform of its input, scaled by
``2^(e_in - e_out)`` as above, by an error ``err(k)`` that is bounded in
units of the output's least significant bit. The rounding steps of the frame
are the shift of every scaling stage with ``s_j > 0`` and every twiddle
step. A point passes ``T = K`` twiddle steps. For a rounding step ``p``, let
``R_p`` be the number of radix-2 stages that follow it, the cross stage
included, and ``S_p`` the sum of the shifts of the scaling stages after the
one that holds it. With ``sigma`` the root mean square of the exact scaled
output over the frame:

* root mean square of ``|err(k)|`` over the frame, at most
  ``B_rms = sum over p of 0.75 x 2^(R_p / 2 - S_p) + 2^(-14) T sigma``,
* largest ``|err(k)|``, at most ``B_max = sum over p of 0.75 x 2^(R_p -
  S_p) + sum over the twiddle steps t of 2^(R_t - S_t + 1)``.

The first bound follows from the energy gain ``2^R`` of ``R`` radix-2
stages, and the second from the ``2^R`` points that each output sums. The
unit test of the transforms checks both against NumPy's FFT.

10.4 Doppler bins and code spectra
----------------------------------

A search takes the Doppler bins in list order, entries 0 to ``bins - 1``
of the Doppler list (``DOPPLER_INDEX`` and ``DOPPLER_DATA``). Each entry is
a signed frequency word ``f_b``, in cycles per decimated sample times 2^32.
For every one of the ``K`` blocks of a bin, the ``N`` decimated samples of
the block pass through the Doppler mixer and the forward transform, are
multiplied by the conjugate of the code spectrum in slot ``ACQ_CACHE``, and
pass through the inverse transform to the accumulator (section 10.5). The
arithmetic of this section is exact.

**Doppler mixer.** The mixer phase of sample ``n`` of a block (``n`` from 0
to ``N - 1``) is ``theta = n * f_b mod 2^32``, so the phase starts at 0 in
every block. The top six bits ``k = theta[31:26]`` select ``cos_k`` and
``sin_k`` from the table of the front-end mixer (section 3.6). With the
decimated sample ``s = s_i + j s_q`` (section 10.2), the mixer output is

* ``w_i = s_i cos_k + s_q sin_k`` and
* ``w_q = s_q cos_k - s_i sin_k``,

which are 12-bit signed values. They enter the forward transform, sign
extended to its input width, with frame exponent 0. A positive ``f_b``
removes a carrier of ``+f_b``.

**Product with the code spectrum.** The forward transform gives the point
``X = X_i + j X_q`` with frame exponent ``e_f`` (section 10.3). The cached
point ``C = C_i + j C_q`` of the same frequency, with the slot's exponent
``e_c``, multiplies it as

* ``Y_i = (X_i C_i + X_q C_q + 128) >> 8`` and
* ``Y_q = (X_q C_i - X_i C_q + 128) >> 8``,

where ``>>`` is an arithmetic shift (floor). Because a cached component
lies in -127 to +127, ``Y`` always fits the width of ``X`` and never
saturates. The product frame enters the inverse transform with exponent
``e_f + e_c + 8``.

**Cache and slots.** The spectrum cache holds ``2 FFT_MAX_POINTS`` points
(32,768 in the default build) of 8-bit I and Q. Slot ``s`` of size ``N``
holds the points ``s N`` to ``(s + 1) N - 1``, so slots 0 and 1 exist at
16,384 points and slots 0 to 15 at 2,048 points in the default build. A
slot with ``(s + 1) N`` above ``2 FFT_MAX_POINTS`` does not exist. For each
slot number the cache keeps a valid bit, the size ``N`` it was built for and
the exponent ``e_c``. A core reset clears every valid bit. A spectrum build of
slot ``s`` clears, when it starts, the valid bit of every slot whose points
overlap the points it writes (slot ``s`` itself included). It sets the valid
bit of slot ``s``, with its size and exponent, when the second frame has
been stored. A build that is aborted therefore leaves the slot invalid.

A search or a spectrum build whose slot does not exist, and a search whose
slot is not valid or was built for another ``N``, is not run. The job ends
at once with status 4 (slot refused) in its final record (section 10.1). A
refused search writes no bin record, and every value field of its summary
record is zero. A refused build changes no valid bit.

**Replica of a spectrum build.** A spectrum build makes an ``N``-sample
replica from the code in ``ACQ_CODE[0..7]``, which hold channel words 0, 1,
4, 5, 6, 7, 12 and 2 (section 4.2). The build uses the pilot component only:
its source, LFSRs or memory base, the length ``L``, the periods ``M`` and
the modulation. Word 2 (``ACQ_CODE[7]``) is not used, so the replica carries
no secondary code, and the data fields of word 0 are ignored. The replica
spans exactly ``M L`` chips, so the code phase of sample ``n`` is
``u = n M L / N`` chips. Its chip index is ``j = floor(u) mod L`` and its
32-bit fraction is ``g = (n M L mod N) * 2^32 / N``. The replica value is
the code value of chip ``j`` (section 4.3, secondary index 0) times 1 for
BPSK, ``sc1`` for BOC(1,1) and ``3 sc1 - sc6`` for CBOC(6,1,1/11), with
``sc1`` and ``sc6`` formed from ``g`` as for a pilot tap (section 4.5).
Sample ``n`` enters the forward transform with I equal to 2^12 times its
replica value, Q equal to 0 and frame exponent 0, so a component lies in
-16,384 to +16,384. The scale keeps the replica from being rounded away by
the shifts of the training frame, and because a stage pair of that frame
shifts by 2 and grows a value by at most a factor of 4, no stage of it
saturates. ``M L`` must not exceed ``N / 2``, and a build with a larger
product, or with ``MODULATION`` 3, is refused with status 4 as well.

**Spectrum build.** The replica is sent through the forward transform
twice. The first frame, with exponent ``e_1``, gives the largest component
magnitude ``A = max(|X_i|, |X_q|)`` over all points. With ``b`` the bit
length of ``A`` (0 when ``A = 0``), the slot exponent is
``e_c = e_1 + max(b - 7, 0) - 12``, in which the 12 removes the scale of the
replica input. It is never negative, because a training frame leaves the
forward transform with an exponent of at least 12. The second frame, with
exponent ``e_2``, is stored with the shift ``q = e_c + 12 - e_2``:

* ``C = clamp((X + 2^(q-1)) >> q)`` for ``q > 0``,
* ``C = clamp(X * 2^(-q))`` for ``q <= 0``,

for each of ``X_i`` and ``X_q``, where ``clamp`` limits to -127 to +127.
Each point is stored in the order the forward transform gives it, which is
the order in which a search reads it back.

10.5 Accumulation and peaks
---------------------------

The accumulator holds one 32-bit cell per code phase for the bin in
progress. Cell ``c`` (``c`` from 0 to ``N - 1``) is output ``c`` of the
inverse transform, the correlation of the block with the replica delayed by
``c`` decimated samples, so a code whose chip 0 falls on sample ``c`` of
the block peaks in cell ``c``. The arithmetic of this section is exact.

**Power.** With the inverse transform output ``y = y_i + j y_q`` of cell
``c`` and its frame exponent ``e_o`` (section 10.3), the power of block
``k`` is ``p_k(c) = y_i^2 + y_q^2``, an unsigned 32-bit value, and its
exponent is ``E_k = 2 e_o``. The value ``p_k(c) * 2^(E_k)`` is the power on
a common scale for every block and bin of a job.

**Accumulation.** The cells of a bin and their common exponent ``E`` start
from the first block, ``A(c) = p_0(c)`` and ``E = E_0``. Each later block
``k`` aligns the cells and the new powers to the larger exponent
``E' = max(E, E_k)``:

``A(c) = sat32((A(c) >> (E' - E)) + (p_k(c) >> (E' - E_k)))``

and then ``E`` becomes ``E'``. The shifts are logical (floor), a shift of 32
or more gives 0, and ``sat32`` limits to 2^32 - 1. The bin is marked
saturated when ``sat32`` limits a cell in any block of the bin, or when any
forward or inverse frame of the bin carries the transform's saturation flag
(section 10.3). After the last block, the cells ``A(c)`` and the exponent
``E_b = E`` are the result of bin ``b``.

**Peaks and noise floor.** With ``W = ACQ_WINDOW``, the values of a bin are
formed as follows.

* Peak ``P``: the largest cell. Its code phase ``c_p`` is the lowest ``c``
  with ``A(c) = P``.
* Distance of a cell from the peak, circularly:
  ``d(c) = min((c - c_p) mod N, (c_p - c) mod N)``.
* Second peak ``S``: the largest ``A(c)`` with ``d(c) > W``, or 0 when no
  cell is that far (``W >= N / 2``).
* Noise floor ``F``: every cell with ``d(c) > W`` counts once, and every
  cell with ``d(c) <= W`` is replaced by the cell half a block away,
  ``A((c + N/2) mod N)``. With ``T`` the sum of the ``N`` terms,
  ``F = min(floor(T / N), 2^32 - 1)``.

The replacement keeps the count at ``N``, so the mean needs only a shift.
Note that a window of ``N / 4`` or more lets cells near the peak replace
other cells near it, which raises the floor.

**Best bin.** The best bin of a job is the one with the largest
``P * 2^(E_b)``. Of bins with equal values, the one with the lowest Doppler
index is taken.

**Records.** With ``ACQ_CTRL.BIN_RECORDS`` set, the job writes one bin
record per bin in bin order, with the bin's Doppler index, ``c_p``, ``P``,
``S``, ``F`` and ``E_b``, and status 3 when the bin was marked saturated,
else 0. The summary record follows the last bin record. It holds the Doppler
index, ``c_p``, ``P``, ``S``, ``F`` and ``E_b`` of the best bin, with status
3 when any bin of the job was marked saturated, else 0. An abort (section
10.7) and a refused slot (section 10.4) set their own statuses instead.
A full or disabled acquisition ring holds the search (section 7.1), and
every bin keeps its record however long the ring is held.

10.6 Snapshot transfers
-----------------------

A snapshot-to-memory job writes snapshot samples 0 to ``L`` - 1, where
``L`` is ``ACQ_LENGTH``, to the snapshot ring in records of 256 samples
(section 7.8). Record ``r`` holds samples ``256 r`` to ``256 r + 255``, and
its beat ``t`` holds samples ``256 r + 16 t`` to ``256 r + 16 t + 15``. The
last record is padded with zero samples. When the snapshot ring is full the
job waits (section 7.1). The job record is written to the acquisition ring
after the snapshot ring writer has accepted the last snapshot record.

A snapshot-from-memory job loads ``ceil(L / 16)`` beats of 16 bytes from
memory at ``ACQ_ADDR`` (bits [3:0] are ignored) with the load engine of
section 8.10, which reads under ID 1. Beat ``t`` holds snapshot samples
``16 t`` to ``16 t + 15``, sample ``p`` in bits ``[8p + 7 : 8p]``, which is
the layout of a snapshot record, so a snapshot written to memory loads back
unchanged. Whole beats are written, so the samples from ``L`` to the next
multiple of 16 are loaded too. The job's load shows in ``LOAD_STATUS`` as a
firmware load does. If a load is running when the job starts, the job waits
for it to finish before it starts its own. A read error ends the load as in
section 8.10 (``LOAD_STATUS.ERROR`` and ``INT_STATUS.LOAD_ERROR`` are set)
and ends the job with the status LOAD_ERROR, and the beats before the
failing one stay written. The job sets the first count of the snapshot to
zero.

Firmware can also load the snapshot RAM directly, at any time, with
``LOAD_CTRL`` target 1 (section 8.10). Beat ``t`` of such a load holds
snapshot samples ``16 (LOAD_TARGET + t)`` to ``16 (LOAD_TARGET + t) + 15``,
and beats past the end of the snapshot RAM are discarded. A direct load
leaves the first count unchanged. It uses the snapshot RAM in the cycles
that a running job leaves free, which are at least three cycles in four, so
a job never holds it back for long. Section 12 gives the outcome when a
load meets a job on the same samples.

10.7 Abort, restart and errors
------------------------------

Every job ends with a status, which its final record carries in bits
[23:16] and ``ACQ_STATUS.RESULT`` holds afterwards. The statuses are listed
in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - DONE
     - The job finished
   * - 1
     - TIMEBASE
     - A timebase restart ended the job
   * - 2
     - ABORTED
     - ``ACQ_CTRL.ABORT`` ended the job
   * - 3
     - SATURATED
     - A search or spectrum build finished, but a value saturated
       (sections 10.3 and 10.5)
   * - 4
     - SLOT_REFUSED
     - The cache slot does not exist, or a search's slot holds no spectrum
       of ``N`` points, or a build's code is too long (section 10.4)
   * - 5
     - OVERRUN
     - A ring capture fell behind its ring
   * - 6
     - BAD_SETTING
     - A setting was out of range, and nothing was done
   * - 7
     - LOAD_ERROR
     - The load of a snapshot-from-memory job had a read error

**Settings.** The settings of a job are checked at its start against the
following table, in the order of its rows, and the first that fails gives
the status, so BAD_SETTING is found before SLOT_REFUSED. Here ``N`` is ``2^ACQ_SIZE.LOG2_N``, ``K`` is ``ACQ_SIZE.BLOCKS``
and ``M`` is ``4 FFT_MAX_POINTS``, the snapshot size.

.. list-table::
   :header-rows: 1

   * - Job
     - Setting
     - Allowed
     - Otherwise
   * - Any
     - Job code
     - 0 to 4
     - BAD_SETTING
   * - Capture, snapshot transfers
     - ``ACQ_LENGTH``
     - 1 to ``M``
     - BAD_SETTING
   * - Capture
     - ``ACQ_DECIM``
     - 0, or 2^16 to 2^24 - 1
     - BAD_SETTING
   * - Search, spectrum build
     - ``LOG2_N``
     - 10 to log2 ``FFT_MAX_POINTS``
     - BAD_SETTING
   * - Search
     - ``K``
     - 1 to 15, with ``K N`` at most ``M``
     - BAD_SETTING
   * - Search
     - ``BINS``
     - 1 to 63 (0 is an empty Doppler list)
     - BAD_SETTING
   * - Search, spectrum build
     - ``ACQ_CACHE`` and, for a build, ``ACQ_CODE``
     - As in section 10.4
     - SLOT_REFUSED

A job that fails a check ends at once with its final record and changes
nothing else: no sample is taken or written, no cache slot and no first
count changes, and the job number still increments.

**Start and abort.** A ``START`` while ``BUSY`` is set is ignored. No job
starts, no record is written and the job number is unchanged. An ``ABORT``
while ``BUSY`` is clear is ignored. A write with both bits set starts a job
when the engine is idle and aborts the running job otherwise.

**Abort and restart.** ``ABORT`` ends the running job with the status
ABORTED, and a timebase restart (section 3.3) ends it with the status
TIMEBASE, whatever its type. A restart in the same cycle as ``ABORT`` gives
TIMEBASE. The job stops as in the following table, writes its final record
(which waits for ring space like any record) and clears ``BUSY``. The engine
is then ready for the next job.

.. list-table::
   :header-rows: 1

   * - Job
     - What stops, and what stays
   * - Capture
     - No further sample is taken. The samples stored so far stay, the rest
       of a partly filled snapshot word is zero, and the record counts the
       stored samples. A capture that took no sample leaves the first count
       unchanged.
   * - Search
     - Streaming stops at the end of the frame in progress, the frames
       already in the search path run out and their results are discarded.
       A frame is committed six core cycles before its first cycle on the
       stream, so an ``ABORT`` or restart that reaches the engine in those
       six cycles lets that frame through whole and stops the stream at its
       end. The search path is never cleared in the middle of a frame.
       No bin result is formed after the abort. Bin records waiting for
       ring space at the abort may be written or dropped, and those written
       are whole bins, the first ones, in bin order. The summary's Doppler
       index, code phase, peak, second peak, noise floor and exponent are
       zero.
   * - Spectrum build
     - The two frames of the replica run out, and the slot holds no
       spectrum afterwards. A build stopped before its slot check has ended
       still runs the check. It ends SLOT_REFUSED when the check fails, and
       otherwise clears the slots that it overlaps as a build start does
       (section 10.4).
   * - Snapshot to memory
     - A snapshot record already offered to the ring is completed, and no
       later one is written. The record counts the samples sent, without
       padding.
   * - Snapshot from memory
     - The load already started runs to its end, and its beats land in the
       snapshot RAM after the job has ended. A later snapshot-from-memory
       job waits for it.

When ``ABORT`` or a restart comes as a job is ending, the job ends either
with its own status or with ABORTED or TIMEBASE. Which is not specified.

**Core reset.** A core reset drops a running job without a record (section
2.3). The acquisition registers return to their reset values, the first
count becomes zero and no cache slot holds a spectrum. The contents of the
snapshot RAM are not defined after a core reset.

11 Measurement and time
=======================

The measurement and time unit has a core-clock half and an ADC-clock half.
The core half sets TICs, tracks the channels pending on them and writes every
record of the measurement ring. The ADC half tags the event input and runs
the PPS generator on the receiver count. Settings reach the ADC half through
handshake crossings, and event tags and PPS records return through
asynchronous FIFOs.

In this section ``ceil8(x)`` is the first multiple of 8 at or after ``x``,
and ``L`` is the count of the newest sample the core has received
(``LATEST_COUNT``), which trails the count of the sample on the ADC inputs
by at most 8 counts while the timebase is open.

11.1 TIC generation
-------------------

A TIC is a receiver count ``T`` that is a multiple of 8, so every sub-band
has a sample exactly at it, with index ``T / D_b`` (the TIC sample). Two TICs
are never closer than 8,192 counts, the span of one G1 block, so no block of
any sub-band holds the samples of two TICs. A TIC is set in one of two ways,
as given in the following table. ``T_p`` is the previous TIC set since the
last restart, and the terms with ``T_p`` are left out when there is none.

.. list-table::
   :header-rows: 1

   * - Source
     - Set when
     - ``T``
   * - ``TIC_NOW``
     - The W1S write reaches the unit, within 8 core cycles of its response
     - ``ceil8(max(L + 64, T_p + 8192))``
   * - Armed TIC
     - ``L`` reaches ``D - 64``, where ``D = max(A, T_p + 8192)``
     - ``ceil8(max(D, L + 64))``

A write of ``TIC_NEXT_HI`` arms a TIC at ``A = ceil8(TIC_NEXT)`` and sets
``TIC_STATUS.ARMED``. A later write replaces it. When ``A`` lies at least
64 counts ahead of ``L``, the TIC is set exactly at ``T = A``, unless the
spacing rule moves it. An armed TIC whose count has already passed is set at
once at ``ceil8(L + 64)``.

While ``PERIODIC`` is set, an armed TIC that is set at ``T`` arms the next at
``A = T + P``, with ``P = max(ceil8(TIC_PERIOD), 8192)``. Otherwise the armed
TIC is used up and ``ARMED`` clears. Clearing ``PERIODIC`` leaves the armed
TIC armed, as the last of the series. A periodic series therefore starts with
a write of ``TIC_NEXT_HI`` while ``PERIODIC`` is set, or with the TIC armed
when ``PERIODIC`` is set.

At most two TICs are pending, that is set and not yet completed. A TIC that
would be set while two are pending is refused: ``TIC_STATUS.REFUSED`` is set,
no number is used and ``T_p`` is unchanged. A refused armed TIC is used up,
or with ``PERIODIC`` set the next is armed at ``D + P``, so one periodic TIC
is skipped. ``TIC_NOW`` is also refused while the timebase is closed. An armed
TIC is never set while the timebase is closed, and waits.

When ``TIC_NOW`` and an armed TIC fall due in the same cycle, ``TIC_NOW`` is
set first and the armed TIC in a later cycle, moved by the spacing rule.
TICs, ``TIC_NOW`` writes and ``TIC_NEXT_HI`` writes are handled one at a time.
A ``TIC_NOW`` that reaches the unit while earlier ones wait or are handled is
set or refused in its turn, at most 16 core cycles after the request before
it. With three ``TIC_NOW`` writes already waiting, a further one is refused
at once.
The TICs set since the core reset are numbered from 1, modulo 256, and
``TIC_STATUS.NUMBER`` holds the number of the newest.

11.2 Pending channels and completion
------------------------------------

A channel is pending on a TIC when it is active at the moment the TIC is set
(its START accepted, and not yet idle again) and its start sample ``n0`` is at
or before the TIC sample of its sub-band. A channel whose START is accepted,
or which stops, within 64 core cycles of that moment, before or after, may
or may not count. A channel that is not pending writes nothing for the TIC,
even if it correlates the TIC sample.

Every pending channel writes exactly one TIC latch record for the TIC. It
latches when it correlates its TIC sample. A channel that stops before that
sample writes a 'not latched' record instead. This covers a STOP that names
the epoch beginning at the TIC sample. A channel stopped with OVERRUN in the
block that holds its TIC sample writes either record, and which one is not
specified. A timebase restart is the one exception (section 11.7).

The completion record of a TIC is written when every pending channel has
written its latch record, the core has received sample ``T`` and the
completion of the previous TIC has been written. A TIC with no pending
channel therefore completes shortly after sample ``T``. ``PENDING``
decreases when the completion record is queued for the ring writer, and
``TIC_DONE`` is raised when the ring writer takes it.

11.3 Latched state
------------------

A latch record holds the code phase (``e``, ``m``, ``j``, ``k``, ``f``) and
the carrier phase (whole cycles and ``theta``) with which the prompt tap
correlates the TIC sample, and the code and carrier rates that advance the
phases from that sample to the next. When the TIC sample is the first sample
of an epoch, the updates of that epoch boundary (section 4.8) are therefore
included: a slew has moved the code phase, and a new rate is the rate
reported. When the TIC sample is the start sample, the fields are the start
values of section 4.7. A latch changes nothing in the channel's correlation
or dumps.

11.4 Record order
-----------------

The measurement ring holds the records of the following four sources, in the
order given here. Between the sources the order is free.

* TIC records. The latch records of one TIC, in any order of channels,
  precede its completion. Completions follow the order of the TICs, and so do
  the latch records of one channel. Latch records of different TICs can
  interleave.
* Event tags, in event order.
* PPS records, in edge order.
* Timebase records, each after the completions of the TICs that its restart
  aborted. A restart that comes while the previous timebase record still
  waits for the ring replaces that record, until the ring writer takes it.

A full measurement ring, or one that firmware keeps disabled outside the
error state of section 7.1, holds back TIC records and, through them, the
write-backs of the engines, so channels can then overrun. Event tags and
PPS records wait in their FIFOs and are dropped and counted when these are
full.

11.5 Event tags
---------------

The event input is sampled on every ADC clock edge. A rising edge is an edge
at which ``event_in`` is sampled high after it was sampled low at the edge
before. It is tagged with the receiver count of that edge, or of the edge
after it, because the input is asynchronous. An input that changes at least
2 ns away from an ADC clock edge is tagged exactly. The input must stay high
for at least two ADC periods and low for at least two between events, or an
edge can be missed. An input that is already high when ``adc_rst_n`` is
released counts as a rising edge at count 0.

Edges are tagged while ``EVENT_CTRL.ENABLE`` is set, which takes effect
within 4 ADC periods of its write response. Every tagged edge gets the next
event number, counted from 1 after the ADC reset, modulo 256. Tags cross to
the core through a FIFO of eight entries. A tag that finds the FIFO full is
dropped, and the dropped count in ``EVENT_STATUS`` increments (saturating at
65,535), so firmware sees the gap in the event numbers. Each tag becomes an
event record, and ``EVENT`` is raised when the record is handed to the ring
writer.

11.6 PPS generator
------------------

The PPS generator keeps the ideal time ``t_k`` of its next edge as a
receiver count with a 32-bit fraction. A write of ``PPS_START_HI`` arms it
with ``t_0 = PPS_START``, fraction 0, and replaces any earlier schedule. Each
edge ``k`` is placed at the first count at or after its ideal time, and the
quantization error is the fraction by which it is late:

* ``c_k = ceil(t_k)``,
* ``q_k = (c_k - t_k) 2^32``, from 0 to 2^32 - 1, so ``q_k`` is 0 when the
  fraction of ``t_k`` is 0 and 2^32 minus that fraction otherwise,
* ``t_(k+1) = t_k + P``, where ``P = max(PPS_PERIOD, 64) + PPS_FRACTION / 2^32``
  is the period held by the ADC side at edge ``k``.

The sum is exact, with the whole counts taken modulo 2^64. ``pps_out`` rises
at the ADC clock edge of count ``c_k`` and falls at the edge of count
``c_k + W``, where ``W = max(PPS_WIDTH, 1)`` is the width held by the ADC
side at edge ``k``. When the next edge comes first, ``pps_out`` stays high
and the width counts from that edge.

``pps_qerr`` holds the error of the next edge to be produced. It changes at
the edge of ``c_k`` to ``q_(k+1)``, when the generator is armed and while
edges are skipped. A step moves whole counts only, so it leaves
``pps_qerr`` as it is. ``pps_qerr_valid`` is high while the generator is
armed, ``PPS_CTRL.ENABLE`` is set and no edges are being skipped. An edge is produced
only while ``ENABLE`` is set. While it is clear, ``pps_out`` and
``pps_qerr_valid`` stay low and the schedule runs on without pulses, records
or numbers.

A ``PPS_STEP`` write of ``S`` counts (signed) moves the ideal time of every
later edge by ``S``. The step reaches the ADC side within 16 ADC periods of its
write response. It applies to the next edge when that edge is at least 16
counts after the count at its arrival, and from the edge after it otherwise,
so ``pps_qerr`` never changes in the last 16 counts before an edge. Steps
written before the previous one has reached the ADC side are added together.
Writes of ``PPS_PERIOD``, ``PPS_FRACTION``, ``PPS_WIDTH`` and ``PPS_CTRL``
also reach the ADC side within 16 ADC periods.

After an arm or a step, an edge less than 16 counts after the current count is
skipped: the schedule advances by one period in each ADC period until the next
edge is at least 16 counts ahead. Counts are compared by the sign of their
64-bit difference. A skipped edge has no pulse, record or number. A
``PPS_START`` at least 32 counts after the count at the write response is
therefore never skipped.

The produced edges are numbered from 1 after the ADC reset, modulo 256. Each
writes a PPS record with ``c_k`` and ``q_k``, which crosses to the core
through a FIFO of two entries. A record that finds the FIFO full is dropped
and counted in ``EVENT_STATUS`` [31:16]. ``PPS`` is raised when the record is
handed to the ring writer.

11.7 Resets, restarts and clock stop
------------------------------------

A reset of one domain alone, a timebase restart and a stopped ADC clock have
the effects in the following table on this unit.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Timebase restart
     - Every pending TIC is aborted: its completion record is written with
       bit [97] set and no further latch records, and ``PENDING`` returns to
       0 as these are queued. ``T_p`` is forgotten. With ``PERIODIC`` and ``ARMED`` set the armed
       TIC moves to ``A = C0``, so the next is set at once. A one-shot armed
       TIC stays armed. The timebase record follows. Event tags and the PPS are not
       affected.
   * - ``core_rst_n`` asserted
     - The TIC state is cleared (nothing pending or armed, ``NUMBER`` 0),
       and tags and PPS records in the FIFOs or on their way are lost without
       being counted. An event edge in the first 4 ADC periods of the reset
       can be counted as dropped. The PPS keeps its schedule and settings
       while the core is in reset, and the records of its edges then are
       dropped and counted.
   * - ``core_rst_n`` released
     - Within 16 ADC periods the ADC side takes the reset register values and
       is disarmed, so ``pps_out`` and ``pps_qerr_valid`` go low. Firmware
       sets the PPS up and arms it again.
   * - ``adc_rst_n`` asserted
     - The PPS is disarmed, ``pps_out`` and ``pps_qerr_valid`` are low, and no
       edge is tagged. Tags and PPS records in the FIFOs are lost. Event and
       PPS numbers and both dropped counts return to 0.
   * - ``adc_rst_n`` released
     - The ADC side takes the current settings from the core within 32 ADC
       periods. It stays disarmed until ``PPS_START_HI`` is written again.
       The core side then sees a timebase restart (section 3.3).
   * - Either reset released
     - For up to 8 ADC periods the FIFOs stay closed while both sides agree
       that they are empty, and an event edge or PPS record then is dropped
       and counted.
   * - ADC clock stops
     - The count stops, and ``pps_out``, ``pps_qerr`` and ``pps_qerr_valid``
       hold their levels. An armed TIC waits for its count and pending TICs
       wait for their samples. Settings written meanwhile wait in their
       crossings. Nothing is aborted or dropped by the stop alone.
   * - ADC clock restarts
     - The count continues, so PPS edges and TICs keep the counts they were
       scheduled for. An event input that rose during the stop and is still
       high is tagged with the count of the first edge after the restart.
       One that rose and fell during the stop is lost.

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
   * - Push to a full queue of a command that would fail its entry checks
     - SLVERR, no record, ``CMD_REFUSED`` increments, as for any push to a
       full queue (section 5.2)
   * - Two pushes for one channel
     - Checked and queued in the order of their write responses
   * - A channel stops with commands queued
     - Each retired with STOPPED after the channel-stop record, in queue order
   * - Full ring
     - Writer waits, nothing is dropped, sources are held back
   * - Records for a ring that firmware has disabled, outside the error
       state
     - Writer waits, nothing is dropped, sources are held back (section 7.1)
   * - AXI error on a ring write
     - Ring in the error state until firmware sets ``ENABLE``. Records
       offered meanwhile are taken, discarded and counted (section 7.1).
   * - A write of ``RING_CTRL.ENABLE`` = 1 to an enabled ring
     - No effect. The ring is not restarted and its pointers do not move.
   * - A write of ``RING_CTRL.ENABLE`` = 1 that meets a write error of the
       ring
     - The ring ends in the error state with ``ENABLE`` clear, or leaves it
       as after a later write of ``ENABLE``. Which is not specified.
   * - A channel whose next block is still being written
     - The channel waits until the block is complete (section 3.8)
   * - Core reset during an AXI4 burst
     - Burst abandoned, no response awaited (section 2.3)
   * - ADC reset or ``SAMPLE_CTRL.ENABLE`` cleared while channels run
     - Channels stopped with TIMEBASE after the restart, acquisition aborted
   * - A timebase restart with a START pushed but not yet applied
     - APPLIED before the channel-stop record or STOPPED after it. Which is
       not specified (section 3.3).
   * - OVERRUN or TIMEBASE stop on the first sample of an epoch, with no
       sample of it correlated
     - Commands naming that epoch come back APPLIED before the
       channel-stop record or STOPPED after it. Which is not specified
       (section 4.10).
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
     - Refused, ``TIC_STATUS.REFUSED`` set, a periodic TIC skipped
       (section 11.1)
   * - ``TIC_NOW`` and an armed TIC due in one cycle
     - ``TIC_NOW`` first, the armed TIC moved by the spacing rule
   * - A ``TIC_NEXT_HI`` write up to 16 core cycles before a timebase
       restart reaches the unit
     - The written count may take effect after the restart, as if written
       after it, and is then not moved to ``C0`` (section 11.7)
   * - Two TICs closer than 8,192 counts
     - Never set: the later is moved to ``T_p + 8192``
   * - A START within 64 core cycles of a TIC being set
     - Pending on it or not. Which is not specified.
   * - A channel starts after a TIC sample
     - Not pending for that TIC
   * - A pending channel stops before latching
     - 'Not latched' record, and the TIC still completes
   * - A ``PPS_STEP`` that arrives less than 16 counts before an edge
     - Applied from the edge after it
   * - An event edge or PPS edge with its FIFO full
     - Dropped and counted in ``EVENT_STATUS``
   * - ``ACQ_CTRL.START`` while a job runs
     - Ignored, no record, job number unchanged (section 10.7)
   * - ``ABORT`` or a timebase restart as a job ends
     - The job's own status, or ABORTED or TIMEBASE. Which is not specified.
   * - ``ABORT`` or a timebase restart with bin records waiting for ring
       space
     - Each written or dropped, and those written are the first whole bins
       in bin order (section 10.7)
   * - Direct snapshot load into samples a running job reads
     - The job reads each 8-sample word as it was before or after the load.
       The order is free.
   * - Direct snapshot load into samples a capture writes
     - Each 8-sample word holds the capture's or the load's samples. Which
       is not specified.
   * - ``LOAD_CTRL`` start during a snapshot-from-memory job's load, or in
       the cycle it starts
     - Ignored, as a start while the load engine is busy
